import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from admission_model import (
    ADMITTED,
    BANK_DEPTH,
    CROSSING_W,
    LATE,
    NUM_BANKS,
    NUM_COLUMNS,
    NUM_SLOTS,
    QUOTA_RESET,
    RECORD_W,
    REFUSED,
    COUNT_LSB,
    LIST_LSB,
    LIST_W,
    RESERVE,
    SLOT_COUNT_W,
    AdmissionModel,
    field,
)

CLOCK_NS = 4
PHASES = 8
SETTLE_PHASE = 5
QUOTA_W = 13
USAGE_W = 13
RELEASE_GROUP = 4
TAKE_TO_DECIDE = 2
TAKE_TO_WRITE = 3
READ_TO_RETURN = 3
READ_TO_DATA = 2
START_LIMIT = 6000
WAIT_LIMIT = 40
ALL_BANKS = (1 << NUM_BANKS) - 1


class GapError(AssertionError):
    pass


class ReleaseBench:
    """Admission, index, banks and release together, with the pointers driven by the test.

    The model decides every record with the usage that the specification gives its decision:
    admissions decided before it and the usage return of group k of a release that started in
    cycle g once the decision is in cycle g + 4 + k or later. It has no free-entry term, because
    with every bank in service a record is never refused for want of an entry.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = AdmissionModel()
        self.cycle = 0
        self.phase = 0
        self.write = 0
        self.trigger = NUM_SLOTS - 1
        self.expiry = NUM_SLOTS - 1
        self.records = deque()
        self.takes = {}
        self.outcomes = {}
        self.returns = {}
        self.releases = []
        self.offered_since = None
        self.next_trigger = None
        self.hooks = {}
        self.last_take = None
        self.take_cycles = []
        self.started = False
        self.live_time = False
        self.last_decision = None
        self.reload = None
        self.landing = {}
        self.offset = [0] * NUM_COLUMNS
        self.check_counters = False

        # the test plays the matcher: crossings not yet copied, crossings to hold, held words to offer
        self.blocked = set()
        self.holds = set()
        self.held = deque()
        self.offering = False
        self.captures = {}
        self.holds_taken = []
        self.held_returns = []

    def signal(self, name):
        return int(getattr(self.dut, name).value)

    def record(self, stamp):
        return (self.rng.getrandbits(RECORD_W - CROSSING_W) << CROSSING_W) | (stamp % NUM_SLOTS)

    def drive_config(self):
        quota = 0
        for column in reversed(range(NUM_COLUMNS)):
            quota = (quota << QUOTA_W) | self.model.quota[column]
        self.dut.quota.value = quota
        self.dut.threshold.value = self.model.threshold

    def drive_time(self):
        dut = self.dut
        dut.phase.value = self.phase
        dut.boundary.value = int(self.phase == 0)
        dut.settle.value = int(self.phase == SETTLE_PHASE)
        dut.write_ptr.value = self.write
        dut.trigger_ptr.value = self.trigger
        dut.expiry_ptr.value = self.expiry

    async def start(self):
        dut = self.dut
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        dut.record_valid.value = 0
        dut.record_data.value = 0
        dut.ready.value = 0
        dut.reload_valid.value = 0
        dut.reload_column.value = 0
        dut.reload_value.value = 0
        self.drive_gate()
        self.drive_time()
        self.drive_config()
        dut.rst_n.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        clearing_seen = False
        for _ in range(START_LIMIT):
            await self.step()
            clearing_seen = clearing_seen or bool(self.signal("clearing"))
            if clearing_seen and not self.signal("clearing") and not self.signal("sweeping"):
                break
        else:
            raise GapError("index clear or relink sweep did not finish")
        await self.idle(16)
        self.started = True

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        if self.cycle > 1:
            self.phase = (self.phase + 1) % PHASES
            if self.phase == 0 and self.live_time:
                self.write = (self.write + 1) % NUM_SLOTS
                self.trigger = (self.trigger + 1) % NUM_SLOTS
            if self.phase == 0 and self.next_trigger is not None:
                self.trigger = self.next_trigger
                self.next_trigger = None
        for hook in self.hooks.pop(self.cycle, []):
            hook()
        self.drive_time()
        self.drive_config()
        dut.ready.value = int(self.started)
        self.drive_reload()
        self.drive_gate()
        offered = self.records[0] if self.records else None
        dut.record_valid.value = int(offered is not None)
        if offered:
            dut.record_data.value = (offered[0] << RECORD_W) | offered[1]
            if self.offered_since is None:
                self.offered_since = self.cycle
        await ReadOnly()
        self.sample(offered)

    def sample(self, offered):
        cycle = self.cycle
        if self.started and self.signal("in_service") != ALL_BANKS:
            raise GapError(f"cycle {cycle}: banks in service {self.signal('in_service'):04b}")

        if offered and self.signal("record_ready"):
            column, record = offered
            self.takes[cycle + TAKE_TO_DECIDE] = (cycle, column, record, self.pointers_now())
            self.records.popleft()
            self.last_take = (cycle, self.offered_since, column)
            self.take_cycles.append(cycle)
            self.offered_since = None
        elif offered and self.offered_since is not None and cycle - self.offered_since > WAIT_LIMIT:
            raise GapError(f"cycle {cycle}: record of column {offered[0]} offered for {WAIT_LIMIT} cycles")

        # release start: the slot is read now and its usage returns from three cycles on
        hold_taken = self.signal("hold_taken")
        if hold_taken and not self.signal("release_start"):
            raise GapError(f"cycle {cycle}: hold_taken without a release start")
        if self.signal("release_start"):
            slot = self.model.release(self.expiry)
            held = self.expiry in self.holds
            if bool(hold_taken) != held:
                raise GapError(f"cycle {cycle}: crossing {self.expiry} started with hold_taken {hold_taken}")
            if held:
                self.holds_taken.append((cycle, self.expiry))
                self.captures[cycle + READ_TO_DATA] = (self.expiry, slot)
            else:
                self.releases.append((cycle, self.expiry, sum(slot.counts)))
                self.schedule_return(cycle + READ_TO_RETURN, slot.counts)
        capture = self.captures.pop(cycle, None)
        if capture:
            self.keep(*capture)

        # held return: usage of group k comes back in cycle h + 1 + k
        if self.signal("held_ready"):
            if not (self.offering and self.held):
                raise GapError(f"cycle {cycle}: held_ready with nothing offered")
            crossing, counts, _, _ = self.held.popleft()
            self.held_returns.append((cycle, crossing, self.expiry, self.trigger))
            self.schedule_return(cycle + 1, counts)
        if self.signal("held_return") != self.signal("held_ready"):
            raise GapError(f"cycle {cycle}: held_return differs from held_ready")
        if self.signal("expiry_advance"):
            self.expiry = (self.expiry + 1) % NUM_SLOTS

        # the counters now hold every update up to the cycle before
        if self.check_counters:
            self.compare_counters()

        # a decision in this cycle sees every return of the cycles before
        take = self.takes.pop(cycle, None)
        if take:
            take_cycle, column, record, pointers = take
            decision = self.model.decide(column, record, pointers, 0, True)
            decision.take_cycle = take_cycle
            self.outcomes[take_cycle + TAKE_TO_WRITE] = decision
            self.last_decision = (cycle, column, decision.outcome)
        for group, amounts in self.returns.pop(cycle, []):
            for index, amount in enumerate(amounts):
                self.model.give_back(group * RELEASE_GROUP + index, amount)
        for column, offset in self.landing.pop(cycle, []):
            self.model.usage[column] += offset - self.offset[column]
            self.offset[column] = offset
        self.check_outcome()

    def schedule_return(self, first, counts):
        for group in range(NUM_COLUMNS // RELEASE_GROUP):
            amounts = counts[group * RELEASE_GROUP:(group + 1) * RELEASE_GROUP]
            self.returns.setdefault(first + group, []).append((group, amounts))

    def keep(self, crossing, slot):
        """Keeps the slot word that the hold read, as the crossing reader would."""
        if not self.signal("release_read_valid") or self.signal("release_read_uncorrectable"):
            raise GapError(f"cycle {self.cycle}: slot of held crossing {crossing} not read cleanly")
        word = self.signal("release_read_data")
        counts = [field(word, COUNT_LSB + column * SLOT_COUNT_W, SLOT_COUNT_W) for column in range(NUM_COLUMNS)]
        if counts != slot.counts:
            raise GapError(f"crossing {crossing}: index column counts {counts}, model {slot.counts}")
        lists = field(word, LIST_LSB, NUM_BANKS * LIST_W)
        self.held.append((crossing, slot.counts, lists, sum(slot.counts)))

    def drive_gate(self):
        dut = self.dut
        dut.release_ready.value = int(self.expiry not in self.blocked and self.expiry not in self.holds)
        dut.release_hold.value = int(self.expiry in self.holds)
        offer = self.held[0] if self.offering and self.held else None
        dut.held_valid.value = int(offer is not None)
        dut.held_list_bad.value = 0
        dut.held_counts_bad.value = 0
        if offer:
            _, counts, lists, _ = offer
            dut.held_list.value = lists
            dut.held_counts.value = sum(count << (SLOT_COUNT_W * column) for column, count in enumerate(counts))

    def free_entries(self):
        free = self.signal("free_count")
        prefetch = self.signal("prefetch_count")
        return sum(((free >> (11 * bank)) & 0x7FF) + ((prefetch >> (2 * bank)) & 3) for bank in range(NUM_BANKS))

    def check_entries(self, where, held_records):
        """Free and prefetched entries against the records that the index and the held crossings keep."""
        live = sum(sum(slot.counts) for slot in self.model.slots.values())
        expected = NUM_BANKS * BANK_DEPTH - live - held_records
        if self.signal("splice_valid"):
            raise GapError(f"{where}: splice still waiting")
        if self.free_entries() != expected:
            raise GapError(f"{where}: {self.free_entries()} free entries, expected {expected} with {live} records "
                           f"in the index and {held_records} held")

    def drive_reload(self):
        """Drive the reload chosen for this cycle with the value the audit would send.

        The audit value is the usage at the start of the cycle without the admission decided in
        the cycle before, moved by the column's new offset from its true usage. Decisions see it
        from two cycles on.
        """
        dut = self.dut
        if self.reload is None:
            dut.reload_valid.value = 0
            return
        column, offset = self.reload
        self.reload = None
        true_usage = self.model.usage[column] - self.offset[column]
        admitted = self.last_decision == (self.cycle - 1, column, ADMITTED)
        dut.reload_valid.value = 1
        dut.reload_column.value = column
        dut.reload_value.value = true_usage - int(admitted) + offset
        self.landing.setdefault(self.cycle + 1, []).append((column, offset))

    def compare_counters(self):
        self.check_usage(f"cycle {self.cycle}")
        shared = self.signal("shared")
        if shared != self.model.shared():
            raise GapError(f"cycle {self.cycle}: shared count {shared}, model {self.model.shared()}")

    def pointers_now(self):
        return self.write, self.trigger, self.expiry

    def check_outcome(self):
        decision = self.outcomes.pop(self.cycle, None)
        refused = self.signal("refused")
        late = self.signal("late")
        appended = self.signal("append_valid")
        if decision is None:
            if refused or late or appended:
                raise GapError(f"cycle {self.cycle}: refused {refused:04x} late {late:04x} appends {appended:04b}")
            return
        bit = 1 << decision.column
        expected = (
            bit if decision.outcome == REFUSED else 0,
            bit if decision.outcome == LATE else 0,
            decision.outcome == ADMITTED,
        )
        if (refused, late, bool(appended)) != expected:
            raise GapError(
                f"cycle {self.cycle}: record of column {decision.column} for crossing {decision.stamp} taken in "
                f"cycle {decision.take_cycle}, expected {decision.outcome} {decision.reason}, got refused "
                f"{refused:04x} late {late:04x} appends {appended:04b}"
            )

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit):
        for _ in range(limit):
            if not self.records:
                break
            await self.step()
        else:
            raise GapError(f"{len(self.records)} records not taken in {limit} cycles")
        await self.idle(TAKE_TO_WRITE + 2)

    def check_usage(self, where):
        usage = self.signal("usage")
        for column in range(NUM_COLUMNS):
            value = (usage >> (USAGE_W * column)) & ((1 << USAGE_W) - 1)
            if value != self.model.usage[column]:
                raise GapError(f"{where}: usage of column {column} is {value}, model {self.model.usage[column]}")

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        raise GapError(f"{what} not seen within {limit} cycles")

    async def before_boundary(self):
        while self.phase != PHASES - 1:
            await self.step()


FILL_FIRST = 130
FILL_CROSSINGS = 60
WRITE_POINTER = FILL_FIRST + FILL_CROSSINGS
TRIAL_COLUMNS = (0, 5, 10, 15)
POOL_COLUMNS = (1, 2, 3, 4)
POOL_OFFERS = (2800, 330, 40, 10)
OFFSETS = range(-2, 8)
POOL_THRESHOLD = 7


async def gap_trials(dut, seed, trial_quota):
    """Every entry held, a release of one record, and a record of its column offered around it.

    A decision that sees the usage return must admit the record although the release has not
    spliced its list yet when the record is offered. The release starts in a settle phase, or
    four cycles after an empty release so that it starts in phase 1 when no record is taken.
    """
    bench = ReleaseBench(dut, seed)
    bench.write = WRITE_POINTER
    await bench.start()
    bench.model.threshold = POOL_THRESHOLD
    for column in TRIAL_COLUMNS:
        bench.model.quota[column] = trial_quota

    plan = [(column, offset, shifted) for shifted in (False, True) for column in TRIAL_COLUMNS for offset in OFFSETS]
    crossings = []
    crossing = 0
    for _, _, shifted in plan:
        crossing += int(shifted)
        crossings.append(crossing)
        crossing += 1
    if crossing > FILL_FIRST:
        raise GapError(f"{crossing} trial crossings overlap the fill crossings")

    # one record per trial crossing, every column up to its reserve, then the pool
    placed = [0] * NUM_COLUMNS
    for (column, _, _), crossing in zip(plan, crossings):
        bench.records.append((column, bench.record(crossing)))
        placed[column] += 1
    for column in range(NUM_COLUMNS):
        for index in range(RESERVE - placed[column]):
            bench.records.append((column, bench.record(FILL_FIRST + index % FILL_CROSSINGS)))
    for column, count in zip(POOL_COLUMNS, POOL_OFFERS):
        for index in range(count):
            bench.records.append((column, bench.record(FILL_FIRST + index % FILL_CROSSINGS)))
    await bench.drain(4 * len(bench.records))
    await bench.idle(16)

    usage = bench.model.usage
    if sum(usage) != NUM_BANKS * BANK_DEPTH or min(usage) < RESERVE or any(usage[c] != RESERVE for c in TRIAL_COLUMNS):
        raise GapError(f"fill left usage {usage}")
    if bench.signal("has_free"):
        raise GapError(f"banks {bench.signal('has_free'):04b} still have a free entry with every entry held")
    bench.check_usage("after the fill")

    # release the empty crossing before the first trial
    await bench.before_boundary()
    bench.next_trigger = 0
    await bench.idle(3 * PHASES)

    gap_cases = set()
    for index, ((column, offset, shifted), crossing) in enumerate(zip(plan, crossings)):
        await bench.before_boundary()
        bench.next_trigger = crossing + 1
        boundary = bench.cycle + 1
        start = boundary + SETTLE_PHASE + (4 if shifted else 0)
        stamp = FILL_FIRST + index % FILL_CROSSINGS

        def offer(column=column, stamp=stamp):
            bench.records.append((column, bench.record(stamp)))

        bench.hooks.setdefault(start + offset, []).append(offer)
        while bench.cycle < start + offset + 1 or bench.records or bench.takes or bench.outcomes:
            await bench.step()
        await bench.idle(2 * PHASES)

        release_cycle, released, count = bench.releases[-1]
        take_cycle, offered_cycle, _ = bench.last_take
        if released != crossing or count != 1:
            raise GapError(f"trial {index}: released crossing {released} with {count} records")
        group = column // RELEASE_GROUP
        first_seen = release_cycle + TAKE_TO_DECIDE + group
        gap = offered_cycle >= first_seen and offered_cycle <= release_cycle + READ_TO_RETURN
        if gap:
            gap_cases.add((group, (release_cycle - boundary) % PHASES, offered_cycle - release_cycle))
        dut._log.info(
            f"trial {index}: column {column}, release in phase {(release_cycle - boundary) % PHASES}, "
            f"offered at {offered_cycle - release_cycle:+d}, taken at {take_cycle - release_cycle:+d}, "
            f"usage {bench.model.usage[column]}"
        )

        # top the buffer up again, by one record of the column if its gap record was refused
        bench.records.append((column, bench.record(stamp)))
        await bench.drain(WAIT_LIMIT)
        if sum(bench.model.usage) != NUM_BANKS * BANK_DEPTH:
            raise GapError(f"trial {index}: {sum(bench.model.usage)} entries held after the top-up")
        bench.check_usage(f"trial {index}")

    # the gap holds the cycles from the first decision that sees the return to the splice
    expected = {(0, 5, 2), (0, 5, 3), (1, 5, 3), (0, 1, 2), (0, 1, 3), (1, 1, 3)}
    if not expected <= gap_cases:
        raise GapError(f"gap cases {sorted(expected - gap_cases)} never built")


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def reserve_across_release_gap(dut):
    await gap_trials(dut, 61, QUOTA_RESET)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def quota_across_release_gap(dut):
    """The trial columns sit at a quota of 64, so the counts of the cycle before a take refuse them."""
    await gap_trials(dut, 63, RESERVE)


RELOAD_COLUMNS = range(8)
RELOAD_LATENCY = 20
RELOAD_CROSSINGS = 400


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def reload_meets_updates(dut):
    """Audit reloads of busy columns, merged with admissions and usage returns around them.

    The usage counters and the shared count must equal the model in every cycle.
    """
    bench = ReleaseBench(dut, 62)
    bench.write = RELOAD_LATENCY
    await bench.start()
    bench.check_counters = True
    bench.live_time = True

    meetings = {"admission": 0, "return": 0}
    pending = {}
    decided = {}
    for _ in range(RELOAD_CROSSINGS * PHASES):
        if not bench.records:
            open_crossings = (bench.write - bench.trigger) % NUM_SLOTS
            stamp = (bench.trigger + 1 + bench.rng.randrange(open_crossings)) % NUM_SLOTS
            bench.records.append((bench.rng.choice(RELOAD_COLUMNS), bench.record(stamp)))
        issue = bench.cycle + 1
        free = [column for column in RELOAD_COLUMNS if pending.get(column, -10) < issue - 2]
        if bench.rng.random() < 0.3 and free:
            column = bench.rng.choice(free)
            bench.reload = (column, bench.rng.randrange(4))
            pending[column] = issue
        await bench.step()

        # reloads issued two cycles ago met by the updates of their column since
        if bench.last_decision and bench.last_decision[2] == ADMITTED:
            decided[bench.last_decision[0]] = bench.last_decision[1]
        for column, issued in pending.items():
            if issued != bench.cycle - 2:
                continue
            if column in (decided.get(issued - 1), decided.get(issued), decided.get(issued + 1)):
                meetings["admission"] += 1
            group = column // RELEASE_GROUP
            if any(start + READ_TO_RETURN + group in (issued, issued + 1) for start, _, _ in bench.releases[-2:]):
                meetings["return"] += 1
    bench.records.clear()
    await bench.idle(4 * PHASES)

    dut._log.info(f"{sum(bench.model.admitted)} admitted, {len(bench.releases)} releases, meetings {meetings}")
    if min(meetings.values()) < 20:
        raise GapError(f"too few reloads met by an update of their column: {meetings}")


HOLD_WRITE = 40
HOLD_CROSSINGS = range(1, 8)
HOLD_RECORDS = 24
HELD_CROSSING = 2
RETURN_LIMIT = 16
RELEASE_BUSY = 4
RETURN_PHASE = 3


async def fill_crossings(bench, crossings, per_crossing):
    for crossing in crossings:
        for _ in range(per_crossing):
            bench.records.append((bench.rng.randrange(NUM_COLUMNS), bench.record(crossing)))
    await bench.drain(WAIT_LIMIT * len(bench.records))
    await bench.idle(16)


async def close_up_to(bench, trigger):
    await bench.before_boundary()
    bench.next_trigger = trigger
    await bench.idle(3 * PHASES)


async def hold_one(bench, trigger, blocked=()):
    """Fills the crossings, then holds one crossing while the trigger pointer passes it."""
    bench.write = HOLD_WRITE
    await bench.start()
    bench.check_counters = True
    await fill_crossings(bench, HOLD_CROSSINGS, HOLD_RECORDS)
    bench.check_entries("after the fill", 0)

    bench.holds.add(HELD_CROSSING)
    bench.blocked.update(blocked)
    await close_up_to(bench, trigger)
    await bench.idle(2 * PHASES)
    taken = [crossing for _, crossing in bench.holds_taken]
    if taken != [HELD_CROSSING]:
        raise GapError(f"holds taken of crossings {taken}")
    if bench.signal("held_count") != 1:
        raise GapError(f"held_count {bench.signal('held_count')} with one crossing held")
    if not bench.held or bench.held[0][3] == 0:
        raise GapError("held crossing kept no records")
    bench.check_entries(f"crossing {HELD_CROSSING} held", bench.held[0][3])
    return bench.held[0][3]


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def hold_until_copy_ends(dut):
    """A held crossing keeps its entries and usage until the test, as the matcher, offers its word back.

    Its slot is cleared and the expiry pointer moves on, so the crossing after it is released as usual.
    The usage groups of the return must reach the counters in cycles h + 1 to h + 4.
    """
    bench = ReleaseBench(dut, 64)
    held_records = await hold_one(bench, 4)
    released = [crossing for _, crossing, _ in bench.releases]
    if released != [NUM_SLOTS - 1, 0, 1, 3]:
        raise GapError(f"released crossings {released} around the hold")

    # nothing comes back while the copy runs
    await bench.idle(8 * PHASES)
    bench.check_entries(f"crossing {HELD_CROSSING} still held", held_records)

    offered = bench.cycle + 1
    bench.offering = True
    await bench.run_until(lambda: bench.held_returns, RETURN_LIMIT, "held return")
    returned_cycle, crossing, _, _ = bench.held_returns[0]
    await bench.idle(2 * PHASES)
    if crossing != HELD_CROSSING or bench.signal("held_count") != 0:
        raise GapError(f"returned crossing {crossing}, held_count {bench.signal('held_count')}")
    bench.check_entries("after the held return", 0)
    dut._log.info(f"{held_records} records held, returned {returned_cycle - offered} cycles after the offer")


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def held_return_behind_due_release(dut):
    """The held word is offered in the settle phase in which the release of the next crossing becomes due.

    Crossing 3 is released in that settle phase and crossing 4 four cycles later, in phase 1. The return
    would meet the usage groups of the second release in the phase 3 that follows, so it must start in
    phase 3 of the next crossing.
    """
    bench = ReleaseBench(dut, 65)
    held_records = await hold_one(bench, 5, blocked=(HELD_CROSSING + 1,))
    released = [crossing for _, crossing, _ in bench.releases]
    if released != [NUM_SLOTS - 1, 0, 1] or bench.expiry != HELD_CROSSING + 1:
        raise GapError(f"released crossings {released}, expiry {bench.expiry} while crossing 3 is copied")

    # the copy of crossing 3 ends in the settle phase in which the held word is offered
    await bench.idle(2 * PHASES)
    while bench.phase != SETTLE_PHASE - 1:
        await bench.step()
    bench.blocked.clear()
    bench.offering = True
    offered = bench.cycle + 1
    await bench.run_until(lambda: bench.held_returns, 3 * PHASES, "held return")
    await bench.idle(2 * PHASES)

    returned_cycle, crossing, _, _ = bench.held_returns[0]
    starts = {released: cycle for cycle, released, _ in bench.releases}
    expected = {HELD_CROSSING + 1: offered, HELD_CROSSING + 2: offered + RELEASE_BUSY}
    if {key: starts.get(key) for key in expected} != expected:
        raise GapError(f"releases started in cycles {starts}, expected {expected}")
    if returned_cycle != offered + 2 * PHASES + RETURN_PHASE - SETTLE_PHASE:
        raise GapError(f"held return in cycle {returned_cycle}, offered in {offered}")
    if crossing != HELD_CROSSING or bench.signal("held_count") != 0:
        raise GapError(f"returned crossing {crossing}, held_count {bench.signal('held_count')}")
    bench.check_entries("after the held return", 0)
    dut._log.info(f"{held_records} records held, returned {returned_cycle - offered} cycles after the offer")


def phase_of(cycle):
    return (cycle - 1) % PHASES


async def return_beside_release(dut, seed, phase, release_after, return_after):
    """The copy of crossing 3 ends and the held word of crossing 2 is offered in the same cycle of the given phase.

    The release of crossing 3 must start release_after cycles and the return return_after cycles after
    that cycle, and the return only in phase 3.
    """
    bench = ReleaseBench(dut, seed)
    held_records = await hold_one(bench, HELD_CROSSING + 2, blocked=(HELD_CROSSING + 1,))
    await bench.idle(2 * PHASES)
    while bench.phase != (phase - 1) % PHASES:
        await bench.step()
    bench.blocked.clear()
    bench.offering = True
    opened = bench.cycle + 1
    await bench.run_until(lambda: bench.held_returns and bench.expiry == bench.trigger, 3 * PHASES,
                          "held return and release")
    await bench.idle(2 * PHASES)

    release_cycle = {crossing: cycle for cycle, crossing, _ in bench.releases}.get(HELD_CROSSING + 1)
    returned_cycle, crossing, _, _ = bench.held_returns[0]
    if release_cycle != opened + release_after or returned_cycle != opened + return_after:
        raise GapError(
            f"copy ended in cycle {opened} (phase {phase}), release in cycle {release_cycle}, held return in "
            f"cycle {returned_cycle}, expected {opened + release_after} and {opened + return_after}"
        )
    if phase_of(returned_cycle) != RETURN_PHASE:
        raise GapError(f"held return in phase {phase_of(returned_cycle)}")
    if crossing != HELD_CROSSING or bench.signal("held_count") != 0:
        raise GapError(f"returned crossing {crossing}, held_count {bench.signal('held_count')}")
    bench.check_entries("after the held return", 0)
    dut._log.info(f"{held_records} records held, release in phase {phase_of(release_cycle)}")


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def held_return_after_release_in_phase_5(dut):
    """A settle-phase release returns its last group in the phase 3 that follows, a cycle ahead of the return."""
    await return_beside_release(dut, 66, SETTLE_PHASE, 0, PHASES + RETURN_PHASE - SETTLE_PHASE)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def held_return_after_release_in_phase_6(dut):
    """A release in phase 6 returns its last group in the phase 4 that follows, so the return waits a crossing."""
    await return_beside_release(dut, 67, SETTLE_PHASE + 1, 0, 2 * PHASES + RETURN_PHASE - SETTLE_PHASE - 1)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def held_return_after_release_in_phase_2(dut):
    """A release in phase 2 returns its first group in phase 5, during the groups of a return in phase 3."""
    await return_beside_release(dut, 68, RETURN_PHASE - 1, 0, PHASES + 1)


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def held_return_before_release_due_in_phase_3(dut):
    """The return takes phase 3 and the phase after it, and the release that is due there starts in the settle phase."""
    await return_beside_release(dut, 69, RETURN_PHASE, SETTLE_PHASE - RETURN_PHASE, 0)


BACKLOG_WRITE = 4
BACKLOG_HELD = 6
BACKLOG_DEPTH = 7
BACKLOG_CROSSINGS = 12
BACKLOG_OFFER_AFTER = 3
BACKLOG_RETURN_LIMIT = 2 * PHASES
BACKLOG_STAMPS = 4
ADMISSION_PHASES = (7, 0, 1, 2, 3, 4)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def held_return_under_release_backlog(dut):
    """A held crossing with seven closed crossings behind it, all due once its copy ends, and every column backlogged.

    Admission takes a record in every admission phase, so release gets only the settle phase and the backlog of
    seven due crossings never shrinks. The held word, offered a few crossings later, must still be returned
    within two crossings, and a release must start in every settle phase all the while.
    """
    bench = ReleaseBench(dut, 70)
    bench.write = BACKLOG_WRITE
    await bench.start()
    bench.check_counters = True
    bench.live_time = True
    bench.holds.add(BACKLOG_HELD)
    bench.blocked.update(range(BACKLOG_HELD + 1, BACKLOG_HELD + 1 + BACKLOG_DEPTH))

    def feed():
        while len(bench.records) < 2:
            stamp = (bench.write - bench.rng.randrange(BACKLOG_STAMPS)) % NUM_SLOTS
            bench.records.append((bench.rng.randrange(NUM_COLUMNS), bench.record(stamp)))

    # hold one crossing and keep the seven after it waiting for their copies
    last_blocked = BACKLOG_HELD + BACKLOG_DEPTH
    while bench.trigger != (last_blocked + 1) % NUM_SLOTS or bench.phase != PHASES - 1:
        feed()
        await bench.step()
    if [crossing for _, crossing in bench.holds_taken] != [BACKLOG_HELD] or bench.expiry != BACKLOG_HELD + 1:
        raise GapError(f"holds {bench.holds_taken}, expiry {bench.expiry} before the copies end")
    blocked_records = sum(sum(bench.model.slot(crossing).counts) for crossing in bench.blocked)
    if bench.held[0][3] == 0 or blocked_records == 0:
        raise GapError(f"{bench.held[0][3]} records held and {blocked_records} waiting behind them")

    # every copy ends at once, and the held word follows a few crossings later
    bench.blocked.clear()
    window = bench.cycle + 1
    offered = window + BACKLOG_OFFER_AFTER * PHASES + RETURN_PHASE + 1
    window_end = window + BACKLOG_CROSSINGS * PHASES
    while bench.cycle < window_end:
        if bench.cycle + 1 == offered:
            bench.offering = True
        feed()
        await bench.step()
        closed = (bench.trigger - bench.expiry) % NUM_SLOTS
        if closed < BACKLOG_DEPTH:
            raise GapError(f"cycle {bench.cycle}: backlog of {closed} closed crossings, the scenario needs "
                           f"{BACKLOG_DEPTH}")

    # the scenario: a take in every admission phase, a release in every settle phase and in no other
    takes = set(bench.take_cycles)
    idle_phases = [cycle for cycle in range(window, window_end) if phase_of(cycle) in ADMISSION_PHASES
                   and cycle not in takes]
    starts = [cycle for cycle, _, _ in bench.releases if cycle >= window]
    settles = [cycle for cycle in range(window, window_end) if phase_of(cycle) == SETTLE_PHASE]
    if idle_phases:
        raise GapError(f"admission phases without a take in cycles {idle_phases}")
    if starts != settles:
        raise GapError(f"releases started in cycles {starts}, settle phases {settles}")

    if not bench.held_returns:
        raise GapError(f"held word offered in cycle {offered} never returned")
    returned_cycle, crossing, _, _ = bench.held_returns[0]
    if crossing != BACKLOG_HELD or returned_cycle - offered >= BACKLOG_RETURN_LIMIT:
        raise GapError(f"crossing {crossing} returned in cycle {returned_cycle}, offered in {offered}")
    if bench.signal("held_count") != 0:
        raise GapError(f"held_count {bench.signal('held_count')} after the return")

    # no entry is lost once the backlog clears
    await bench.drain(WAIT_LIMIT)
    await bench.run_until(lambda: (bench.trigger - bench.expiry) % NUM_SLOTS <= 1, 2 * BACKLOG_DEPTH * PHASES,
                          "backlog cleared")
    bench.live_time = False
    await bench.idle(3 * PHASES)
    bench.check_entries("after the backlog", 0)
    dut._log.info(f"{sum(bench.model.admitted)} admitted, held word returned {returned_cycle - offered} cycles "
                  f"after the offer")
