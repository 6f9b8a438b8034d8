"""Transaction-level model of Koshiki-HB for the top-level testbench.

Time is given as ``Time(crossing, phase)``: ``crossing`` counts crossings
since reset (it is not wrapped at 512) and ``phase`` is 0..7, where phase 0
is the cycle in which the ``crossing`` output changes.  The first cycle with
``rst_n`` high is ``Time(0, 0)``.  A plain int is read as a cycle count from
that cycle, and a ``(crossing, phase)`` tuple is accepted as well.

Every input must be given in time order.  Inputs of one cycle may be given in
any order, except that ``take`` calls of one cycle keep the take order.

Where the specification leaves an outcome free, the model gives a range or
``EITHER`` instead of a single value and accepts every allowed outcome when it
checks the output.  The free points are these:

* releases are not seen at the ports.  A release that starts in cycle g
  moves the expiry pointer at the end of cycle a = g + ``EXPIRY_DELAY``.
  A take in cycle t is decided in cycle t + D and sees the return of column
  group k iff t + D >= a + 1 + k (``USAGE_DEPTH`` holds D as a range, and
  the specification fixes D = 2).  A release is due at the settle
  cycle of the crossing in which the trigger pointer passed the crossing,
  ``RELEASE_SPACING`` cycles after the previous release and not before
  ``ready``, and it takes the first cycle from then on that is a settle
  phase or an admission phase without a take.  Phase 6 may also be given to
  it when the reader leaves it, and a phase 2 without a take may have gone
  to the reader instead, which the model cannot see, so the earliest and
  latest start can differ by a few cycles.  A crossing that a trigger covers
  waits for its copy, which the model bounds only by the first summary
  covering it, or for its slot deadline (write - crossing >= 508), where it
  is held.  Until then its release and every later one is open and
  decisions near a quota, reserve or pool edge come back ``EITHER``.  ``expiry_advanced`` pins each release, and after
  ``monitor_expiry`` an unreported release has not happened, which closes
  those bounds and checks the release times.  A take sees releases that
  move the pointer up to one cycle after it, so moves may be reported
  ahead of the other inputs, and ``expiry_reported`` states up to which
  cycle every move has been reported.  A take given after both makes its
  decision exact.  ``resolve`` settles an ``EITHER`` take from the
  design's outcome.
* the order of records of one crossing in an event (bank interleave and
  column order) is free, so records are compared per crossing as a multiset.
* which records a run cap drops is free; exactly ``count - cap`` records of
  the run are missing and their columns are flagged.  The cap is the one
  that the first trigger covering the crossing gave its new runs, the
  largest step up to 256/W at which all runs of its event fit the event
  buffer.
* a covered crossing released at or after its slot deadline before the
  first summary covering it has been seen may have been held.  Its usage
  then comes back with its held return, which starts in a phase 3 (cycle
  h) once the copy is complete, with no release started in that phase 3
  or in the phases 6 to 2 before it, and one crossing after the previous
  return at the earliest.  The copy completes before that summary, whose
  cycle is all the model knows of it, so takes may see group k from the
  release as usual, and must see it from cycle h + k, with h the first
  such phase 3 from the summary on.  The bound needs the reported expiry
  moves, and without them the usage stays open.  While a return may start
  in phase 3, no release is sure to start in phases 3 and 4 of that
  crossing.  After ``monitor_holds`` the testbench reports every change of
  the number of held crossings through ``held_changed``, so each hold and
  each return cycle h is known, both usage bounds follow them, and a
  return later than the bound above is an error.  No
  copy is ever cut and no crossing is lost, so ``crossing_lost`` and
  CROSSINGS_LOST stay zero.  A pass of the accounting audit that meets
  a possible hold is not trusted, so reloads and repairs move to the next
  pass without one.  With ``output_flows`` set, the test states that the
  output never stalls the event buffer, and an event word that leaves the
  block without an event credit in hand is an error.
* the trigger queue may free an entry once the event's summary may have been
  handed to the output, one cycle before it is seen, and frees it at the
  latest ``QUEUE_LAG`` cycles after the event's last word.  A trigger in
  that gap while the queue holds 32 entries gives ``TriggerOutcome.EITHER``.  The model settles it from the next header
  seen, so tags must differ between the triggers that are pending at any
  time, and ``settle_open_triggers`` settles the rest once the link has
  drained.
* the lost-trigger flag goes into the first summary formed after the loss.
  A summary is formed at the earliest two cycles after the settle phase of
  its last crossing, and it may wait for a credit after that.  A loss more
  than ``FLAG_LAG`` cycles before that earliest forming must be carried;
  a later loss up to the cycle the summary is seen may be carried by it or
  by the next summary.
* a counter read within ``COUNTER_LAG`` cycles of an event that moves it may
  or may not include it.  RUN_CAP_DROPS is known only once the events
  covering the crossings have been seen.
* the bank that a record goes to is not modelled, because it depends on the
  prefetch state of the banks.  A walk that meets an uncorrectable link word
  may therefore leave out any record of that crossing taken before the
  deposit, and the columns of exactly the records left out are truncated.
  Given the slot whose list held the word, the walk must stop there, so at
  least one record is missing for every broken entry and the summary is
  flagged.  ``walk_losses`` gives those records.
* the index walker's place is known only from its pass counter.  A double
  error in a slot that holds no crossing is cleared by the walker for sure
  when the second pass that ends after the deposit ends at least two cycles
  before the slot's next crossing opens.  Otherwise the crossing may hold
  the bad word or zeros, and its decisions, flags and truncation are open.
* a quarantine and a return to service are seen only through STATUS, so
  each is placed between the previous STATUS read and the one that showed
  it.  Within that interval the pool capacity is a range, and a record
  taken up to ``LEAVE_REACH`` cycles before the bank left service may have
  been refused.  A rebuilt bank returns to service at the earliest
  ``REBUILD_CYCLES`` after the release of the crossing at the write pointer
  when the quarantine began, and at the latest ``REBUILD_LIMIT`` cycles
  after it, which allows for the sweep to start and STATUS to follow.
  Until STATUS shows it, a bank with an uncorrectable word deposited may
  already have left service, so a REFUSED read, a readback request or an
  event is checked with every take since the last STATUS read open as in
  ``bank_quarantined``.  A STATUS read given to ``apb_read`` that shows no
  new quarantine settles those takes as admitted again, and one that was
  seen refused meanwhile is an error.
* a take in phase 7 before or phase 0 after a QUOTA or THRESHOLD change is
  judged by the take rule with the configuration of the cycle before it.  A
  record refused by that configuration may have been taken without an entry,
  so one that its decision admits may still be refused.
* the audit may reload the usage that an uncorrectable column-count word
  kept from being returned at any time from the release of that slot, and
  has reloaded it ``AUDIT_PASSES`` walker passes later.  A pass is taken to
  last at most one index step per crossing, or one per scrub interval when
  that is longer.
* a usage counter whose two words turn uncorrectable in the same cycle is
  decided with the stored bits of its first word until the audit reloads
  it, which may happen from the first audit
  compare after the deposit up to ``AUDIT_TAIL`` cycles after the second
  index pass that ends after it.  Without the index pass reports the
  reload may come at any time up to the limit above, and without a
  scrubber it never comes.
"""

from __future__ import annotations

import bisect
import enum
import heapq
from collections import deque
from dataclasses import dataclass, field
from typing import NamedTuple

NUM_COLUMNS = 16
NUM_BANKS = 4
BANK_DEPTH = 1024
TOTAL_ENTRIES = NUM_BANKS * BANK_DEPTH
NUM_SLOTS = 512
CROSSING_MASK = NUM_SLOTS - 1
PHASES = 8
SETTLE_PHASE = 5
ADMISSION_PHASES = (7, 0, 1, 2, 3, 4)
CATCH_UP_PHASE = 2
LATENCY_MIN = 4
LATENCY_MAX = 500
LATENCY_RESET = 100
WINDOW_MAX = 4
SLOT_DEADLINE = NUM_SLOTS - 4
TRIGGER_DEPTH = 32
EVENT_BUFFER_DEPTH = 256
OUTPUT_CREDITS = 8
RESERVE = 64
POOL = TOTAL_ENTRIES - NUM_COLUMNS * RESERVE
QUOTA_RESET = TOTAL_ENTRIES
SLOT_COUNT_CAP = 63
THRESHOLD_UNITY = 4
THRESHOLD_RESET = 4
COUNTER_MAX = 0xFFFF
NUM_UPSET_SOURCES = 12
UPSET_TRIGGER_QUEUE = 10

RECORD_W = 40
CROSSING_W = 9
WORD_RECORD = 0
WORD_HEADER = 1
WORD_SUMMARY = 2
WORD_SERVICE = 3
SERVICE_READBACK = 1
SERVICE_REPORT = 2
CHANNEL_EVENT = 0
CHANNEL_SERVICE = 1

EXPIRY_DELAY = 3
RELEASE_SPACING = 4
RETURN_PHASE = 3
RETURN_CLEAR = 5
GATE_DELAY = 2
RELEASE_GROUP = 4
RELEASE_GROUPS = NUM_COLUMNS // RELEASE_GROUP
USAGE_DEPTH = (2, 2)
QUEUE_LAG = 4
FLAG_LAG = 3
COUNTER_LAG = 8
DECISION_DELAY = 3
COUNT_DELAY = 4
LEAVE_REACH = 2
REBUILD_CYCLES = BANK_DEPTH
REBUILD_LIMIT = BANK_DEPTH + 2 * PHASES
EVENT_DUE_CROSSINGS = 4
AUDIT_PASSES = 2
RECOUNT_CYCLES = 16
AUDIT_TAIL = 48
USAGE_W = 13
SHARED_READ_LAG = (0, 1)
PREFETCH_DEPTH = 2
PREFETCH_SETTLE = PHASES
UPSET_COUNTERS = 11
FREE_LIST_REGISTERS = ("free_head", "free_tail", "free_count")

ID_VALUE = 0x4B484201

# register addresses
ADDRESS_ID = 0x000
ADDRESS_STATUS = 0x004
ADDRESS_LATENCY = 0x010
ADDRESS_WINDOW = 0x014
ADDRESS_THRESHOLD = 0x018
ADDRESS_SCRUB_INTERVAL = 0x01C
ADDRESS_READBACK = 0x020
ADDRESS_REPORT = 0x024
ADDRESS_QUOTA = 0x040
ADDRESS_REFUSED = 0x080
ADDRESS_LATE = 0x0C0
ADDRESS_PROTOCOL_ERRORS = 0x100
ADDRESS_TRIGGERS_ACCEPTED = 0x104
ADDRESS_TRIGGERS_LOST = 0x108
ADDRESS_EVENTS_SENT = 0x10C
ADDRESS_RUN_CAP_DROPS = 0x110
ADDRESS_CROSSINGS_LOST = 0x114
ADDRESS_CREDIT_ERRORS = 0x118
ADDRESS_POINTER_DISAGREEMENTS = 0x11C
ADDRESS_CORRECTED = 0x140
ADDRESS_UNCORRECTABLE = 0x180

REPORT_ADDRESSES = (
    [ADDRESS_POINTER_DISAGREEMENTS]
    + [ADDRESS_CORRECTED + 4 * source for source in range(NUM_UPSET_SOURCES)]
    + [ADDRESS_UNCORRECTABLE + 4 * source for source in range(NUM_UPSET_SOURCES)]
)


class Time(NamedTuple):
    crossing: int
    phase: int

    @property
    def cycle(self) -> int:
        return self.crossing * PHASES + self.phase

    @classmethod
    def at(cls, cycle: int) -> "Time":
        return cls(cycle // PHASES, cycle % PHASES)


def as_cycle(time) -> int:
    """Cycle count of a ``Time``, a ``(crossing, phase)`` tuple or an int."""
    if isinstance(time, int):
        return time
    crossing, phase = time
    return crossing * PHASES + phase


@dataclass(frozen=True)
class Range:
    """Closed range of allowed values."""

    low: int
    high: int

    def __contains__(self, value) -> bool:
        return self.low <= value <= self.high

    @property
    def exact(self) -> bool:
        return self.low == self.high


class Decision(enum.Enum):
    ADMIT = "admit"
    REFUSE = "refuse"
    LATE = "late"
    EITHER = "either"


class TriggerOutcome(enum.Enum):
    ACCEPTED = "accepted"
    LOST = "lost"
    EITHER = "either"


@dataclass
class Take:
    """One record as taken by admission.

    ``crossing`` is the absolute crossing the record was checked against
    (``None`` when late), ``reasons`` names the refusal conditions that held
    in the most permissive and the strictest case, for messages only.  An
    ``EITHER`` decision changes to ``ADMIT`` or ``REFUSE`` once it is
    settled by ``KhbModel.resolve`` or by an event that carries the record.
    """

    time: Time
    column: int
    record: int
    decision: Decision
    crossing: int | None = None
    reasons: tuple = ()
    pulse: list | None = field(default=None, repr=False, compare=False)


class IdleOutcome(enum.Enum):
    ZEROED = "zeroed"
    OPEN = "open"
    KEPT = "kept"


@dataclass
class IdleDeposit:
    """A double error put into an index slot that held no crossing.

    ``crossing`` is the next crossing to use the slot.  The outcome is
    ``ZEROED`` once the reported walker passes show that the walker
    rewrote the slot before that crossing opened, ``OPEN`` when they do not
    (the crossing may hold the bad word), and ``KEPT`` without a scrubber.
    It stays None until the crossing is about to open.
    """

    cycle: int
    memory: str
    slot: int
    crossing: int
    outcome: IdleOutcome | None
    pulse: list | None = field(default=None, repr=False, compare=False)
    above_reserve: bool = field(default=False, repr=False, compare=False)


@dataclass
class Trigger:
    """One trigger input and the model's view of it."""

    time: Time
    tag: int
    outcome: TriggerOutcome
    crossing: int | None = None
    window: int | None = None


@dataclass
class ExpectedEvent:
    """Expected event of one accepted trigger.

    ``crossings`` lists the absolute crossings of the window in order.
    ``records[k]`` holds ``(column, record)`` pairs that must appear for
    crossing k and ``optional[k]`` those that may appear (refusal or cap
    undecided).  ``cap[k]`` is the range of records the run may carry.
    ``truncated_must`` and ``truncated_may`` are 16-bit masks: every bit of
    the first must be set and no bit outside the second.  The
    lost-trigger flag depends on when the summary is formed and is checked
    by ``output_word`` only.
    """

    tag: int
    crossing: int
    window: int
    crossings: list = field(default_factory=list)
    records: list = field(default_factory=list)
    optional: list = field(default_factory=list)
    cap: list = field(default_factory=list)
    truncated_must: int = 0
    truncated_may: int = 0
    settled: bool = True

    @property
    def header_word(self) -> int:
        return encode_header(self.tag, self.crossing & CROSSING_MASK, self.window)


# word layouts of the output link
def field_bits(word: int, low: int, width: int) -> int:
    return (word >> low) & ((1 << width) - 1)


def encode_header(tag: int, crossing: int, window: int) -> int:
    return (WORD_HEADER << 62) | ((tag & 0xFF) << 54) | ((crossing & CROSSING_MASK) << 45) | (
        ((window - 1) & 3) << 43)


def encode_summary(tag: int, uncorrectable: bool, trigger_lost: bool, crossing_lost: bool,
                   record_count: int, truncated: int) -> int:
    return ((WORD_SUMMARY << 62) | ((tag & 0xFF) << 54) | (int(uncorrectable) << 53)
            | (int(trigger_lost) << 52) | (int(crossing_lost) << 51) | ((record_count & 0x1FF) << 16)
            | (truncated & 0xFFFF))


def encode_record(uncorrectable: bool, column: int, record: int) -> int:
    return ((WORD_RECORD << 62) | (int(uncorrectable) << 61) | ((column & 0xF) << 57)
            | (record & ((1 << RECORD_W) - 1)))


def encode_service(kind: int, address: int, data: int) -> int:
    return (WORD_SERVICE << 62) | ((kind & 3) << 60) | ((address & 0xFFF) << 48) | (data & 0xFFFFFFFF)


def record_stamp(record: int) -> int:
    return record & CROSSING_MASK


INFINITY = float("inf")
ALL_COLUMNS = (1 << NUM_COLUMNS) - 1
RUN_CAP_STEPS = (256, 128, 64, 32, 16, 8)


@dataclass
class _Config:
    latency: int = LATENCY_RESET
    window: int = 1
    threshold: int = THRESHOLD_RESET
    scrub_interval: int = 0
    quota: tuple = (QUOTA_RESET,) * NUM_COLUMNS


class _Counter:
    """Counter pulses with the window in which each one may be seen."""

    def __init__(self):
        self.pulses = []
        self.clears = []

    def add(self, possible, certain, low=1, high=1):
        """Adds a pulse, to which the clears already given apply as well, because it may be added late."""
        pulse = [possible, certain, low, high, False]
        for cycle in self.clears:
            self._apply_clear(pulse, cycle)
        self.pulses.append(pulse)
        return pulse

    def clear(self, cycle):
        self.clears.append(cycle)
        self.pulses = [pulse for pulse in self.pulses if self._apply_clear(pulse, cycle)]

    @staticmethod
    def _apply_clear(pulse, cycle) -> bool:
        """Applies a clear in ``cycle`` to ``pulse`` and tells whether the pulse can still count."""
        if pulse[1] < cycle:
            pulse[2] = pulse[3] = 0
            return False
        if pulse[0] <= cycle:
            pulse[2] = 0
            pulse[4] = True
        return True

    @staticmethod
    def settle(pulse, counted: bool) -> None:
        """Fixes an undecided pulse once it is known whether it counts."""
        if not counted:
            pulse[3] = 0
        elif not pulse[4]:
            pulse[2] = pulse[3]

    def value(self, cycle) -> Range:
        low = sum(pulse[2] for pulse in self.pulses if pulse[1] <= cycle)
        high = sum(pulse[3] for pulse in self.pulses if pulse[0] <= cycle)
        return Range(min(low, COUNTER_MAX), min(high, COUNTER_MAX))


class _Slot:
    """What admission left in one absolute crossing."""

    def __init__(self):
        self.count_low = [0] * NUM_COLUMNS
        self.count_high = [0] * NUM_COLUMNS
        self.records = []
        self.optional = []
        self.drop_must = 0
        self.drop_may = 0
        self.covering = []
        self.covers = 0
        self.copy_done = None
        self.cap_counted = False
        self.flag_may = False
        self.count_bad = False
        self.list_bad = False
        self.drop_bad = False
        self.maybe_bad = set()
        self.optional_takes = []
        self.taken_at = {}
        self.walk_cut = None
        self.walk_stops = 0

    def refused(self, bit: int) -> None:
        # a refusal sets no drop bit in an uncorrectable drop mask
        if self.drop_bad:
            return
        if "drop" in self.maybe_bad:
            self.drop_may |= bit
        else:
            self.drop_must |= bit


class _Event:
    """One trigger that is or may be in the queue."""

    def __init__(self, trigger: Trigger, crossings):
        self.trigger = trigger
        self.crossings = crossings
        self.accepted = trigger.outcome is TriggerOutcome.ACCEPTED
        self.header_time = None
        self.summary_time = None
        self.summary = None
        self.records = []
        self.done_time = None
        self.loss = None
        self.pulses = None
        self.cap = Range(RUN_CAP_STEPS[0], RUN_CAP_STEPS[0])


@dataclass
class _Held:
    """A covered crossing released at its slot deadline that may be held, and the bound of its return."""

    crossing: int
    start: int
    bound: int | None = None
    groups: int = 0
    scan: int | None = None
    overdue: bool = False


@dataclass
class _UsageUpset:
    cycle: int
    column: int
    delta: Range
    first: tuple


class _Loss:
    def __init__(self, cycle, maybe):
        self.cycle = cycle
        self.maybe = maybe
        self.reported = False
        self.soft = False


def _range_of(values) -> Range:
    return Range(min(values), max(values))


class KhbModel:
    """One model of the whole block, fed in time order.

    Inputs: ``ready``, ``apb_write``, ``send``, ``take``, ``trigger``,
    ``output_credit``, ``output_word`` and optionally ``expiry_advanced``,
    ``held_changed``, ``bank_quarantined``, ``bank_restored``, ``refusals_seen``, ``upset``
    and ``upset_deposited``.  Results: the return values of ``take`` and
    ``trigger``, ``expected_events``, ``outstanding``, ``counter`` and
    ``apb_read``, and the list ``errors`` filled by ``output_word``,
    ``expiry_advanced`` and ``finish``.  A reset is modelled by a new
    instance.
    """

    def __init__(self, scrubber: bool = False):
        self.scrubber = scrubber
        self.errors = []
        self.now = 0
        self.ready_cycle = None

        # configuration, shadow and in force from a crossing on
        self.shadow = _Config()
        self.config_starts = [0]
        self.config_values = [_Config()]

        # timebase
        self.trigger_at = [-1]
        self.close_at = {-1: 0}
        self.pass_at = {}
        self.released_seen = {}
        self.expiry_advances = 0

        # admission
        self.fifos = [deque() for _ in range(NUM_COLUMNS)]
        self.slots = {}
        self.total_low = [0] * NUM_COLUMNS
        self.total_high = [0] * NUM_COLUMNS
        self.gone_low = [0] * NUM_COLUMNS
        self.gone_high = [0] * NUM_COLUMNS
        self.next_early = -1
        self.next_late = -1
        self.last_start = -INFINITY
        self.last_early = -INFINITY
        self.late_starts = {}
        self.take_cycles = set()
        self.groups_done = {False: 0, True: 0}
        self.usage_depth = USAGE_DEPTH
        self.expiry_monitored = False
        self.moves_ahead = deque()
        self.expiry_horizon = None
        self.late_due = {}
        self.overdue = set()
        self.service_changes = [[] for _ in range(NUM_BANKS)]
        self.held = []
        self.last_held = None
        self.holds_monitored = False
        self.hold_cycles = []
        self.hold_checked = 0
        self.return_cycles = []
        self.return_set = set()
        self.returns_used = 0
        self.hold_horizon = None
        self.held_count = 0
        self.low_held = {}
        self.release_starts = []
        self.hold_spans = []
        self.audit_origins = {}
        self.quarantined = 0
        self.quarantine_may = 0
        self.quarantine_window = {}
        self.quarantine_dues = {}
        self.status_read = 0
        self.status_quarantined = 0
        self.provisional = []
        self.provisional_end = -INFINITY
        self.provisional_edge = []
        self.list_causes = []
        self.repairs = []
        self.passes_monitored = False
        self.recounts = []
        self.usage_upsets = []
        self.usage_doubles = []
        self.relaxed_takes = []
        self.admitted_since_ready = 0
        self.prefetched_deposits = []
        self.index_passes = []
        self.idle_deposits = []
        self.takes = []

        # triggers and events
        self.events = []
        self.event_cursor = 0
        self.triggered = {}
        self.losses = []
        self.triggers = []

        # output and service
        self.credit_cycles = {CHANNEL_EVENT: [], CHANNEL_SERVICE: []}
        self.word_cycles = {CHANNEL_EVENT: [], CHANNEL_SERVICE: []}
        self.readbacks = deque()
        self.reports = deque()
        self.report_active = False
        self.report_pending = False
        self.report_merged = 0
        self.report_cycle = 0
        self.relax_flags = False
        self.relax_data = False
        self.relax_walk = False
        self.relax_header = False
        self.output_flows = False

        # counters and status
        self.counters = {}
        for address in self._counter_addresses():
            self.counters[address] = _Counter()
        self.protocol_errors = []
        self.status_clears = {1: [], 2: []}
        self.credit_clears = []

    # time and configuration

    def _cycle(self, time) -> int:
        cycle = as_cycle(time)
        if cycle < self.now:
            raise ValueError(f"time {Time.at(cycle)} is before {Time.at(self.now)}")
        while self.moves_ahead and self.moves_ahead[0] <= cycle:
            self._expiry_move(self.moves_ahead.popleft())
        self._step(cycle)
        return cycle

    def _step(self, cycle: int) -> None:
        self.now = cycle
        self._extend(cycle // PHASES)
        self._settle_idle(cycle)
        self._advance_releases(cycle)
        while self.repairs and self.repairs[0][0] <= cycle:
            check, column, count, origin, due = heapq.heappop(self.repairs)

            # a pass that meets a hold is not trusted, so the repair waits for one without
            later = self._after_holds(origin, due)
            if later > check:
                heapq.heappush(self.repairs, (min(later, cycle + 1), column, count, origin, due))
                continue
            self.gone_high[column] += count

    def _audit_limit(self, cycle: int) -> int:
        interval = self._config_at(cycle // PHASES).scrub_interval
        return AUDIT_PASSES * NUM_SLOTS * max(PHASES, interval + 1)

    def audit_deadline(self):
        """Cycle by which the audit has reloaded every usage count that a release could not return."""
        return max((self._after_holds(origin, due) for _, _, _, origin, due in self.repairs), default=None)

    def _after_holds(self, origin, due):
        """Moves an audit result due by ``due`` for a cause in ``origin`` past every possible hold in between."""
        limit = due - origin
        moved = True
        while moved and due != INFINITY:
            moved = False
            for start, end, _ in self.hold_spans:
                if start <= due and (end is None or end >= origin):
                    later = INFINITY if end is None else end + limit
                    if later > due:
                        due = later
                        moved = True
        return due

    def _config_at(self, crossing: int) -> _Config:
        index = len(self.config_starts) - 1
        while self.config_starts[index] > crossing:
            index -= 1
        return self.config_values[index]

    def _extend(self, crossing: int) -> None:
        while len(self.trigger_at) <= crossing:
            current = len(self.trigger_at)
            previous = self.trigger_at[-1]
            distance = (current - 1) - previous
            latency = self._config_at(current).latency
            if distance < latency:
                step = 0
            elif distance == latency:
                step = 1
            else:
                step = 2
            pointer = previous + step
            for closed in range(previous + 1, pointer + 1):
                self.close_at[closed] = current
            for passed in range(previous, pointer):
                self.pass_at[passed] = current
            self.trigger_at.append(pointer)

    def trigger_pointer(self, crossing: int) -> int:
        """Unwrapped trigger pointer during ``crossing`` (-1 after reset).

        A crossing after the current one is projected with the configuration
        written so far and is not kept.
        """
        if crossing < len(self.trigger_at):
            return self.trigger_at[crossing]
        pointer = self.trigger_at[-1]
        for current in range(len(self.trigger_at), crossing + 1):
            distance = (current - 1) - pointer
            latency = self._config_at(current).latency
            pointer += 0 if distance < latency else 1 if distance == latency else 2
        return pointer

    def close_crossing(self, crossing: int):
        """First crossing in which the trigger pointer is at or past ``crossing``.

        Returns None while that has not happened up to the current time.
        """
        return self.close_at.get(crossing)

    def _capacity(self, cycle: int):
        """Lowest and highest pool capacity that a take in ``cycle`` can meet."""
        certain, possible = self._banks_out(cycle)
        return max(0, POOL - BANK_DEPTH * possible), max(0, POOL - BANK_DEPTH * certain)

    def _banks_out(self, cycle: int):
        """Fewest and most banks out of service for a take in ``cycle``."""
        certain = 0
        possible = 0
        for changes in self.service_changes:
            out_low = out_high = False
            for since, at, out in changes:
                if cycle >= at:
                    out_low = out_high = out
                elif cycle >= since - 1:
                    out_low = out_low and out
                    out_high = out_high or out
            certain += out_low
            possible += out_high
        return certain, possible

    def _free_entry(self, cycle: int, usage_high) -> tuple:
        """Whether a bank in service surely and possibly has a free entry for a take in ``cycle``.

        With every bank in service the reserves and the pool fit the banks, so an entry is always free.
        Otherwise an entry of a bank in service is either free or in a list, so one is free while the usage
        of all columns and the records of the crossing released last stay below the entries in service.
        """
        certain_out, possible_out = self._banks_out(cycle)
        if certain_out == NUM_BANKS:
            return False, False
        if possible_out == 0:
            return True, True
        released = 0
        returning = [held.crossing for held in (self.last_held, *self.held[:1]) if held is not None]
        for crossing in (self.next_late - 1, self.next_early - 1, *returning):
            slot = self.slots.get(crossing)
            if slot is not None:
                released = max(released, sum(slot.count_high))
        held = sum(usage_high) + released
        return held < BANK_DEPTH * (NUM_BANKS - possible_out), True

    def _usage(self, decided: int) -> tuple:
        """Lowest and highest usage of every column, with stored usage upsets, for decision cycle ``decided``."""
        usage_low = [self.total_low[c] - self.gone_low[c] for c in range(NUM_COLUMNS)]
        usage_high = [self.total_high[c] - self.gone_high[c] for c in range(NUM_COLUMNS)]
        for upset in self.usage_upsets:
            if decided < upset.first[0]:
                continue
            earliest, latest = self._reload_window(upset)
            if upset.first[1] <= decided < earliest:
                usage_low[upset.column] += upset.delta.low
            if decided <= latest:
                usage_high[upset.column] += upset.delta.high
        return usage_low, usage_high

    def _reload_window(self, upset) -> tuple:
        """First and last decision cycle that may see the audit reload of a usage upset."""
        if not self.scrubber:
            return INFINITY, INFINITY
        cycle = upset.cycle
        if not self.passes_monitored:
            return cycle, self._after_holds(cycle, cycle + self._audit_limit(cycle))
        before = [end for end in self.index_passes if end <= cycle]
        after = [end for end in self.index_passes if end > cycle]
        if before and cycle <= before[-1] + AUDIT_TAIL:
            earliest = cycle
        else:
            earliest = after[0] + 1 if after else INFINITY
        latest = INFINITY
        for first, last in zip(after, after[1:]):
            end = last + AUDIT_TAIL
            if not any(start <= end and (stop is None or stop >= first) for start, stop, _ in self.hold_spans):
                latest = end
                break
        return earliest, latest

    def usage_reloaded_by(self):
        """Last decision cycle that may still see a stored usage upset, None while it is not known."""
        latest = max((self._reload_window(upset)[1] for upset in self.usage_upsets), default=None)
        return None if latest is None or latest == INFINITY else latest

    def _shared_trust(self, decided: int) -> tuple:
        """Whether the shared count is surely and possibly trusted in decision cycle ``decided``."""
        certain = possible = True
        for first, last in self.recounts:
            if first[1] <= decided <= last[0]:
                certain = possible = False
            elif first[0] <= decided <= last[1]:
                certain = False
        return certain, possible

    def _leaving(self, cycle: int) -> bool:
        """A bank may have left service just after a take in ``cycle``."""
        for changes in self.service_changes:
            for since, at, out in changes:
                if out and since - 1 - LEAVE_REACH <= cycle <= at:
                    return True
        return False

    # release bounds

    def _early_return(self, crossing: int):
        passed = self.pass_at.get(crossing)
        if passed is None:
            return INFINITY
        return passed * PHASES + SETTLE_PHASE

    def _early_start(self, crossing: int, limit: int):
        """First cycle up to ``limit`` in which the release of ``crossing`` could start."""
        passed = self.pass_at.get(crossing)
        if passed is None or self.ready_cycle is None:
            return None
        settle = passed * PHASES + SETTLE_PHASE
        if settle < self.ready_cycle:
            self.last_early = -INFINITY
            return settle if settle <= limit else None
        floor = max(settle, self.last_early + RELEASE_SPACING, self.ready_cycle)
        for cycle in range(int(floor), limit + 1):
            phase = cycle % PHASES
            if phase in (SETTLE_PHASE, SETTLE_PHASE + 1) or cycle not in self.take_cycles:
                return cycle
        return None

    def _release_floor(self, crossing: int):
        """First cycle in which the release of ``crossing`` is due."""
        passed = self.pass_at.get(crossing)
        if passed is None or self.ready_cycle is None:
            return INFINITY
        if passed * PHASES + SETTLE_PHASE < self.ready_cycle:
            return self.ready_cycle - 1
        floor = max(passed * PHASES + SETTLE_PHASE, self.last_start + RELEASE_SPACING, self.ready_cycle)
        slot = self.slots.get(crossing)
        if slot is not None and slot.covers > 0:
            # a copy not complete at the slot deadline is held there
            due = (crossing + SLOT_DEADLINE) * PHASES
            if slot.copy_done is not None:
                due = min(due, slot.copy_done + GATE_DELAY)
            floor = max(floor, due)
        return floor

    def _first_free(self, floor, limit):
        """First index cycle from ``floor`` to ``limit`` that release is sure to get."""
        if floor == INFINITY:
            return None
        for cycle in range(int(floor), limit + 1):
            phase = cycle % PHASES
            if phase in (RETURN_PHASE, RETURN_PHASE + 1) and self._return_may_start(cycle // PHASES):
                continue
            if phase == SETTLE_PHASE or (phase in ADMISSION_PHASES and phase != CATCH_UP_PHASE
                                         and cycle not in self.take_cycles):
                return cycle
        return None

    def _group_offsets(self, late: bool):
        """Cycles from the start of a release until takes may (or must) see each column group."""
        depth = self.usage_depth[0] if late else self.usage_depth[1]
        return [EXPIRY_DELAY + 1 + group - depth for group in range(RELEASE_GROUPS)]

    def _group_times(self, crossing: int, late: bool, cycle: int):
        """Cycles from which takes may (or, with ``late``, must) see each column group returned."""
        offsets = self._group_offsets(late)
        seen = self.released_seen.get(crossing)
        if seen is None:
            seen = self._pinned_ahead(crossing)
        if seen is not None:
            start = seen - EXPIRY_DELAY
        elif late:
            floor = self._release_floor(crossing)
            if self.expiry_monitored and crossing not in self.overdue:
                due = self._first_free(floor, cycle - EXPIRY_DELAY - 1)
                if due is not None:
                    self.overdue.add(crossing)
                    self._error(cycle, f"crossing {crossing & CROSSING_MASK} due in cycle {due} is not released")
            start = self._first_free(floor, cycle - offsets[0])
        elif self._holds_exact():
            # every release that a take can see has been reported, and an unreported one may still be a hold
            return None
        else:
            start = self._early_start(crossing, cycle)
            # every move up to the horizon is known, so an unreported release starts after it
            if start is not None and self.expiry_horizon is not None:
                start = max(start, self.expiry_horizon + 1 - EXPIRY_DELAY)
        if start is None:
            return None
        return [start + offset for offset in offsets]

    def _pinned_ahead(self, crossing: int):
        """Release time of ``crossing`` from a move reported ahead, in the form of ``released_seen``."""
        index = crossing - (self.expiry_advances - 1)
        if not 0 <= index < len(self.moves_ahead):
            return None
        cycle = self.moves_ahead[index]
        if self.ready_cycle is None or cycle < self.ready_cycle:
            return cycle + EXPIRY_DELAY
        return cycle

    def _advance_releases(self, cycle: int) -> None:
        for late in (False, True):
            gone = self.gone_high if late else self.gone_low
            while True:
                crossing = self.next_late if late else self.next_early
                times = self._group_times(crossing, late, cycle)
                if times is None:
                    break
                slot = self.slots.get(crossing)
                done = self.groups_done[late]
                start = times[0] - self._group_offsets(late)[0]
                if late and done == 0 and times[0] <= cycle and self._may_hold(crossing, slot, start):
                    self.held.append(_Held(crossing, start))
                    self.hold_spans.append([start, None, crossing])
                    done = RELEASE_GROUPS
                elif not late and done == 0 and times[0] <= cycle and self._known_hold(start):
                    self.low_held[crossing] = 0
                    done = RELEASE_GROUPS
                while done < RELEASE_GROUPS and times[done] <= cycle:
                    self._return_group(slot, done, late, times[done], cycle)
                    done += 1
                self.groups_done[late] = done
                if done < RELEASE_GROUPS:
                    break
                self.groups_done[late] = 0
                if late:
                    # a release pinned ahead is checked against its due cycle when its move is reached
                    if self._pinned_ahead(crossing) is not None:
                        self.late_due[crossing] = self._first_free(self._release_floor(crossing), start - 1)
                    self.last_start = start
                    self.late_starts[crossing] = start
                    self.next_late += 1
                else:
                    self.last_early = start
                    self.next_early += 1

        self._advance_held(cycle)

    def _return_group(self, slot, group: int, late: bool, time: int, cycle: int) -> None:
        if slot is None:
            return
        gone = self.gone_high if late else self.gone_low
        columns = range(group * RELEASE_GROUP, (group + 1) * RELEASE_GROUP)
        counts = slot.count_high if late else slot.count_low
        lost = slot.count_bad or late and "count" in slot.maybe_bad
        if not lost or self.scrubber and not late:
            for column in columns:
                gone[column] += counts[column]
        elif self.scrubber:
            due = time + self._audit_limit(cycle)
            for column in columns:
                if counts[column]:
                    heapq.heappush(self.repairs, (due, column, counts[column], time, due))

    def _may_hold(self, crossing: int, slot, start: int) -> bool:
        """The release of a covered crossing that starts at its slot deadline may be a hold.

        The copy is complete before the first summary that covers the crossing is seen, so a release after
        that summary is an ordinary one.
        """
        possible = (slot is not None and slot.covers > 0 and start >= (crossing + SLOT_DEADLINE) * PHASES
                    and (slot.copy_done is None or slot.copy_done > start))
        if not self._holds_exact():
            return possible
        held = self._known_hold(start)
        if held and not possible:
            self._error(start, f"crossing {crossing & CROSSING_MASK} held in cycle {start}, but its copy was "
                        f"complete or its slot deadline not reached")
        return held

    def _holds_exact(self) -> bool:
        return self.holds_monitored and self.expiry_monitored

    def _known_hold(self, start: int) -> bool:
        if not self._holds_exact():
            return False
        index = bisect.bisect_left(self.hold_cycles, start)
        return index < len(self.hold_cycles) and self.hold_cycles[index] == start

    def _release_start(self, crossing: int):
        seen = self.released_seen.get(crossing)
        if seen is None:
            seen = self._pinned_ahead(crossing)
        return None if seen is None else seen - EXPIRY_DELAY

    def _held_bound(self, held: _Held, previous):
        """Latest cycle h in which the held return of ``held`` can start, None while it is not known.

        The return starts in the first phase 3 after the hold in which the copy is complete and no release
        starts in that phase 3 or started in the phases 6 to 2 before it, one crossing after the previous return
        at the earliest.  The copy is complete before the first summary covering the crossing.
        """
        slot = self.slots.get(held.crossing)
        if slot is None or slot.covers == 0:
            return held.start + GATE_DELAY
        if slot.copy_done is None or not self.expiry_monitored:
            return None
        if held.scan is None:
            first = max(slot.copy_done, held.start + 1, -INFINITY if previous is None else previous + PHASES)
            held.scan = _next_phase(int(first), RETURN_PHASE)
        known = max(self.now, -INFINITY if self.expiry_horizon is None else self.expiry_horizon) - EXPIRY_DELAY
        ahead = [move - EXPIRY_DELAY for move in self.moves_ahead]
        while held.scan <= known:
            first = held.scan - RETURN_CLEAR
            low = bisect.bisect_left(self.release_starts, first)
            clear = low == len(self.release_starts) or self.release_starts[low] > held.scan
            if clear and not any(first <= start <= held.scan for start in ahead):
                return held.scan
            held.scan += PHASES
        return None

    def _return_may_start(self, crossing: int) -> bool:
        """A held return may start in phase 3 of ``crossing``, which keeps release out of its phases 3 and 4."""
        cycle = crossing * PHASES + RETURN_PHASE
        if self._holds_exact() and self.hold_horizon is not None and cycle <= self.hold_horizon:
            return cycle in self.return_set
        for start, end, _ in self.hold_spans:
            if start < cycle and (end is None or cycle <= end - RELEASE_GROUPS):
                return True
        return False

    def _advance_held(self, cycle: int) -> None:
        previous = None if self.last_held is None else self.last_held.bound
        for held in self.held:
            if held.bound is None:
                if self._holds_exact():
                    held.bound = self._reported_return(held, previous)
                else:
                    held.bound = self._held_bound(held, previous)
                if held.bound is None:
                    break
                for span in self.hold_spans:
                    if span[2] == held.crossing and span[1] is None:
                        span[1] = held.bound + RELEASE_GROUPS
                        break
            slot = self.slots.get(held.crossing)
            while held.groups < RELEASE_GROUPS and held.bound + held.groups <= cycle:
                self._return_group(slot, held.groups, True, held.bound + held.groups, cycle)
                if held.crossing in self.low_held:
                    self._return_group(slot, held.groups, False, held.bound + held.groups, cycle)
                    self.low_held[held.crossing] = held.groups + 1
                held.groups += 1
            if held.groups == RELEASE_GROUPS:
                self.low_held.pop(held.crossing, None)
            if held.groups < RELEASE_GROUPS:
                break
            previous = held.bound
        while self.held and self.held[0].groups == RELEASE_GROUPS:
            self.last_held = self.held.pop(0)

    def _reported_return(self, held: _Held, previous):
        """Start cycle h of the return of ``held`` as the testbench saw it, None while it has not started.

        The latest start that the specification allows is checked as well.
        """
        latest = self._held_bound(held, previous)
        if self.returns_used == len(self.return_cycles):
            if (latest is not None and self.hold_horizon is not None and latest <= self.hold_horizon
                    and not held.overdue):
                held.overdue = True
                self._error(self.now, f"return of crossing {held.crossing & CROSSING_MASK} held in cycle "
                            f"{held.start} due in cycle {latest} has not started")
            return None
        start = self.return_cycles[self.returns_used]
        self.returns_used += 1
        crossing = held.crossing & CROSSING_MASK
        if start % PHASES != RETURN_PHASE or start <= held.start:
            self._error(start, f"return of crossing {crossing} held in cycle {held.start} starts in cycle {start}")
        elif latest is not None and start > latest and not held.overdue:
            self._error(start, f"return of crossing {crossing} starts in cycle {start}, due in cycle {latest}")
        low = bisect.bisect_left(self.release_starts, start - RETURN_CLEAR)
        if low < len(self.release_starts) and self.release_starts[low] <= start + 1:
            self._error(start, f"return of crossing {crossing} starts in cycle {start} next to the release "
                        f"started in cycle {self.release_starts[low]}")
        return start

    def _returned(self, crossing: int, column: int, late: bool) -> bool:
        if not late and crossing in self.low_held:
            return column // RELEASE_GROUP < self.low_held[crossing]
        if late:
            for held in self.held:
                if held.crossing == crossing:
                    return column // RELEASE_GROUP < held.groups
        pointer = self.next_late if late else self.next_early
        if crossing != pointer:
            return crossing < pointer
        return column // RELEASE_GROUP < self.groups_done[late]

    def _slot(self, crossing: int) -> _Slot:
        slot = self.slots.get(crossing)
        if slot is None:
            slot = _Slot()
            self.slots[crossing] = slot
        return slot

    # inputs

    def ready(self, time) -> None:
        """First cycle in which the ``ready`` output is high."""
        self.ready_cycle = self._cycle(time)

    def apb_write(self, time, address: int, data: int) -> bool:
        """APB write that completed in ``time`` (PSEL, PENABLE and PREADY high).

        Returns the expected PSLVERR.  Configuration written in phases 0..6
        of crossing n is in force from crossing n+1, in phase 7 from n+2.
        A write to READBACK queues the reply that ``output_word`` checks.
        """
        cycle = self._cycle(time)
        data &= 0xFFFFFFFF
        limits = {
            ADDRESS_LATENCY: ("latency", LATENCY_MIN, LATENCY_MAX),
            ADDRESS_WINDOW: ("window", 1, WINDOW_MAX),
            ADDRESS_THRESHOLD: ("threshold", 0, 7),
            ADDRESS_SCRUB_INTERVAL: ("scrub_interval", 0, 255),
        }
        if address in limits:
            name, low, high = limits[address]
            if not low <= data <= high:
                return True
            self._configure(cycle, **{name: data})
            return False
        if ADDRESS_QUOTA <= address < ADDRESS_QUOTA + 4 * NUM_COLUMNS and address % 4 == 0:
            if data > QUOTA_RESET:
                return True
            quota = list(self.shadow.quota)
            quota[(address - ADDRESS_QUOTA) // 4] = data
            self._configure(cycle, quota=tuple(quota))
            return False
        if address in self.counters:
            self.counters[address].clear(cycle)
            if address == ADDRESS_CREDIT_ERRORS:
                self.credit_clears.append(cycle)
            return False
        if address == ADDRESS_STATUS:
            for bit in (1, 2):
                if data >> bit & 1:
                    self.status_clears[bit].append(cycle)
            return False
        if address == ADDRESS_READBACK:
            value = self._register_value(cycle, data)
            if value is None:
                return True
            self.readbacks.append((data, value, cycle))
            return False
        if address == ADDRESS_REPORT:
            if not self.report_active:
                self.report_active = True
                self.reports.extend((address, cycle) for address in REPORT_ADDRESSES)
            elif not self.report_pending:
                self.report_pending = True
                self.reports.extend((address, cycle) for address in REPORT_ADDRESSES)
            else:
                self.report_merged += 1
                self.report_cycle = cycle
            return False
        return True

    def _configure(self, cycle: int, **changes) -> None:
        values = dict(self.shadow.__dict__)
        values.update(changes)
        self.shadow = _Config(**values)
        crossing, phase = divmod(cycle, PHASES)
        start = crossing + (2 if phase == PHASES - 1 else 1)
        if self.config_starts[-1] == start:
            self.config_values[-1] = self.shadow
        else:
            self.config_starts.append(start)
            self.config_values.append(self.shadow)

    def apb_read(self, time, address: int):
        """Expected PRDATA of a read whose first access cycle is ``time``, or None for PSLVERR.

        The value is taken before any count of that cycle, and the read completes one cycle later.

        The result supports ``value in result``: a ``Range`` for counters
        and plain registers, a frozenset of allowed values for STATUS.  A
        STATUS read is taken as what the testbench saw of the banks, so
        ``bank_quarantined`` and ``bank_restored`` for it come first.
        """
        cycle = as_cycle(time)
        if cycle >= self.now:
            cycle = self._cycle(cycle)
        value = self._register_value(cycle, address)
        if address == ADDRESS_STATUS:
            self._status_seen(cycle)
        return value

    def _register_value(self, cycle: int, address: int):
        if address == ADDRESS_ID:
            return Range(ID_VALUE, ID_VALUE)
        if address == ADDRESS_STATUS:
            return self._status(cycle)
        plain = {
            ADDRESS_LATENCY: self.shadow.latency,
            ADDRESS_WINDOW: self.shadow.window,
            ADDRESS_THRESHOLD: self.shadow.threshold,
            ADDRESS_SCRUB_INTERVAL: self.shadow.scrub_interval,
            ADDRESS_READBACK: 0,
            ADDRESS_REPORT: 0,
        }
        if address in plain:
            return Range(plain[address], plain[address])
        if ADDRESS_QUOTA <= address < ADDRESS_QUOTA + 4 * NUM_COLUMNS and address % 4 == 0:
            value = self.shadow.quota[(address - ADDRESS_QUOTA) // 4]
            return Range(value, value)
        if address in self.counters:
            if ADDRESS_REFUSED <= address < ADDRESS_REFUSED + 4 * NUM_COLUMNS:
                self._provisional_relax(cycle)
            return self.counter(address, cycle)
        return None

    def send(self, time, column: int, record: int, with_credit: bool = True) -> None:
        """Record put on ``column_record[column]`` with ``column_valid`` high.

        A record sent without a credit (or while ``ready`` is low) is
        dropped and counted as a protocol error, so it is never taken.
        """
        cycle = self._cycle(time)
        if with_credit and self.ready_cycle is not None:
            self.fifos[column].append(record)
            return
        self.counters[ADDRESS_PROTOCOL_ERRORS].add(cycle, cycle + COUNTER_LAG)
        self.protocol_errors.append(cycle)

    def take(self, time, column: int, record: int | None = None) -> Take:
        """Admission took the next record of ``column`` in ``time``.

        ``time`` is the cycle before ``column_credit[column]`` is high and
        must be an admission phase (7, 0..4).  Without ``record`` the oldest
        record given to ``send`` for the column is used.
        """
        cycle = self._cycle(time)
        crossing, phase = divmod(cycle, PHASES)
        if record is None:
            if not self.fifos[column]:
                self.errors.append(f"{Time.at(cycle)}: take of column {column} with an empty FIFO")
                return Take(Time.at(cycle), column, 0, Decision.LATE)
            record = self.fifos[column].popleft()
        elif self.fifos[column] and self.fifos[column][0] == record:
            self.fifos[column].popleft()
        elif record in self.fifos[column]:
            self.errors.append(f"{Time.at(cycle)}: record {record:#012x} of column {column} taken out of order")
            self.fifos[column].remove(record)
        if phase not in ADMISSION_PHASES:
            self.errors.append(f"{Time.at(cycle)}: take of column {column} outside the admission phases")
        if self.ready_cycle is None or cycle < self.ready_cycle + COLUMN_GRANT_CYCLES:
            self.errors.append(f"{Time.at(cycle)}: take of column {column} before the grants are out")

        trigger = self.trigger_at[crossing]
        offset = (record_stamp(record) - trigger) % NUM_SLOTS
        if offset == 0 or offset > crossing - trigger:
            self.counters[ADDRESS_LATE + 4 * column].add(cycle + DECISION_DELAY, cycle + COUNT_DELAY)
            result = Take(Time.at(cycle), column, record, Decision.LATE, None, ("late",))
            self.takes.append(result)
            return result

        # a late record does not read the index, so only this take keeps a release out of the cycle
        self.take_cycles.add(cycle)
        target = trigger + offset
        slot = self._slot(target)
        # a take in phase 7 is decided after the boundary, with the next crossing's configuration
        config = self._config_at(crossing + 1 if phase == PHASES - 1 else crossing)
        capacity_low, capacity_high = self._capacity(cycle)
        usage_low, usage_high = self._usage(cycle + USAGE_DEPTH[0])
        trusted, maybe_trusted = self._shared_trust(cycle + USAGE_DEPTH[0])
        loose = _admit(column, usage_low, slot.count_low[column], config.quota[column], config.threshold,
                       capacity_high, maybe_trusted)
        tight = _admit(column, usage_high, slot.count_high[column], config.quota[column], config.threshold,
                       capacity_low, trusted)

        # the take rule judges a record with the configuration of the cycle before the take, so across a QUOTA or
        # THRESHOLD change it can be taken without an entry and refused although its decision admits it
        judged = self._config_at(max(0, crossing - 1) if phase == 0 else crossing)
        changed = judged.quota[column] != config.quota[column] or judged.threshold != config.threshold
        if tight is None and changed and _admit(column, usage_high, slot.count_high[column], judged.quota[column],
                                                judged.threshold, capacity_low, trusted):
            tight = "taken without an entry across a configuration change"
        free, maybe_free = self._free_entry(cycle, usage_high)
        if not maybe_free:
            loose = tight = "no bank in service"
        elif not free and tight is None:
            tight = "no free entry in the banks in service"
        if slot.count_bad:
            loose = tight = "uncorrectable counts"
        elif slot.list_bad and tight is None:
            tight = "uncorrectable list"
        elif slot.maybe_bad & {"count", "list"} and tight is None:
            tight = "uncorrectable word the walker may not have cleared"
        elif tight is None and self._leaving(cycle):
            tight = "bank left service"

        bit = 1 << column
        refused = self.counters[ADDRESS_REFUSED + 4 * column]
        if tight is None or loose is None:
            self.admitted_since_ready += 1
        if tight is None:
            decision = Decision.ADMIT
            slot.count_low[column] += 1
            slot.count_high[column] += 1
            self.total_low[column] += 1
            self.total_high[column] += 1
            slot.records.append((column, record))
            slot.taken_at.setdefault((column, record), cycle)
        elif loose is not None:
            decision = Decision.REFUSE
            slot.refused(bit)
            refused.add(cycle + DECISION_DELAY, cycle + COUNT_DELAY)
        else:
            decision = Decision.EITHER
            slot.count_high[column] += 1
            self.total_high[column] += 1
            slot.optional.append((column, record))
            slot.taken_at.setdefault((column, record), cycle)
            slot.drop_may |= bit
        reasons = tuple(reason for reason in (loose, tight) if reason)
        result = Take(Time.at(cycle), column, record, decision, target, reasons)
        result.above_reserve = usage_high[column] >= RESERVE
        if decision is Decision.EITHER:
            result.pulse = refused.add(cycle + DECISION_DELAY, cycle + COUNT_DELAY, 0, 1)
            slot.optional_takes.append(result)
        self.takes.append(result)
        return result

    def refusals_seen(self, time, column: int, value: int) -> int:
        """REFUSED[column] read ``value`` in ``time``, which settles undecided takes when it can.

        When the read is the lowest count the model allows, every undecided
        take that it must include was admitted, and when it is the highest,
        every one was refused.  Nothing is settled while a count may be in
        flight or after a write cleared the counter.  Returns the number of
        takes settled.
        """
        cycle = as_cycle(time)
        counter = self.counters[ADDRESS_REFUSED + 4 * column]
        if any(pulse[4] or pulse[0] <= cycle < pulse[1] for pulse in counter.pulses):
            return 0
        expected = counter.value(cycle)
        if expected.exact or value not in (expected.low, expected.high):
            return 0
        open_takes = [take for take in self.takes
                      if take.decision is Decision.EITHER and take.column == column and take.pulse is not None
                      and take.pulse[1] <= cycle and any(pulse is take.pulse for pulse in counter.pulses)]
        for take in open_takes:
            self.resolve(take, value == expected.low)
        return len(open_takes)

    def resolve(self, take: Take, admitted: bool) -> None:
        """The testbench learnt that admission admitted (or refused) ``take``.

        An ``EITHER`` decision is settled, which narrows every later
        decision of the column.  Any other decision is checked, and a
        mismatch is added to ``errors``.  Records that appear in an event
        settle their takes on their own.
        """
        if take.decision is not Decision.EITHER:
            if take.decision is Decision.LATE or (take.decision is Decision.ADMIT) != admitted:
                self._error(take.time.cycle, f"record {take.record:#012x} of column {take.column} "
                            f"{'admitted' if admitted else 'refused'}, expected {take.decision.name}")
            return
        slot = self.slots[take.crossing]
        index = next(position for position, candidate in enumerate(slot.optional_takes) if candidate is take)
        del slot.optional_takes[index]
        del slot.optional[index]
        column = take.column
        if admitted:
            take.decision = Decision.ADMIT
            slot.records.append((column, take.record))
            slot.count_low[column] += 1
            self.total_low[column] += 1
            if self._returned(take.crossing, column, False):
                self.gone_low[column] += 1
            _Counter.settle(take.pulse, False)
        else:
            take.decision = Decision.REFUSE
            slot.count_high[column] -= 1
            self.total_high[column] -= 1
            if self._returned(take.crossing, column, True):
                self.gone_high[column] -= 1
            slot.refused(1 << column)
            _Counter.settle(take.pulse, True)

    def trigger(self, time, tag: int) -> Trigger:
        """``trigger_valid`` high in ``time`` with ``trigger_tag``.

        Tags of triggers that are pending together must differ, because an
        ``EITHER`` outcome is settled from the tags of the headers seen.
        """
        cycle = self._cycle(time)
        crossing = cycle // PHASES
        pointer = self.trigger_at[crossing]
        window = self._config_at(crossing).window
        if self.ready_cycle is None or cycle < self.ready_cycle:
            outcome = TriggerOutcome.LOST
        else:
            earlier = self.triggered.get(pointer)
            certain, possible = self._queue_use(cycle)
            if earlier is TriggerOutcome.ACCEPTED or certain >= TRIGGER_DEPTH:
                outcome = TriggerOutcome.LOST
            elif earlier is None and possible < TRIGGER_DEPTH:
                outcome = TriggerOutcome.ACCEPTED
            else:
                outcome = TriggerOutcome.EITHER
        result = Trigger(Time.at(cycle), tag & 0xFF, outcome, pointer, window)
        self.triggers.append(result)

        accepted = self.counters[ADDRESS_TRIGGERS_ACCEPTED]
        lost = self.counters[ADDRESS_TRIGGERS_LOST]
        if outcome is TriggerOutcome.LOST:
            lost.add(cycle, cycle + COUNTER_LAG)
            self.losses.append(_Loss(cycle, False))
            return result
        pulses = None
        if outcome is TriggerOutcome.ACCEPTED:
            accepted.add(cycle, cycle + COUNTER_LAG)
        else:
            pulses = (accepted.add(cycle, cycle + COUNTER_LAG, 0, 1), lost.add(cycle, cycle + COUNTER_LAG, 0, 1))
        self.triggered[pointer] = outcome if pointer not in self.triggered else TriggerOutcome.EITHER
        event = _Event(result, [pointer + index for index in range(window)])
        event.loss = None if outcome is TriggerOutcome.ACCEPTED else _Loss(cycle, True)
        event.pulses = pulses
        if event.loss is not None:
            self.losses.append(event.loss)
        event.cap = self._new_run_cap(event)
        for covered in event.crossings:
            slot = self._slot(covered)
            slot.covers += 1
            slot.covering.append(event)
        self.events.append(event)
        return result

    def _queue_use(self, cycle: int):
        certain = 0
        possible = 0
        leading = True
        for event in self.events:
            if event.done_time is not None and cycle >= event.done_time + QUEUE_LAG:
                continue
            possible += 1
            if event.accepted and event.summary_time is None and not self._may_hand_over(event, cycle, leading):
                certain += 1
            if event.done_time is None:
                leading = False
        return certain, possible

    def _may_hand_over(self, event: _Event, cycle: int, leading: bool) -> bool:
        """The last word of ``event`` may be handed to the output in ``cycle``, which can free its entry.

        The output register sends a word one cycle after it is handed over, so an event with no records can
        free its entry in the cycle before its summary is seen.  Words of ``cycle`` itself reach the model
        after a trigger of that cycle, so the header of the oldest event may be on the link already once its
        last crossing has closed.  Either needs the credits for its words, one of which may be returned in
        ``cycle`` itself.
        """
        credits = len(self.credit_cycles[CHANNEL_EVENT]) - len(self.word_cycles[CHANNEL_EVENT]) + 1
        if event.header_time is not None:
            return credits >= 1
        closed = self.close_at.get(event.crossings[-1])
        return leading and closed is not None and closed * PHASES <= cycle and credits >= 2

    def expiry_advanced(self, time, ahead: bool = False) -> None:
        """The expiry pointer moved on by one at the end of ``time`` (optional).

        Pins the usage return of the released crossing, which narrows
        ``EITHER`` decisions near quotas, reserve and pool, and checks the
        release against the due cycle.  While ``ready`` is low the pointer
        follows the trigger pointer with no slot read.  With ``ahead`` the
        move may lie ahead of the other inputs.  It is then taken in when
        the model reaches its cycle, and takes before that already see its
        usage return.
        """
        cycle = as_cycle(time)
        if ahead and cycle > self.now or self.moves_ahead:
            if self.moves_ahead and cycle < self.moves_ahead[-1]:
                raise ValueError(f"expiry move at {Time.at(cycle)} before {Time.at(self.moves_ahead[-1])}")
            self.moves_ahead.append(cycle)
            return
        self._cycle(cycle)
        self._expiry_move(cycle)

    def expiry_reported(self, time) -> None:
        """Every move of the expiry pointer up to the end of ``time`` has been reported.

        ``time`` may lie ahead of the other inputs.  A release not reported
        by then starts after it, which fixes the usage return that a take
        up to ``time`` - 1 sees.
        """
        cycle = as_cycle(time)
        if self.expiry_horizon is None or cycle > self.expiry_horizon:
            self.expiry_horizon = cycle

    def _expiry_move(self, cycle: int) -> None:
        crossing = self.expiry_advances - 1
        start = cycle - EXPIRY_DELAY

        # the move has left the queue, so its start goes in before a held return is placed against it
        if self.ready_cycle is not None and cycle >= self.ready_cycle:
            bisect.insort(self.release_starts, start)
        self._step(cycle)

        # while ready is low the pointer follows without a slot read, and the crossing is empty
        if self.ready_cycle is None or cycle < self.ready_cycle:
            if cycle < self._early_return(crossing):
                self._error(cycle, f"crossing {crossing & CROSSING_MASK} released before its settle phase")
            self.released_seen[crossing] = cycle + EXPIRY_DELAY
            self.late_due.pop(crossing, None)
            self.expiry_advances += 1
            return

        if start < self._early_return(crossing):
            self._error(cycle, f"crossing {crossing & CROSSING_MASK} released before the trigger pointer "
                        f"passed it and its settle phase came")
        if crossing in self.late_due:
            latest = self.late_due.pop(crossing)
        elif crossing < self.next_late:
            latest = self.late_starts.get(crossing, INFINITY)
        elif crossing == self.next_late:
            latest = self._first_free(self._release_floor(crossing), start - 1)
        else:
            latest = None
        if latest is not None and start > latest:
            self._error(cycle, f"crossing {crossing & CROSSING_MASK} released in cycle {start}, "
                        f"due in cycle {latest}")
        self.released_seen[crossing] = start + EXPIRY_DELAY
        if self._holds_exact():
            self._check_release_holds(crossing, start)
        self.expiry_advances += 1
        self._advance_releases(cycle)

    def _check_release_holds(self, crossing: int, start: int) -> None:
        while self.hold_checked < len(self.hold_cycles) and self.hold_cycles[self.hold_checked] <= start:
            hold = self.hold_cycles[self.hold_checked]
            if hold < start:
                self._error(hold, f"held crossings rose in cycle {hold}, in which no release started")
            self.hold_checked += 1
        for offset in range(-1, RETURN_CLEAR + 1):
            if start + offset in self.return_set:
                self._error(start, f"crossing {crossing & CROSSING_MASK} released in cycle {start} next to the "
                            f"held return that starts in cycle {start + offset}")

    def monitor_holds(self) -> None:
        """The testbench reports every change of the number of held crossings through ``held_changed``.

        Together with ``monitor_expiry`` this tells holds from releases and
        places every held return exactly, so decisions no longer stay open
        after a hold.  Call it before the first input.
        """
        self.holds_monitored = True

    def held_changed(self, time, count: int) -> None:
        """The number of held crossings became ``count`` at the end of ``time``.

        A rise is a hold that started in ``time`` and a fall is a held
        return that started in ``time`` (cycle h).  ``time`` may lie ahead
        of the other inputs.
        """
        cycle = as_cycle(time)
        step = count - self.held_count
        self.held_count = count
        if step == 1:
            self.hold_cycles.append(cycle)
        elif step == -1:
            self.return_cycles.append(cycle)
            self.return_set.add(cycle)
        else:
            self._error(cycle, f"held crossings went from {count - step} to {count} in one cycle")
        self.holds_reported(cycle)

    def holds_reported(self, time) -> None:
        """Every change of the number of held crossings up to the end of ``time`` has been reported."""
        cycle = as_cycle(time)
        if self.hold_horizon is None or cycle > self.hold_horizon:
            self.hold_horizon = cycle

    def monitor_expiry(self) -> None:
        """The testbench reports every move of the expiry pointer through ``expiry_advanced``.

        A release that has not been reported has then not happened, so
        decisions no longer wait for the bounds of unobserved releases, and
        a release that is due but not reported is an error.  Call it before
        the first input.
        """
        self.expiry_monitored = True

    def bank_quarantined(self, time, bank: int, since=None) -> list:
        """STATUS shows ``bank`` quarantined in ``time`` (shrinks the pool).

        ``since`` is the previous STATUS read, which showed the bank in
        service, so the quarantine began after it.  Without it the bank left
        service exactly in ``time``.  Only an uncorrectable link, list or
        free-list word of the bank can cause it, so a quarantine with no
        such upset deposited is an error.  Returns the takes that were
        admitted and may now have been refused because their bank left
        service before the decision.  Later decisions of their columns are
        not recomputed, which matters only for a column at a quota, reserve
        or pool edge in those few cycles.
        """
        cycle = self._cycle(time)
        bit = 1 << bank
        if not self.quarantine_may & bit and not self.quarantined & bit:
            self._error(cycle, f"bank {bank} quarantined with no uncorrectable word deposited for it")
        if self.quarantined & bit:
            return []
        first = cycle if since is None else min(as_cycle(since), cycle)
        due = self.quarantine_due(bank)
        self.quarantine_dues.pop(bank, None)
        if due is not None and first > due:
            self._error(cycle, f"bank {bank} quarantined after cycle {first}, due by {Time.at(due)}")
        self.quarantined |= bit
        self.quarantine_window[bank] = (first, cycle)
        self.service_changes[bank].append((cycle + 1 if since is None else first, cycle, True))
        return self._relax_takes(first - 1 - LEAVE_REACH, cycle)

    def bank_restored(self, time, bank: int, since=None) -> None:
        """STATUS shows ``bank`` back in service in ``time`` (grows the pool).

        ``since`` is the previous STATUS read, which still showed it
        quarantined.  Only a rebuild by the scrubber brings a bank back, and
        not before the crossings open at its quarantine have been released
        and the relink sweep has run.
        """
        cycle = self._cycle(time)
        bit = 1 << bank
        if not self.quarantined & bit:
            return
        if not self.scrubber:
            self._error(cycle, f"bank {bank} back in service in a build without the scrubber")
        else:
            earliest, _ = self.restore_window(bank)
            if earliest is None or cycle < earliest:
                self._error(cycle, f"bank {bank} back in service before its rebuild could end "
                            f"(earliest {'unknown' if earliest is None else Time.at(earliest)})")
        self.quarantined &= ~bit
        self.service_changes[bank].append((cycle + 1 if since is None else as_cycle(since), cycle, False))

        # the sweep rewrote every link word, but a bad list word in a live slot can quarantine the bank again
        live = [crossing for cause, crossing in self.list_causes if cause == bank and crossing >= self.next_late]
        if not live:
            self.quarantine_may &= ~bit

    def restore_window(self, bank: int):
        """Earliest and latest cycle of the return of a quarantined ``bank``.

        Either is None while the release it depends on has not been seen.
        Without the scrubber the bank never returns and both are None.
        """
        if not self.scrubber or not self.quarantined >> bank & 1:
            return None, None
        # the scrubber notes the write pointer in the cycle after the quarantine shows
        first, last = self.quarantine_window[bank]
        earliest = self._release_seen_at(first // PHASES, early=True)
        latest = self._release_seen_at((last + 1) // PHASES, early=False)
        # the sweep also waits for the return of every crossing held when the noted crossing was released
        if latest is not None:
            for start, end, _ in self.hold_spans:
                if start <= latest and (end is None or end > latest):
                    latest = None if end is None else max(latest, end)
                    if latest is None:
                        break
        return (None if earliest is None else earliest + REBUILD_CYCLES,
                None if latest is None else latest + REBUILD_LIMIT)

    def _release_seen_at(self, crossing: int, early: bool):
        """Cycle in which the expiry pointer moved past ``crossing``, or a bound of it."""
        if crossing in self.released_seen:
            return self.released_seen[crossing]
        if early and not self.expiry_monitored:
            bound = self._early_return(crossing)
            return None if bound == INFINITY else bound + EXPIRY_DELAY
        return None

    def _relax_takes(self, first: int, last: int, chosen=None, reason="bank left service", drop=True) -> list:
        relaxed = []
        for take in reversed(self.takes):
            cycle = take.time.cycle
            if cycle < first:
                break
            if cycle > last or take.decision is not Decision.ADMIT or chosen is not None and not chosen(take):
                continue
            slot = self.slots[take.crossing]
            column = take.column
            key = (column, take.record)
            slot.records.remove(key)
            slot.optional.append(key)
            slot.optional_takes.append(take)
            slot.count_low[column] -= 1
            self.total_low[column] -= 1
            if self._returned(take.crossing, column, False):
                self.gone_low[column] -= 1
            if drop:
                slot.drop_may |= 1 << column
            take.decision = Decision.EITHER
            take.reasons = take.reasons + (reason,)
            take.pulse = self.counters[ADDRESS_REFUSED + 4 * column].add(cycle + DECISION_DELAY,
                                                                         cycle + COUNT_DELAY, 0, 1)
            relaxed.append(take)
        return relaxed

    def _provisional_relax(self, cycle: int) -> None:
        """Opens every admitted take since the last STATUS read while a bank may leave service unseen."""
        pending = self.quarantine_may & ~self.quarantined & ((1 << NUM_BANKS) - 1)
        if not pending:
            return
        end = self.provisional_end
        edge = self.provisional_edge
        first = max(self.status_read - 1 - LEAVE_REACH, end)

        # A take can be given after the other inputs of its own cycle, and so after a relax in that cycle.  The
        # last relaxed cycle is therefore opened again, skipping the take that it already held.
        def fresh(take):
            return take.time.cycle > end or all(take is not known for known in edge)

        # an event or a count shows a refusal on its own, so no drop bit is loosened for it
        self.provisional += self._relax_takes(first, cycle, fresh, reason="bank may have left service", drop=False)
        self.provisional_end = max(end, cycle)
        self.provisional_edge = [take for take in self.takes[-PHASES:] if take.time.cycle == self.provisional_end]

    def _status_seen(self, cycle: int) -> None:
        """Settles the provisional takes from a STATUS read that the testbench has passed on."""
        # a new quarantine already opened every take since the read before
        if self.quarantined & ~self.status_quarantined:
            self.provisional = []
        kept = []
        for take in self.provisional:
            taken = take.time.cycle
            if taken >= cycle - 1 - LEAVE_REACH:
                kept.append(take)
                continue

            # with the scrubber a bank can leave and return between two reads that far apart
            if self.scrubber and cycle - taken >= REBUILD_CYCLES:
                continue
            if take.decision is Decision.EITHER:
                self.resolve(take, True)
            elif take.decision is Decision.REFUSE:
                self._error(taken, f"record {take.record:#012x} of column {take.column} refused, but STATUS in "
                            f"{Time.at(cycle)} shows that no bank left service")
        self.provisional = kept
        self.status_read = cycle
        self.status_quarantined = self.quarantined

    def upset(self, time, memory: str, index: int, flipped_bits, slot: int | None = None,
              miscorrected: bool = False, undetected: bool = False, swept: bool = False) -> None:
        """The testbench flipped ``flipped_bits`` of one word at the end of ``time``.

        ``memory`` is ``data<b>``, ``link<b>``, ``list<b>``, ``count``,
        ``drop``, ``event_buffer``, ``trigger_queue``, ``timebase``, one of
        the two words of a usage counter or the shared count (``usage<c>``,
        ``usage_twin<c>``, ``shared``, ``shared_twin``) or a free-list register, and
        ``index`` the entry, slot, event buffer or queue index.  One flipped bit changes no delivered
        record and only lets the corrected counter of the source count.  With ``miscorrected`` the
        flipped bits decode as a single error in another bit, so every read counts as corrected and
        the word reads with wrong contents.  For a list word of a live slot the accounting audit then
        finds that the entries of the bank do not add up, and the bank may be quarantined.  A
        pointer copy is rewritten at the next edge and counts exactly one in
        POINTER_DISAGREEMENTS.  Two flipped bits act as follows:

        * ``count`` of a slot: later records of that crossing are refused
          and its usage is never returned.
        * ``list<b>``: later records of that crossing may be refused, and
          the events that cover it may miss records (with any truncation).
        * ``drop``: the truncation bits of that crossing are not checked.
        * ``data<b>``: record words flagged uncorrectable may differ from
          the record sent, from then on.
        * ``link<b>``: the records taken before the deposit into a crossing
          not yet released may be missing from its events, with their
          columns truncated and the summary flagged.  With ``slot``, the
          index slot whose list held the entry when it was hit, only that
          crossing is affected, and its walk must stop at the entry.
        * ``event_buffer``: record words may be flagged.
        * ``trigger_queue``: the tag and crossing of later headers and
          summaries are not checked (a double error shows the raw fields).
        * ``usage<c>`` or ``usage_twin<c>``: counted once, and the shared count
          is recounted.  The column keeps its usage unless both words of it
          are hit in the same cycle, and then it goes on from the stored
          bits of ``usage<c>``.
        * ``shared`` or ``shared_twin``: counted once, and records at or above
          the reserve are refused until the recount ends.
        * ``free_head<b>``, ``free_tail<b>`` or ``free_count<b>``: the bank
          is quarantined in the cycle after the register is first read, one
          or two cycles after the deposit, and UNCORRECTABLE[11] counts once.

        With ``swept`` the word is a bank word or free-list register hit in
        the relink sweep after reset, ahead of the sweep's write to it.  The
        sweep rewrites a data or link word before anything reads it, so
        nothing follows.  A free-list register keeps its bits until the last
        sweep write, so it is counted once and no bank leaves service.

        With ``undetected`` the flipped bits leave a valid codeword of other
        data, which no decoder sees.  Only ``free_count<b>`` is supported.
        With the scrubber the accounting audit must then quarantine the bank
        by ``quarantine_due``, two walker passes later as for the usage
        reload, and no counter moves.  Without it the bank stays in service.

        An index slot is taken to belong to the next crossing after the
        trigger pointer that uses it, so a deposit into a slot whose older
        crossing has not been released yet is wiped by that release.  A slot
        that holds no crossing (after the write pointer and released) is
        rewritten as zeros by the index walker when it reaches the slot
        before the write pointer does.  The model places the walker from
        the reports of ``index_pass_ended`` and keeps the outcome in
        ``idle_deposits``.  Without the scrubber the next crossing to use
        the slot holds the word.
        """
        cycle = self._cycle(time)
        double = len(list(flipped_bits)) >= 2
        name = memory.rstrip("0123456789")
        bank = int(memory[len(name):]) if memory[len(name):] else None
        sources = {"data": bank, "link": None if bank is None else 4 + bank, "list": 8, "count": 8,
                   "drop": 8, "event_buffer": 9, "trigger_queue": 10}
        if name == "timebase":
            self.counters[ADDRESS_POINTER_DISAGREEMENTS].add(cycle, cycle + COUNTER_LAG)
            return
        sources["shared"] = UPSET_COUNTERS
        if name in ("usage", "usage_twin"):
            self._usage_upset(cycle, bank, list(flipped_bits), double, name == "usage_twin")
            return
        if name == "shared_twin":
            name = "shared"
        if swept and name in ("data", "link"):
            return
        if name in FREE_LIST_REGISTERS:
            self._free_list_upset(cycle, name, bank, double, undetected, swept)
            return
        source = sources[name]
        if miscorrected:
            self.counters[ADDRESS_CORRECTED + 4 * source].add(cycle, INFINITY, 0, COUNTER_MAX)
            if name == "list":
                self.quarantine_may |= 1 << bank
            return
        address = ADDRESS_UNCORRECTABLE if double else ADDRESS_CORRECTED
        if name == "shared":
            self._shared_upset(cycle, double)
            return
        if double and name == "link" and slot is None and self._prefetched(cycle, bank, index):
            # nothing reads the link word of a prefetched entry but the link walker, and its append rewrites it
            self.prefetched_deposits.append((cycle, memory, index))
            if self.scrubber:
                self.counters[address + 4 * source].add(cycle, INFINITY, 0, COUNTER_MAX)
            return
        if double and self.scrubber and name in ("list", "count", "drop") and self._idle_slot(cycle, index):
            self._idle_deposit(cycle, name, bank, index)
            return
        self.counters[address + 4 * source].add(cycle, INFINITY, 0, COUNTER_MAX)
        if not double:
            return
        if name in ("link", "list"):
            self.quarantine_may |= 1 << bank
        if name == "link":
            self._cut_walks(cycle, slot)
            return
        if name in ("list", "count", "drop"):
            pointer = self.trigger_at[cycle // PHASES]
            crossing = pointer + 1 + (index - pointer - 1) % NUM_SLOTS
            if self._idle_slot(cycle, index):
                self.idle_deposits.append(IdleDeposit(cycle, memory, index, crossing, IdleOutcome.KEPT))
            self._mark_bad(crossing, name, bank)
            return
        self.relax_flags = True
        if name == "data":
            self.relax_data = True
        elif name == "trigger_queue":
            self.relax_header = True

    def _shared_upset(self, cycle: int, double: bool) -> None:
        # a register deposit is seen by the decoder in its own cycle, or at the latest in the next one, and a
        # double error untrusts the count until the recount ends
        first = (cycle + SHARED_READ_LAG[0], cycle + SHARED_READ_LAG[1])
        if not double:
            self.counters[ADDRESS_CORRECTED + 4 * UPSET_COUNTERS].add(first[0], first[1] + COUNTER_LAG)
            return
        self.counters[ADDRESS_UNCORRECTABLE + 4 * UPSET_COUNTERS].add(first[0], first[1] + COUNTER_LAG)
        self.recounts.append((first, (first[0] + RECOUNT_CYCLES, first[1] + RECOUNT_CYCLES)))

        # takes already given to the model may be decided in the window
        early = first[0] - USAGE_DEPTH[0]
        for take in self._relax_takes(early, cycle, lambda take: take.above_reserve, "shared count recounted"):
            self.relaxed_takes.append(take)

    def _usage_upset(self, cycle: int, column: int, flipped_bits, double: bool, twin: bool) -> None:
        # every word is counted and recounted like the shared count, and a counter loses its value only when both
        # of its words turn uncorrectable in one cycle
        self._shared_upset(cycle, double)
        if not double:
            return
        mask = sum(1 << bit for bit in flipped_bits if bit < USAGE_W)
        for other_cycle, other_column, other_twin, other_mask in self.usage_doubles:
            if other_column != column or other_twin == twin or abs(other_cycle - cycle) > 1:
                continue
            if other_cycle != cycle:
                raise ValueError(f"double errors in the two words of column {column} one cycle apart are not modelled")
            self._usage_lost(cycle, column, other_mask if twin else mask)
        self.usage_doubles.append((cycle, column, twin, mask))

    def _usage_lost(self, cycle: int, column: int, mask: int) -> None:
        # the column goes on from the stored bits of its first word
        usage_low, usage_high = self._usage(cycle)
        deltas = [(usage ^ mask) - usage for usage in range(usage_low[column], usage_high[column] + 1)]
        if min(deltas) < 0:
            raise ValueError(f"a deposit that lowers the stored usage of column {column} is not modelled")
        upset = _UsageUpset(cycle, column, Range(min(deltas), max(deltas)),
                            (cycle + SHARED_READ_LAG[0], cycle + SHARED_READ_LAG[1]))
        self.usage_upsets.append(upset)

        # takes already given to the model may be decided with the stored bits
        early = upset.first[0] - USAGE_DEPTH[0]
        for take in self._relax_takes(early, cycle, lambda take: take.column == column, "usage counter upset"):
            self.relaxed_takes.append(take)

    def _free_list_upset(self, cycle: int, name: str, bank: int, double: bool, undetected: bool,
                         swept: bool = False) -> None:
        if undetected:
            if name != "free_count":
                raise ValueError(f"an undetected upset of {name} is not modelled")
            if self.scrubber:
                self.quarantine_may |= 1 << bank
                self.quarantine_dues[bank] = cycle + self._audit_limit(cycle)
                self.audit_origins[bank] = cycle
            return

        # the bank decodes its registers in every cycle, like the counters of admission
        first = (cycle + SHARED_READ_LAG[0], cycle + SHARED_READ_LAG[1])
        address = ADDRESS_UNCORRECTABLE if double else ADDRESS_CORRECTED
        self.counters[address + 4 * UPSET_COUNTERS].add(first[0], first[1] + COUNTER_LAG)
        if double and not swept:
            self.quarantine_may |= 1 << bank
            self.quarantine_dues.setdefault(bank, first[1] + 1 + LEAVE_REACH)

    def quarantine_due(self, bank: int):
        """Cycle by which STATUS must show ``bank`` quarantined, or None when nothing forces it."""
        due = self.quarantine_dues.get(bank)
        if due is not None and bank in self.audit_origins:
            due = self._after_holds(self.audit_origins[bank], due)
        return due

    def _prefetched(self, cycle: int, bank: int, entry: int) -> bool:
        """Entry is surely in the prefetch of ``bank``: the relink sweep after reset put entries 0 and 1 there
        and no record has been placed since."""
        if self.ready_cycle is None or cycle < self.ready_cycle + PREFETCH_SETTLE:
            return False
        if self.admitted_since_ready or self.quarantined or self.quarantine_may:
            return False
        return entry < PREFETCH_DEPTH

    def held_entries(self, time) -> Range:
        """Entries held by all columns together, as the usage counters must add up to."""
        usage_low, usage_high = self._usage(self._cycle(time))
        return Range(sum(usage_low), sum(usage_high))

    def shared_count(self, time) -> Range:
        """Sum over the columns of usage above the reserve, as the shared count must hold it once trusted."""
        self._cycle(time)
        low = sum(max(0, self.total_low[c] - self.gone_high[c] - RESERVE) for c in range(NUM_COLUMNS))
        high = sum(max(0, self.total_high[c] - self.gone_low[c] - RESERVE) for c in range(NUM_COLUMNS))
        return Range(low, high)

    def _mark_bad(self, crossing: int, name: str, bank: int | None) -> None:
        target = self._slot(crossing)
        target.flag_may = True
        if name == "count":
            target.count_bad = True
        elif name == "list":
            target.list_bad = True
            self.list_causes.append((bank, crossing))
        else:
            target.drop_bad = True

    def _idle_slot(self, cycle: int, slot: int) -> bool:
        """Index ``slot`` holds no crossing in ``cycle``: it lies after the write pointer and before the expiry pointer."""
        write = cycle // PHASES
        live = write - (write - slot) % NUM_SLOTS
        if live < 0:
            return True
        if live > self.trigger_at[write]:
            return False
        moved = self.released_seen.get(live)
        return (moved is not None and moved < cycle) or live < self.next_late

    def _idle_deposit(self, cycle: int, name: str, bank: int | None, slot: int) -> None:
        # the walker writes the slot back as zeros before the crossing opens, or the crossing inherits the word
        write = cycle // PHASES
        crossing = write + 1 + (slot - write - 1) % NUM_SLOTS
        memory = name if bank is None else f"{name}{bank}"
        deposit = IdleDeposit(cycle, memory, slot, crossing, None)
        # a deposit between the walker's read and its zero write is wiped without a count
        deposit.pulse = self.counters[ADDRESS_UNCORRECTABLE + 4 * 8].add(cycle, INFINITY, 0, 1)
        self.idle_deposits.append(deposit)

    def _settle_idle(self, cycle: int) -> None:
        for deposit in self.idle_deposits:
            opening = deposit.crossing * PHASES
            if deposit.outcome is not None or cycle < opening - 1:
                continue

            # the second pass that ends after the deposit was granted the slot after it, and it holds zeros once
            # that grant was presented before the write pointer reached the slot
            ends = [end for end in self.index_passes if end >= deposit.cycle + 2]
            if self.passes_monitored and len(ends) >= 2 and ends[1] <= opening - 2:
                deposit.outcome = IdleOutcome.ZEROED
                continue
            deposit.outcome = IdleOutcome.OPEN
            deposit.pulse[3] = COUNTER_MAX
            name = deposit.memory.rstrip("0123456789")
            target = self._slot(deposit.crossing)
            target.flag_may = True
            target.maybe_bad.add(name)
            if name == "list":
                bank = int(deposit.memory[len(name):])
                self.quarantine_may |= 1 << bank
                self.list_causes.append((bank, deposit.crossing))

    def monitor_index_passes(self) -> None:
        """The testbench reports every count of the index walker's pass counter through ``index_pass_ended``.

        Without it the model never knows that the walker cleared a slot that held no crossing before the
        crossing opened, and leaves both outcomes open.
        """
        self.passes_monitored = True

    def index_pass_ended(self, time) -> None:
        """The pass counter of the index walker counted up in ``time``."""
        self.index_passes.append(self._cycle(time))

    def _cut_walks(self, cycle: int, slot: int | None) -> None:
        # a record appended after the deposit sits nearer the head than the bad entry, so only older ones can be cut
        if slot is not None:
            current = cycle // PHASES
            crossing = current - (current - slot) % NUM_SLOTS
            target = self._slot(crossing)
            target.walk_cut = cycle
            target.walk_stops += 1
            target.flag_may = True
            return
        for crossing, target in self.slots.items():
            if crossing >= self.next_late and (target.records or target.optional):
                target.walk_cut = cycle
                target.flag_may = True

    def walk_losses(self, crossing: int):
        """Records that broken link words may cut from the walks of ``crossing``, and how many they must.

        A record is placed at the head of its bank's list, so the records taken after the deposit lie ahead
        of the broken entry and every one taken before it may lie behind.  The model does not know which
        bank took a record, so any of those may be lost, and each broken entry loses at least its own record.
        Returns ``(records, least)`` with ``records`` as ``(column, record)`` pairs.
        """
        slot = self._slot(crossing)
        if slot.walk_cut is None:
            return [], 0
        behind = [key for key, taken in slot.taken_at.items()
                  if taken < slot.walk_cut and (key in slot.records or key in slot.optional)]
        return behind, min(slot.walk_stops, len(behind))

    def upset_deposited(self, time, source: int | None = None, double: bool = False) -> None:
        """Coarse form of ``upset`` when the word is not known.

        ``source`` is the ``upset_source_e`` number, or None for a pointer
        copy.  A double error relaxes the flags, records and truncation of
        every later event.
        """
        cycle = self._cycle(time)
        if source is None:
            self.counters[ADDRESS_POINTER_DISAGREEMENTS].add(cycle, cycle + COUNTER_LAG, 0, 1)
            return
        address = ADDRESS_UNCORRECTABLE if double else ADDRESS_CORRECTED
        self.counters[address + 4 * source].add(cycle, INFINITY, 0, COUNTER_MAX)
        if double:
            self.quarantine_may = (1 << NUM_BANKS) - 1
            self.relax_flags = True
            self.relax_data = True
            self.relax_walk = True
            self.relax_header = source == UPSET_TRIGGER_QUEUE

    def kept_word_upset(self, time, crossing: int, name: str, bank: int | None, flipped_bits) -> None:
        """The testbench flipped ``flipped_bits`` of one codeword of the slot word that the reader keeps for
        ``crossing`` (absolute), at the end of ``time``.

        ``name`` is ``list`` (with ``bank``), ``count`` or ``drop``.  Every read of the kept word counts one in
        source 9, and how often the reader reads it is not specified, so the counter is left open.  Two flipped
        bits act as the index codeword that the word holds: a list codeword stops the walk of that bank and
        quarantines it, a column-count codeword returns no usage and a drop-mask codeword sets every truncation
        bit.
        """
        cycle = self._cycle(time)
        double = len(list(flipped_bits)) >= 2
        address = ADDRESS_UNCORRECTABLE if double else ADDRESS_CORRECTED
        self.counters[address + 4 * 9].add(cycle, INFINITY, 0, COUNTER_MAX)
        if not double:
            return
        target = self._slot(crossing)
        target.flag_may = True
        if name == "list":
            self.quarantine_may |= 1 << bank
            target.walk_cut = cycle
            target.walk_stops += 1
        elif name == "count":
            target.count_bad = True
        else:
            target.drop_bad = True

    def output_credit(self, time, channel: int) -> None:
        """``out_credit_event`` (channel 0) or ``out_credit_service`` high in ``time``.

        A credit returned while ``ready`` is low is ignored.
        """
        cycle = self._cycle(time)
        if self.ready_cycle is not None and cycle >= self.ready_cycle:
            self.credit_cycles[channel].append(cycle)

    # output checking

    def output_word(self, time, channel: int, data: int) -> list:
        """Word seen on the link (``out_valid`` high) in ``time``.

        Checks it against the expected events or service words and returns
        the new mismatch messages (also appended to ``errors``).
        """
        cycle = self._cycle(time)
        before = len(self.errors)
        self.word_cycles[channel].append(cycle)
        credits = len(self.credit_cycles[channel])
        words = len(self.word_cycles[channel])
        if words > credits or self.credit_cycles[channel][words - 1] >= cycle:
            self._error(cycle, f"word on channel {channel} without a credit returned before it")
        elif channel == CHANNEL_EVENT and self.output_flows:
            returned = bisect.bisect_left(self.credit_cycles[channel], cycle)
            if returned == words:
                self._error(cycle, "last event credit used, so the output may have stalled the event buffer")
        if channel == CHANNEL_SERVICE:
            self._service_word(cycle, data)
        else:
            self._event_word(cycle, data)
        return self.errors[before:]

    def _error(self, cycle: int, message: str) -> None:
        self.errors.append(f"{Time.at(cycle)}: {message}")

    def _service_word(self, cycle: int, data: int) -> None:
        kind = field_bits(data, 60, 2)
        address = field_bits(data, 48, 12)
        value = field_bits(data, 0, 32)
        if field_bits(data, 62, 2) != WORD_SERVICE or field_bits(data, 32, 16):
            self._error(cycle, f"service word {data:#018x} has a wrong type or reserved bits")
            return
        if kind == SERVICE_READBACK:
            if not self.readbacks:
                self._error(cycle, f"readback of {address:#05x} that was not requested")
                return
            expected_address, expected, requested = self.readbacks.popleft()
            if address != expected_address or value not in expected:
                self._error(cycle, f"readback {address:#05x}={value:#x}, expected "
                            f"{expected_address:#05x} in {expected}")
            elif ADDRESS_REFUSED <= address < ADDRESS_REFUSED + 4 * NUM_COLUMNS:
                # a clear after the request has dropped pulses that the value at the request still holds
                if all(clear <= requested for clear in self.counters[address].clears):
                    self.refusals_seen(requested, (address - ADDRESS_REFUSED) // 4, value)
        elif kind == SERVICE_REPORT:
            if not self.reports and self.report_merged and address == REPORT_ADDRESSES[0]:
                self.report_merged -= 1
                self.reports.extend((address, self.report_cycle) for address in REPORT_ADDRESSES)
            if not self.reports:
                self._error(cycle, f"report of {address:#05x} that was not requested")
                return
            expected_address, requested = self.reports.popleft()
            if len(self.reports) % len(REPORT_ADDRESSES) == 0:
                if self.report_pending:
                    self.report_pending = False
                else:
                    self.report_active = False
            latest = self.counter(expected_address, cycle)
            earliest = self.counter(expected_address, requested)
            expected = Range(min(earliest.low, latest.low), latest.high)
            if address != expected_address or value not in expected:
                self._error(cycle, f"report {address:#05x}={value}, expected {expected_address:#05x} in {expected}")
        else:
            self._error(cycle, f"service word of kind {kind}")

    def _current_event(self, cycle: int, tag: int | None):
        while self.event_cursor < len(self.events):
            event = self.events[self.event_cursor]
            if event.done_time is not None:
                self.event_cursor += 1
                continue
            if event.accepted or event.header_time is not None:
                return event
            if tag is not None and tag == event.trigger.tag:
                self._settle(event, True)
                return event
            if tag is None:
                return event
            self._settle(event, False)
            self.event_cursor += 1
        return None

    def _settle(self, event: _Event, accepted: bool) -> None:
        event.accepted = accepted
        if event.pulses is not None:
            _Counter.settle(event.pulses[0], accepted)
            _Counter.settle(event.pulses[1], not accepted)
        if accepted:
            self.triggered[event.trigger.crossing] = TriggerOutcome.ACCEPTED
            if event.loss in self.losses:
                self.losses.remove(event.loss)
        else:
            event.loss.maybe = False
            event.done_time = -INFINITY
            for covered in event.crossings:
                self.slots[covered].covers -= 1

    def _event_word(self, cycle: int, data: int) -> None:
        kind = field_bits(data, 62, 2)
        if kind == WORD_HEADER:
            self._header(cycle, data)
            return
        event = self._current_event(cycle, None)
        if event is None or event.header_time is None:
            self._error(cycle, f"event word {data:#018x} without a header")
            return
        if kind == WORD_SUMMARY:
            if event.summary is not None:
                self._error(cycle, "second summary in one event")
                return
            self._summary(event, cycle, data)
        elif kind == WORD_RECORD:
            if event.summary is None or len(event.records) >= event.summary["record_count"]:
                self._error(cycle, f"record word {data:#018x} outside the record count")
                return
            if field_bits(data, 40, 17):
                self._error(cycle, f"record word {data:#018x} has reserved bits set")
            event.records.append((cycle, field_bits(data, 61, 1), field_bits(data, 57, 4),
                                  field_bits(data, 0, RECORD_W)))
            if len(event.records) == event.summary["record_count"]:
                self._complete(event, cycle)
        else:
            self._error(cycle, f"service word {data:#018x} on the event channel")

    def _header(self, cycle: int, data: int) -> None:
        previous = self._current_event(cycle, None)
        if previous is not None and previous.header_time is not None:
            self._error(cycle, f"header before event {previous.trigger.tag} was complete")
            previous.done_time = cycle
            self.event_cursor += 1
        tag = field_bits(data, 54, 8)
        event = self._current_event(cycle, tag)
        if event is None:
            self._error(cycle, f"header {data:#018x} with no event expected")
            return
        trigger = event.trigger
        if field_bits(data, 0, 43):
            self._error(cycle, f"header {data:#018x} has reserved bits set")
        seen = (tag, field_bits(data, 45, CROSSING_W), field_bits(data, 43, 2) + 1)
        expected = (trigger.tag, trigger.crossing & CROSSING_MASK, trigger.window)
        if self.relax_header and seen[2] == expected[2]:
            seen = expected
        if seen != expected:
            self._error(cycle, f"header (tag, crossing, window) {seen}, expected {expected}")
        last = self.close_at.get(event.crossings[-1])
        if last is None or cycle < last * PHASES:
            self._error(cycle, f"header of tag {tag} before its last crossing closed")
        event.header_time = cycle

    def _summary(self, event: _Event, cycle: int, data: int) -> None:
        summary = {
            "tag": field_bits(data, 54, 8),
            "uncorrectable": field_bits(data, 53, 1),
            "trigger_lost": field_bits(data, 52, 1),
            "crossing_lost": field_bits(data, 51, 1),
            "reserved": field_bits(data, 25, 26),
            "record_count": field_bits(data, 16, 9),
            "truncated": field_bits(data, 0, NUM_COLUMNS),
        }
        event.summary = summary
        event.summary_time = cycle
        if summary["tag"] != event.trigger.tag and not self.relax_header:
            self._error(cycle, f"summary tag {summary['tag']}, expected {event.trigger.tag}")
        if summary["reserved"]:
            self._error(cycle, "summary has reserved bits set")
        if summary["record_count"] > EVENT_BUFFER_DEPTH:
            self._error(cycle, f"summary record count {summary['record_count']} above 256")
        last = self.close_at.get(event.crossings[-1])
        if last is None or cycle < last * PHASES + SETTLE_PHASE:
            self._error(cycle, f"summary of tag {event.trigger.tag} before its last crossing settled")
        # a summary waiting for a credit was formed long before it is seen, so only losses
        # before the earliest possible forming are sure to be in it
        formed = max(event.trigger.time.cycle, (last or 0) * PHASES + SETTLE_PHASE + 2)
        self._check_lost_flag(cycle, formed, summary["trigger_lost"])
        self.counters[ADDRESS_EVENTS_SENT].add(cycle - 4, cycle + COUNTER_LAG)
        for covered in event.crossings:
            slot = self._slot(covered)
            if slot.copy_done is None or slot.copy_done > cycle:
                slot.copy_done = cycle
        if summary["record_count"] == 0:
            self._complete(event, cycle)

    def _check_lost_flag(self, cycle: int, formed: int, flag: int) -> None:
        must = False
        may = False
        for loss in self.losses:
            if loss.reported or loss.cycle > cycle:
                continue
            may = True
            if not loss.maybe and not loss.soft and loss.cycle <= formed - FLAG_LAG:
                must = True
        if flag and not may:
            self._error(cycle, "summary carries the lost-trigger flag with no trigger lost")
        if not flag and must:
            self._error(cycle, "summary misses the lost-trigger flag")
        for loss in self.losses:
            if loss.reported or loss.cycle > cycle:
                continue
            if flag:
                if loss.cycle <= formed - FLAG_LAG and not loss.maybe:
                    loss.reported = True
                else:
                    loss.soft = True
        self.losses = [loss for loss in self.losses if not loss.reported]

    def _settle_optional(self, slot: _Slot, observed: dict, complete: bool) -> None:
        """Settles the undecided takes of a crossing from the records an event carried."""
        present = dict(observed)
        for column, record in slot.records:
            if present.get((column, record), 0) > 0:
                present[(column, record)] -= 1
        for take in list(slot.optional_takes):
            key = (take.column, take.record)
            if present.get(key, 0) > 0:
                present[key] -= 1
                self.resolve(take, True)
            elif complete:
                self.resolve(take, False)

    def _admitted_in(self, event: _Event, column: int, record: int) -> bool:
        for crossing in event.crossings:
            slot = self._slot(crossing)
            if (column, record) in slot.records or (column, record) in slot.optional:
                return True
        return False

    def _cap_range(self, slot: _Slot) -> Range:
        """Cap that the first trigger covering the crossing gave its run, or that each one that may be it gave."""
        caps = []
        for event in slot.covering:
            if event.done_time == -INFINITY:
                continue
            caps += [event.cap.low, event.cap.high]
            if event.accepted:
                break
        return _range_of(caps or [RUN_CAP_STEPS[0]])

    def _new_run_cap(self, event: _Event) -> Range:
        """Cap of the runs that a trigger starts, so that every run of its event fits the event buffer together.

        A crossing that only a trigger still open covers may be a shared run or a new one, so it counts as the
        one that suits each bound.
        """
        window = event.trigger.window
        shared_low = shared_high = 0
        new = 0
        open_runs = []
        for crossing in event.crossings:
            slot = self._slot(crossing)
            earlier = [other for other in slot.covering if other.done_time != -INFINITY]
            if not earlier:
                new += 1
            elif any(other.accepted for other in earlier):
                cap = self._cap_range(slot)
                shared_low += cap.low
                shared_high += cap.high
            else:
                open_runs.append(self._cap_range(slot))

        def largest(shared, share):
            for cap in RUN_CAP_STEPS:
                total = shared + new * cap + sum(share(run, cap) for run in open_runs)
                if cap * window <= EVENT_BUFFER_DEPTH and total <= EVENT_BUFFER_DEPTH:
                    return cap
            return RUN_CAP_STEPS[-1]

        return Range(largest(shared_high, lambda run, cap: max(run.high, cap)),
                     largest(shared_low, lambda run, cap: min(run.low, cap)))

    def _complete(self, event: _Event, cycle: int) -> None:
        self._provisional_relax(cycle)
        event.done_time = cycle
        self.event_cursor += 1
        summary = event.summary
        slots = [crossing & CROSSING_MASK for crossing in event.crossings]
        groups = [[] for _ in event.crossings]
        position = 0
        wildcards = {}
        for word_cycle, uncorrectable, column, record in event.records:
            stamp = record_stamp(record)
            if uncorrectable and self.relax_data and not self._admitted_in(event, column, record):
                wildcards[column] = wildcards.get(column, 0) + 1
                continue
            if stamp not in slots:
                self._error(word_cycle, f"record {record:#012x} of column {column} outside the window")
                continue
            index = slots.index(stamp)
            if index < position:
                self._error(word_cycle, f"record {record:#012x} out of crossing order")
            position = max(position, index)
            groups[index].append((column, record))
            if uncorrectable and not self.relax_flags:
                self._error(word_cycle, f"record {record:#012x} flagged uncorrectable")

        must = 0
        may = 0
        flag_may = self.relax_flags
        flag_must = False
        for index, crossing in enumerate(event.crossings):
            slot = self._slot(crossing)
            flag_may = flag_may or slot.flag_may
            flag_must = flag_must or slot.drop_bad or slot.count_bad or slot.list_bad
            loss_may = self.relax_walk or slot.list_bad or "list" in slot.maybe_bad or bool(wildcards)
            if slot.maybe_bad & {"count", "drop"}:
                may = ALL_COLUMNS
            excused = set()
            if slot.walk_cut is not None:
                excused = {key for key, taken in slot.taken_at.items() if taken < slot.walk_cut}
            if slot.drop_bad:
                must = may = ALL_COLUMNS
            must |= slot.drop_must
            may |= slot.drop_must | slot.drop_may
            cap = self._cap_range(slot)
            observed = _multiset(groups[index])
            certain = _multiset(slot.records)
            allowed = _multiset(slot.records + slot.optional)
            extra = _subtract(observed, allowed)
            for column, record in extra:
                self._error(cycle, f"tag {event.trigger.tag}: record {record:#012x} of column {column} "
                            f"was not admitted for crossing {crossing & CROSSING_MASK}")
            missing = _subtract(allowed, observed)
            missing_certain = _subtract(certain, observed)
            count = len(groups[index]) - len(extra)
            for column, _ in missing:
                may |= 1 << column
                if wildcards.get(column, 0) > 0:
                    wildcards[column] -= 1
                else:
                    must |= 1 << column
            complete = count < cap.low
            walked = complete and slot.walk_stops > 0
            if walked:
                flag_must = True
                if len(missing) < slot.walk_stops:
                    self._error(cycle, f"tag {event.trigger.tag}: the walk of crossing {crossing & CROSSING_MASK} "
                                f"went past an uncorrectable link word")
            if self.relax_walk or wildcards:
                may = ALL_COLUMNS
            if slot.count_bad and (slot.list_bad or walked):
                must = may = ALL_COLUMNS
            if count > cap.high:
                self._error(cycle, f"tag {event.trigger.tag}: {count} records of crossing "
                            f"{crossing & CROSSING_MASK}, above the cap {cap.high}")
            self._settle_optional(slot, observed, complete and not loss_may and slot.walk_cut is None)
            if complete and not loss_may:
                for column, record in missing_certain:
                    if (column, record) in excused:
                        continue
                    self._error(cycle, f"tag {event.trigger.tag}: record {record:#012x} of column {column} "
                                f"missing from crossing {crossing & CROSSING_MASK}")
            if not slot.cap_counted:
                slot.cap_counted = True
                low = max(0, len(slot.records) - cap.high)
                high = max(0, len(slot.records) + len(slot.optional) - cap.low)
                if high:
                    start = (self.close_at.get(crossing, 0)) * PHASES + SETTLE_PHASE
                    self.counters[ADDRESS_RUN_CAP_DROPS].add(start, event.summary_time + COUNTER_LAG, low, high)

        # a copy is never cut, so no crossing is lost
        if summary["crossing_lost"]:
            self._error(cycle, f"tag {event.trigger.tag}: crossing_lost set")
        truncated = summary["truncated"]
        if must & ~truncated:
            self._error(cycle, f"tag {event.trigger.tag}: truncation bits {must & ~truncated:#06x} missing "
                        f"(seen {truncated:#06x})")
        if truncated & ~may:
            self._error(cycle, f"tag {event.trigger.tag}: truncation bits {truncated & ~may:#06x} not expected "
                        f"(seen {truncated:#06x})")
        if summary["uncorrectable"] and not (flag_may or flag_must):
            self._error(cycle, f"tag {event.trigger.tag}: summary flagged uncorrectable")
        if flag_must and not summary["uncorrectable"]:
            self._error(cycle, f"tag {event.trigger.tag}: summary misses the uncorrectable flag of a slot word")

    # results

    def expected_events(self) -> list:
        """``ExpectedEvent`` list in trigger order, as far as known now.

        Lost triggers are left out.  Triggers whose acceptance is still open
        have ``settled`` False.
        """
        result = []
        for event in self.events:
            if event.done_time == -INFINITY:
                continue
            trigger = event.trigger
            expected = ExpectedEvent(trigger.tag, trigger.crossing, trigger.window,
                                     settled=event.accepted or event.header_time is not None)
            for crossing in event.crossings:
                slot = self._slot(crossing)
                expected.crossings.append(crossing)
                expected.records.append(list(slot.records))
                expected.optional.append(list(slot.optional))
                expected.cap.append(self._cap_range(slot))
                expected.truncated_must |= slot.drop_must
                expected.truncated_may |= slot.drop_must | slot.drop_may
            result.append(expected)
        return result

    def settle_open_triggers(self, time) -> None:
        """The event link has drained, so every trigger still open was lost.

        Call it only when every accepted trigger has had time to send its
        event; a later header of such a trigger is then an error.  A trigger
        whose window closed less than ``EVENT_DUE_CROSSINGS`` ago stays open,
        because a latency raised after it holds the trigger pointer.
        """
        cycle = self._cycle(time)
        for event in self.events:
            if not event.accepted and event.header_time is None and event.done_time is None:
                closed = self.close_at.get(event.crossings[-1])
                if closed is not None and closed + EVENT_DUE_CROSSINGS <= cycle // PHASES:
                    self._settle(event, False)

    def outstanding(self):
        """Events not yet complete on the link and service words not yet seen.

        Returns ``(events, service)``: accepted or still open triggers as
        ``Trigger`` objects, and ``(kind, address)`` pairs.
        """
        events = [event.trigger for event in self.events if event.done_time is None]
        service = [(SERVICE_READBACK, address) for address, _, _ in self.readbacks]
        service += [(SERVICE_REPORT, address) for address, _ in self.reports]
        return events, service

    def expected_service(self) -> list:
        """Pending expected service words as ``(kind, address, allowed)``."""
        result = [(SERVICE_READBACK, address, value) for address, value, _ in self.readbacks]
        result += [(SERVICE_REPORT, address, None) for address, _ in self.reports]
        return result

    def counter(self, address: int, time) -> Range:
        """Allowed value of the counter at ``address`` for a read whose first access cycle is ``time``."""
        cycle = as_cycle(time)
        if address == ADDRESS_CREDIT_ERRORS:
            return self._credit_errors(cycle)
        value = self.counters[address].value(cycle)
        if address == ADDRESS_RUN_CAP_DROPS:
            value = Range(value.low, min(COUNTER_MAX, value.high + self._uncounted_drops(cycle)))
        return value

    def _uncounted_drops(self, cycle: int) -> int:
        """Run-cap drops that copies of events not yet seen may have counted by ``cycle``.

        The model counts them when the event that covers the crossing completes, but the design counts them
        during the copy, so a read before the event is seen may include them.
        """
        pending = 0
        seen = set()
        for event in self.events[self.event_cursor:]:
            if event.done_time is not None:
                continue
            for crossing in event.crossings:
                slot = self.slots.get(crossing)
                if crossing in seen or slot is None:
                    continue
                seen.add(crossing)
                closed = self.close_at.get(crossing)
                if slot.cap_counted or closed is None or cycle < closed * PHASES + SETTLE_PHASE:
                    continue
                pending += max(0, len(slot.records) + len(slot.optional) - self._cap_range(slot).low)
        return pending

    def _credit_errors(self, cycle: int) -> Range:
        counts = []
        for early in (False, True):
            counter = _Counter()
            for channel in (CHANNEL_EVENT, CHANNEL_SERVICE):
                for error_cycle in _credit_drops(self.credit_cycles[channel], self.word_cycles[channel], early):
                    counter.add(error_cycle, error_cycle + COUNTER_LAG)
            for clear in self.credit_clears:
                counter.clear(clear)
            counts.append(counter.value(cycle))
        return Range(min(value.low for value in counts), max(value.high for value in counts))

    def _status(self, cycle: int):
        choices = {0}
        if self.ready_cycle is not None and cycle > self.ready_cycle:
            choices = {1}
        elif self.ready_cycle is not None and cycle == self.ready_cycle:
            choices = {0, 1}

        # a quarantined bank stays so until its rebuild may have ended, and must be back once it has
        for bank in range(NUM_BANKS):
            bit = 1 << (4 + bank)
            if self.quarantined >> bank & 1:
                earliest, latest = self.restore_window(bank)
                if latest is not None and cycle > latest:
                    allowed = (0,)
                elif earliest is not None and cycle >= earliest:
                    allowed = (0, bit)
                else:
                    allowed = (bit,)
            elif self.quarantine_may >> bank & 1:
                due = self.quarantine_due(bank)
                allowed = (bit,) if due is not None and cycle > due else (0, bit)
            else:
                allowed = (0,)
            choices = {value | extra for value in choices for extra in allowed}

        # the credit error bit follows the dropped returns, not CREDIT_ERRORS, which a write clears on its own
        drops = []
        for early in (False, True):
            drops.append([drop for channel in (CHANNEL_EVENT, CHANNEL_SERVICE)
                          for drop in _credit_drops(self.credit_cycles[channel], self.word_cycles[channel], early)])
        # an error may reach its bit up to COUNTER_LAG cycles late, so a clear in that time may leave it set
        for bit, variants in ((1, [self.protocol_errors]), (2, drops)):
            possible = False
            certain = True
            for sources in variants:
                clears = self.status_clears[bit]
                live = [source for source in sources if not any(clear > source for clear in clears)]
                open_ = [source for source in sources if not any(clear > source + COUNTER_LAG for clear in clears)]
                possible = possible or any(source <= cycle for source in open_)
                certain = certain and any(source <= cycle - COUNTER_LAG for source in live)
            if certain:
                choices = {value | 1 << bit for value in choices}
            elif possible:
                choices |= {value | 1 << bit for value in choices}
        return frozenset(choices)

    def finish(self, time) -> list:
        """Checks what must have happened by ``time`` and returns ``errors``.

        Call it after the link has drained: every accepted trigger whose
        window closed at least four crossings before ``time`` must have
        produced its event, and every queued service word must have left.
        """
        cycle = self._cycle(time)
        for event in self.events:
            if event.done_time is not None or not event.accepted:
                continue
            closed = self.close_at.get(event.crossings[-1])
            if closed is not None and closed + EVENT_DUE_CROSSINGS <= cycle // PHASES:
                self._error(cycle, f"event of tag {event.trigger.tag} (crossing "
                            f"{event.trigger.crossing & CROSSING_MASK}) never completed")
        for bank in self.quarantine_dues:
            due = self.quarantine_due(bank)
            if due < cycle:
                self._error(cycle, f"bank {bank} not quarantined by {Time.at(due)}")
        for address, _, _ in self.readbacks:
            self._error(cycle, f"readback of {address:#05x} never sent")
        if self.reports:
            self._error(cycle, f"{len(self.reports)} report words never sent")
        return self.errors

    @staticmethod
    def _counter_addresses():
        addresses = [ADDRESS_REFUSED + 4 * column for column in range(NUM_COLUMNS)]
        addresses += [ADDRESS_LATE + 4 * column for column in range(NUM_COLUMNS)]
        addresses += list(range(ADDRESS_PROTOCOL_ERRORS, ADDRESS_POINTER_DISAGREEMENTS + 4, 4))
        addresses += [ADDRESS_CORRECTED + 4 * source for source in range(NUM_UPSET_SOURCES)]
        addresses += [ADDRESS_UNCORRECTABLE + 4 * source for source in range(NUM_UPSET_SOURCES)]
        return addresses


COLUMN_GRANT_CYCLES = 4


def _admit(column, usage, slot_count, quota, threshold, capacity, trusted=True):
    """None when the record is admitted, else the name of the failed test."""
    if slot_count >= SLOT_COUNT_CAP:
        return "count cap"
    if usage[column] >= quota:
        return "quota"
    if usage[column] < RESERVE:
        return None
    if not trusted:
        return "shared count recounted"
    shared = sum(max(0, value - RESERVE) for value in usage)
    if shared >= capacity:
        return "pool"
    held = usage[column] - RESERVE
    free = capacity - shared
    if threshold >= THRESHOLD_UNITY:
        passed = held < free << (threshold - THRESHOLD_UNITY)
    else:
        passed = held << (THRESHOLD_UNITY - threshold) < free
    return None if passed else "threshold"


def _next_phase(cycle: int, phase: int) -> int:
    return cycle + (phase - cycle) % PHASES


def _multiset(items):
    counts = {}
    for item in items:
        counts[item] = counts.get(item, 0) + 1
    return counts


def _subtract(left, right):
    if not isinstance(left, dict):
        left = _multiset(left)
    if not isinstance(right, dict):
        right = _multiset(right)
    result = []
    for item, count in left.items():
        result.extend([item] * max(0, count - right.get(item, 0)))
    return result


def _credit_drops(credits, words, early):
    """Cycles of credit returns that found the counter at 8.

    With ``early`` a word seen in cycle t leaves the counter in cycle t-1,
    otherwise in cycle t.
    """
    changes = {}
    for cycle in credits:
        changes.setdefault(cycle, [0, 0])[0] += 1
    for cycle in words:
        changes.setdefault(cycle - 1 if early else cycle, [0, 0])[1] += 1
    count = 0
    drops = []
    for cycle in sorted(changes):
        returned, taken = changes[cycle]
        count -= taken
        if returned:
            if count + returned > OUTPUT_CREDITS:
                drops.append(cycle)
            count = min(OUTPUT_CREDITS, count + returned)
    return drops
