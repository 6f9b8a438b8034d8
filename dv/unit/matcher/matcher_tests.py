import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from matcher_model import (
    BANK_DEPTH,
    CROSSING_W,
    ENTRY_W,
    EVENT_BUFFER_DEPTH,
    HEADER_LIMIT,
    NUM_BANKS,
    NUM_SLOTS,
    RECORD_W,
    LIST_W,
    NUM_COLUMNS,
    SLOT_DEADLINE,
    TRIGGER_DEPTH,
    WORD_HEADER,
    WORD_SUMMARY,
    Crossing,
    EventChecker,
    Record,
    Trigger,
    field,
    check_lost_flags,
    parse_record,
    parse_summary,
    word_type,
)

CLOCK_NS = 4
# another seed for the random tests, fixed at zero in regression
EXTRA_SEED = int(os.environ.get("KHB_EXTRA_SEED", "0"))
PHASES = 8
SETTLE_PHASE = 5
ADMISSION_PHASES = (7, 0, 1, 2, 3, 4)
RETURN_PHASE = 3
# a return waits for a release that started in any of the five phases before its own
RETURN_AFTER_START = 6
RESPONSE_DELAY = 2
RELEASE_TO_ADVANCE = 4
QUEUE_FREE_DELAY = 4
LINK_W = ENTRY_W + 4
PULSES = (
    "trigger_accepted",
    "trigger_lost",
    "event_sent",
    "run_cap_drop",
    "buffer_corrected",
    "buffer_uncorrectable",
    "queue_corrected",
    "queue_uncorrectable",
)


class MatcherError(AssertionError):
    pass


class TimeModel:
    """Pointers are kept as absolute crossing numbers, and the ports see them modulo 512."""

    def __init__(self, latency):
        self.latency = latency
        self.phase = 0
        self.write = 0
        self.trigger = -1
        self.expiry = -1

    def advance(self):
        self.phase = (self.phase + 1) % PHASES
        if self.phase != 0:
            return False
        distance = self.write - self.trigger
        if distance == self.latency:
            self.trigger += 1
        elif distance > self.latency:
            self.trigger += 2
        self.write += 1
        return True


class MatcherBench:
    def __init__(self, dut, seed, latency=6):
        self.dut = dut
        self.rng = random.Random(seed)
        self.time = TimeModel(latency)
        self.cycle = 0
        self.window = 1
        self.ready = 0
        self.plan = {}
        self.default_records = (0, 0)
        self.drop_probability = 0.0
        self.crossings = {}
        self.free = [deque(range(BANK_DEPTH)) for _ in range(NUM_BANKS)]
        self.memory = [{} for _ in range(NUM_BANKS)]
        self.owner = [{} for _ in range(NUM_BANKS)]
        self.reached = {}
        self.passed = {}
        self.scheduled_triggers = {}
        self.triggers = []
        self.losses = []
        self.last_trigger_crossing = None
        self.index_pending = {}
        self.bank_pending = [{} for _ in range(NUM_BANKS)]
        self.bank_reads = {}
        self.release_busy = None
        self.release_start = -RETURN_AFTER_START
        self.return_start = -1
        self.held = deque()
        self.holds = 0
        self.held_returns = 0
        self.held_ready_probability = 0.5
        self.held_offer = None
        self.expiry_at = {}
        self.event_ready = lambda bench: True
        self.bank_ready_probability = 1.0
        self.admission_busy_probability = 0.0
        self.current_event = 0
        self.previous_valid = (0, 0)
        self.event_done_cycle = 0
        self.event_done_cycles = deque(maxlen=TRIGGER_DEPTH)
        self.ready_high_since = 0
        self.timing_checked = 0
        self.longest_header_wait = 0
        self.quarantine_requests = 0
        self.quarantined = 0
        self.pulses = {name: 0 for name in PULSES}
        self.bad_list_plan = {}
        self.deposits = []
        self.free_choices = 0

    # crossings as the index and the banks hold them

    def create_crossing(self, absolute):
        spec, drop_mask = self.plan.get(absolute, (None, None))
        if spec is None:
            low, high = self.default_records
            count = self.rng.randint(low, high)
            spec = [(self.rng.randrange(NUM_BANKS), self.rng.randrange(NUM_COLUMNS), False) for _ in range(count)]
            drop_mask = 0
            if self.rng.random() < self.drop_probability:
                drop_mask = 1 << self.rng.randrange(NUM_COLUMNS)
        records = []
        for bank, column, data_error, *link_error in spec:
            # a bank that is full takes no more records, as admission would refuse them
            if len(self.free[bank]) < 2:
                continue
            entry = self.free[bank].popleft()
            value = (self.rng.getrandbits(RECORD_W - CROSSING_W) << CROSSING_W) | (absolute % NUM_SLOTS)
            records.append(Record(bank, entry, value, column, data_error, bool(link_error and link_error[0])))
            self.owner[bank][entry] = absolute
        # lists are built by appends at the head, so the walk runs newest first
        records.reverse()
        crossing = Crossing(absolute, records, drop_mask)
        for bank in self.bad_list_plan.get(absolute, ()):
            crossing.bad_lists.add(bank)
            crossing.bad_heads[bank] = self.free[bank][-1]
        for (bank, entry), (record, link) in crossing.links().items():
            if record.link_error:
                # the corrupted next entry holds no live record, so following it is caught
                link = (self.free[bank][-1] << 4) | (link & 0xF)
            self.memory[bank][entry] = (record.value, int(record.data_error), link, int(record.link_error))
        self.crossings[absolute] = crossing

    def release_crossing(self, absolute):
        crossing = self.crossings[absolute]
        crossing.released = True
        for record in crossing.records:
            self.owner[record.bank].pop(record.entry, None)
            self.free[record.bank].append(record.entry)

    def live_crossing(self, slot):
        for absolute in range(self.time.expiry, self.time.write + 1):
            if absolute % NUM_SLOTS == slot and absolute in self.crossings:
                return absolute
        return None

    # triggers

    def trigger_for(self, crossing, phase, tag):
        # sent while the trigger pointer is at the crossing
        self.trigger_at(crossing + self.time.latency, phase, tag)

    async def until_steady(self):
        while self.time.write - self.time.trigger != self.time.latency or self.time.trigger < 1:
            await self.step()

    def trigger_at(self, crossing, phase, tag):
        cycle = self.cycle + ((crossing - self.time.write) * PHASES + phase - self.time.phase)
        if cycle <= self.cycle:
            raise MatcherError("trigger scheduled in the past")
        self.scheduled_triggers[cycle] = tag

    async def start(self, clock=True):
        dut = self.dut
        if clock:
            Clock(dut.clk, CLOCK_NS, unit="ns").start()
        else:
            await FallingEdge(dut.clk)
        dut.ready.value = 0
        dut.trigger_valid.value = 0
        dut.trigger_tag.value = 0
        dut.index_read_grant.value = 0
        dut.index_read_valid.value = 0
        dut.index_read_data.value = 0
        dut.index_read_uncorrectable.value = 0
        dut.in_service.value = (1 << NUM_BANKS) - 1 - self.quarantined
        dut.quarantined.value = self.quarantined
        dut.bank_read_ready.value = 0
        dut.bank_response_valid.value = 0
        dut.event_ready.value = 0
        dut.hold_taken.value = 0
        dut.held_ready.value = 0
        self.drive_time()
        dut.rst_n.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.create_crossing(-1)
        self.create_crossing(0)
        self.reached[-1] = 0

    def drive_time(self):
        dut = self.dut
        time = self.time
        dut.phase.value = time.phase
        dut.boundary.value = int(time.phase == 0)
        dut.settle.value = int(time.phase == SETTLE_PHASE)
        dut.write_ptr.value = time.write % NUM_SLOTS
        dut.trigger_ptr.value = time.trigger % NUM_SLOTS
        dut.expiry_ptr.value = time.expiry % NUM_SLOTS
        dut.latency.value = time.latency
        dut.window_less_one.value = self.window - 1

    def signal(self, name):
        return int(getattr(self.dut, name).value)

    # one clock cycle

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        time = self.time
        for handle, flips in self.deposits:
            value = int(handle.value)
            for bit in flips:
                value ^= 1 << bit
            handle.value = value
        self.deposits = []

        if self.cycle > 1 and time.advance():
            if time.write - time.expiry >= NUM_SLOTS:
                raise MatcherError(f"write pointer entered slot {time.write % NUM_SLOTS} of an unreleased crossing")
            self.create_crossing(time.write)
            for absolute in range(time.trigger, time.trigger - 3, -1):
                self.reached.setdefault(absolute, self.cycle)
                if absolute < time.trigger:
                    self.passed.setdefault(absolute, self.cycle)
        if self.cycle in self.expiry_at:
            time.expiry = self.expiry_at.pop(self.cycle)
        self.drive_time()
        phase = time.phase
        dut.ready.value = self.ready

        # The gate outputs follow the state of this cycle, so they are read once the new inputs
        # have settled, as release sees them.
        await Timer(1, unit="ns")
        gate_ready = self.signal("release_ready")
        gate_hold = self.signal("release_hold")
        gate_crossing = self.signal("release_crossing")
        if gate_ready and gate_hold:
            raise MatcherError(f"cycle {self.cycle}: release_ready and release_hold together")

        # release first, then the reader, in cycles admission leaves unused
        admission_busy = phase in ADMISSION_PHASES and self.rng.random() < self.admission_busy_probability
        release = False
        hold = False
        returning = self.return_start == self.cycle - 1
        if (
            self.release_busy is None
            and not admission_busy
            and not returning
            and phase in ADMISSION_PHASES + (SETTLE_PHASE,)
        ):
            candidate = time.expiry
            settled = candidate in self.passed and self.cycle >= self.passed[candidate] + SETTLE_PHASE
            if candidate < time.trigger and settled and gate_crossing == candidate % NUM_SLOTS:
                release = bool(gate_ready)
                hold = bool(gate_hold)
        if hold:
            self.check_hold(time.expiry)
        dut.hold_taken.value = int(hold)
        reader_grant = phase == 6 or (not admission_busy and not release and not hold)
        dut.index_read_grant.value = int(reader_grant)

        # a held crossing is returned in phase 3, away from the usage groups of any release
        offered = self.signal("held_valid")
        held_ready = 0
        quiet = self.cycle - self.release_start >= RETURN_AFTER_START and not release and not hold
        if offered and phase == RETURN_PHASE and quiet:
            held_ready = int(self.rng.random() < self.held_ready_probability)
        dut.held_ready.value = held_ready

        # index and bank responses two cycles after the read
        data, uncorrectable = self.index_pending.pop(self.cycle, (None, 0))
        dut.index_read_valid.value = int(data is not None)
        dut.index_read_data.value = data or 0
        dut.index_read_uncorrectable.value = uncorrectable
        response_valid = 0
        records = 0
        errors = 0
        links = 0
        link_errors = 0
        read_ready = 0
        for bank in range(NUM_BANKS):
            word = self.bank_pending[bank].pop(self.cycle, None)
            if word:
                value, data_error, link, link_error = word
                response_valid |= 1 << bank
                records |= value << (RECORD_W * bank)
                errors |= data_error << bank
                links |= link << (LINK_W * bank)
                link_errors |= link_error << bank
            if self.rng.random() < self.bank_ready_probability:
                read_ready |= 1 << bank
        dut.bank_response_valid.value = response_valid
        dut.bank_response_record.value = records
        dut.bank_response_record_error.value = errors
        dut.bank_response_link.value = links
        dut.bank_response_link_error.value = link_errors
        dut.bank_read_ready.value = read_ready

        # trigger input
        tag = self.scheduled_triggers.pop(self.cycle, None)
        dut.trigger_valid.value = int(tag is not None)
        dut.trigger_tag.value = tag or 0

        event_ready = int(self.event_ready(self))
        dut.event_ready.value = event_ready
        if not event_ready:
            self.ready_high_since = None
        elif self.ready_high_since is None:
            self.ready_high_since = self.cycle

        await ReadOnly()

        if held_ready:
            self.return_start = self.cycle
        if release or hold:
            self.release_busy = self.cycle
            self.release_start = self.cycle
            if release:
                self.release_crossing(time.expiry)
            else:
                self.crossings[time.expiry].held = True
                self.held.append(time.expiry)
                self.holds += 1
            self.expiry_at[self.cycle + RELEASE_TO_ADVANCE] = time.expiry + 1
        elif self.release_busy is not None and self.cycle >= self.release_busy + RELEASE_TO_ADVANCE:
            self.release_busy = None
        self.sample_held_return(held_ready)

        if tag is not None:
            self.decide_trigger(tag)
        for name in self.pulses:
            self.pulses[name] += self.signal(name)
        self.quarantine_requests |= self.signal("reader_quarantine")
        if self.signal("index_write_request"):
            raise MatcherError(f"cycle {self.cycle}: the reader wrote the index")

        if reader_grant and self.signal("index_read_request"):
            self.index_read(self.signal("index_read_slot"))
        valid = self.signal("bank_read_valid")
        entries = self.signal("bank_read_entry")
        for bank in range(NUM_BANKS):
            if (valid >> bank) & 1 and (read_ready >> bank) & 1:
                self.bank_read(bank, field(entries, ENTRY_W * bank, ENTRY_W))

        self.sample_event(event_ready)

    def decide_trigger(self, tag):
        time = self.time
        queued = len(self.triggers) - self.current_event
        accepted = (
            self.ready
            and queued < TRIGGER_DEPTH
            and self.last_trigger_crossing != time.trigger
        )
        # an entry freed up to four cycles after the last word of its event may still count as held
        freeing = sum(1 for cycle in self.event_done_cycles if self.cycle - cycle <= QUEUE_FREE_DELAY)
        if accepted and queued + freeing >= TRIGGER_DEPTH:
            accepted = bool(int(self.dut.u_matcher.trigger_accept.value))
            self.free_choices += 1
        if accepted:
            self.triggers.append(Trigger(tag, time.trigger, self.window, self.cycle))
            self.last_trigger_crossing = time.trigger
        else:
            self.losses.append(self.cycle)

    def check_hold(self, absolute):
        crossing = self.crossings[absolute]
        where = f"cycle {self.cycle}: hold of crossing {absolute % NUM_SLOTS}"
        if self.time.write - absolute < SLOT_DEADLINE:
            raise MatcherError(f"{where} before its slot deadline")
        if crossing.index_reads != 1:
            raise MatcherError(f"{where}, whose slot was read {crossing.index_reads} times")

    def sample_held_return(self, held_ready):
        valid = self.signal("held_valid")
        offer = None
        if valid:
            offer = (
                self.signal("held_list"),
                self.signal("held_list_bad"),
                self.signal("held_counts"),
                self.signal("held_counts_bad"),
            )
        if self.held_offer is not None and offer != self.held_offer:
            raise MatcherError(f"cycle {self.cycle}: held return withdrawn or changed before it was taken")
        self.held_offer = offer
        if not valid or not held_ready:
            return
        self.held_offer = None
        if not self.held:
            raise MatcherError(f"cycle {self.cycle}: held return offered with no crossing held")
        absolute = self.held.popleft()
        crossing = self.crossings[absolute]
        lists, counts = crossing.held_fields()
        list_word, list_bad, counts_word, counts_bad = offer
        expected_bad = sum(1 << bank for bank in crossing.bad_lists)
        if list_bad != expected_bad or counts_bad != 0:
            raise MatcherError(
                f"cycle {self.cycle}: held return of crossing {absolute % NUM_SLOTS} flags lists {list_bad:#x} "
                f"and counts {counts_bad}, expected {expected_bad:#x} and 0"
            )
        for bank in range(NUM_BANKS):
            if bank not in crossing.bad_lists and field(list_word, bank * LIST_W, LIST_W) != lists[bank]:
                raise MatcherError(
                    f"cycle {self.cycle}: held return of crossing {absolute % NUM_SLOTS} carries list "
                    f"{field(list_word, bank * LIST_W, LIST_W):#x} for bank {bank}, expected {lists[bank]:#x}"
                )
        if counts_word != counts:
            raise MatcherError(f"cycle {self.cycle}: held return of crossing {absolute % NUM_SLOTS} column counts differ")
        self.release_crossing(absolute)
        self.held_returns += 1

    def index_read(self, slot):
        absolute = self.live_crossing(slot)
        where = f"cycle {self.cycle}: index read of slot {slot}"
        if absolute is None or self.crossings[absolute].released:
            raise MatcherError(f"{where}, a released crossing")
        if absolute > self.time.trigger:
            raise MatcherError(f"{where}, a crossing still open")
        if self.cycle < self.reached[absolute] + SETTLE_PHASE:
            raise MatcherError(f"{where}, before the settle phase after it closed")
        crossing = self.crossings[absolute]
        crossing.index_reads += 1
        if crossing.index_reads > 1:
            raise MatcherError(f"{where}, read a second time")
        self.index_pending[self.cycle + RESPONSE_DELAY] = (crossing.slot_word(), crossing.uncorrectable_word())

    def bank_read(self, bank, entry):
        absolute = self.owner[bank].get(entry)
        if absolute is None:
            raise MatcherError(f"cycle {self.cycle}: bank {bank} read of entry {entry}, which holds no live record")
        if not self.crossings[absolute].index_reads:
            raise MatcherError(f"cycle {self.cycle}: bank {bank} read of entry {entry} of a crossing not being copied")
        key = (bank, entry, absolute)
        self.bank_reads[key] = self.bank_reads.get(key, 0) + 1
        if self.bank_reads[key] > 1:
            raise MatcherError(f"cycle {self.cycle}: bank {bank} entry {entry} read twice for one crossing")
        self.bank_pending[bank][self.cycle + RESPONSE_DELAY] = self.memory[bank][entry]

    def sample_event(self, event_ready):
        valid = self.signal("event_valid")
        data = self.signal("event_data") if valid else 0
        previous_valid, previous_data = self.previous_valid
        if previous_valid == 2 and (not valid or data != previous_data):
            raise MatcherError(f"cycle {self.cycle}: event word withdrawn or changed before it was taken")
        self.previous_valid = ((2 if not event_ready else 1) if valid else 0, data)
        if not valid:
            return
        if self.current_event >= len(self.triggers):
            raise MatcherError(f"cycle {self.cycle}: event word {data:#018x} without an accepted trigger")
        trigger = self.triggers[self.current_event]
        first_presented = previous_valid != 2

        if not trigger.words and first_presented:
            if word_type(data) != WORD_HEADER:
                raise MatcherError(f"cycle {self.cycle}: event {trigger.tag} starts with word {data:#018x}")
            self.check_header_timing(trigger)
        if len(trigger.words) == 1 and first_presented:
            trigger.summary_cycle = self.cycle
        if not event_ready:
            return

        trigger.words.append(data)
        if len(trigger.words) == 2:
            if word_type(data) != WORD_SUMMARY:
                raise MatcherError(f"cycle {self.cycle}: event {trigger.tag} second word {data:#018x}")
        if len(trigger.words) >= 2 and len(trigger.words) == 2 + parse_summary(trigger.words[1])["record_count"]:
            self.current_event += 1
            self.event_done_cycle = self.cycle
            self.event_done_cycles.append(self.cycle)

    def check_header_timing(self, trigger):
        last = trigger.crossing + trigger.window - 1
        closed = self.reached.get(last)
        if closed is None or self.time.trigger < last:
            raise MatcherError(f"cycle {self.cycle}: header of tag {trigger.tag} before its last crossing closed")
        trigger.header_cycle = self.cycle
        start = max(closed, trigger.cycle, self.event_done_cycle)
        if self.ready_high_since is not None and self.ready_high_since <= start:
            self.timing_checked += 1
            self.longest_header_wait = max(self.longest_header_wait, self.cycle - start)
            if self.cycle - start > HEADER_LIMIT:
                raise MatcherError(
                    f"header of tag {trigger.tag} {self.cycle - start} cycles after its window closed "
                    f"and it became the oldest event"
                )

    # sequences

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def until_crossing(self, absolute, phase=0):
        while self.time.write < absolute or (self.time.write == absolute and self.time.phase < phase):
            await self.step()

    async def drain(self, limit=20000):
        for _ in range(limit):
            if self.current_event == len(self.triggers) and not self.scheduled_triggers and not self.held:
                break
            await self.step()
        else:
            if self.current_event == len(self.triggers):
                raise MatcherError(f"{len(self.held)} held crossings not returned after {limit} cycles")
            raise MatcherError(
                f"{len(self.triggers) - self.current_event} events not sent after {limit} cycles "
                f"(event {self.current_event} has {len(self.triggers[self.current_event].words)} words)"
            )
        await self.idle(4 * PHASES)

    def finish(self):
        if self.held or self.signal("held_valid"):
            raise MatcherError(f"{len(self.held)} held crossings not returned at the end")
        checker = EventChecker(self.crossings, self.triggers)
        for trigger in self.triggers:
            checker.check_event(trigger)
        check_lost_flags(self.triggers, self.losses)

        covered = set()
        for trigger in self.triggers:
            covered.update(range(trigger.crossing, trigger.crossing + trigger.window))
        for absolute, crossing in self.crossings.items():
            if crossing.index_reads and absolute not in covered:
                raise MatcherError(f"crossing {absolute % NUM_SLOTS} read without a trigger covering it")
            if absolute in covered:
                if crossing.index_reads != 1:
                    raise MatcherError(f"covered crossing {absolute % NUM_SLOTS} read {crossing.index_reads} times")
                for bank, walk in enumerate(crossing.walks):
                    for record in [] if bank in crossing.bad_lists else walk:
                        if self.bank_reads.get((record.bank, record.entry, absolute)) != 1:
                            raise MatcherError(f"record of crossing {absolute % NUM_SLOTS} not read exactly once")
                        if record.link_error:
                            break

        expected = {
            "trigger_accepted": len(self.triggers),
            "trigger_lost": len(self.losses),
            "event_sent": len(self.triggers),
            "run_cap_drop": checker.cap_drops(),
        }
        got = {name: self.pulses[name] for name in expected}
        if got != expected:
            raise MatcherError(f"counter pulses {got}, expected {expected}")
        upsets = {name: self.pulses[name] for name in PULSES[5:] if self.pulses[name]}
        if upsets:
            raise MatcherError(f"buffer or queue upsets reported without an upset: {upsets}")
        return checker


def plan_records(count, rng, banks=NUM_BANKS, columns=NUM_COLUMNS, errors=0):
    spec = [(rng.randrange(banks), rng.randrange(columns), False) for _ in range(count)]
    for index in rng.sample(range(count), errors):
        bank, column, _ = spec[index]
        spec[index] = (bank, column, True)
    return spec


async def summary_error_flags(bench, first, expected):
    await bench.until_crossing(first + bench.time.latency + 6)
    await bench.drain()
    bench.finish()
    flags = [parse_summary(trigger.words[1])["uncorrectable"] for trigger in bench.triggers]
    if flags != expected:
        raise MatcherError(f"summary uncorrectable flags {flags}, expected {expected}")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def windows_one_to_four(dut):
    bench = MatcherBench(dut, 51)
    bench.default_records = (0, 12)
    bench.drop_probability = 0.2
    await bench.start()
    bench.ready = 1
    await bench.until_steady()

    tag = 1
    for window in (1, 2, 3, 4):
        bench.window = window
        for _ in range(3):
            target = bench.time.write + 2
            bench.trigger_at(target, bench.rng.randrange(PHASES), tag)
            tag += 1
            await bench.until_crossing(target + bench.time.latency + 6)
    await bench.drain()
    bench.finish()
    if bench.timing_checked != 12:
        raise MatcherError(f"header timing checked for {bench.timing_checked} of 12 events")
    dut._log.info(f"longest header wait {bench.longest_header_wait} cycles")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def overlapping_windows(dut):
    bench = MatcherBench(dut, 52, latency=8)
    bench.default_records = (0, 10)
    bench.drop_probability = 0.1
    bench.admission_busy_probability = 0.5
    bench.bank_ready_probability = 0.8
    await bench.start()
    bench.ready = 1
    await bench.until_steady()

    tag = 10
    for window, burst in ((4, 6), (2, 5), (3, 4), (4, 2)):
        bench.window = window
        first = bench.time.write + 2
        for index in range(burst):
            bench.trigger_at(first + index, (3 * index) % PHASES, tag)
            tag += 1
        await bench.until_crossing(first + burst + bench.time.latency + 8)
    await bench.drain()
    bench.finish()
    shared = sum(1 for absolute in bench.crossings if bench.crossings[absolute].index_reads)
    dut._log.info(f"{len(bench.triggers)} events from {shared} crossing copies")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def run_caps(dut):
    bench = MatcherBench(dut, 53)
    await bench.start()
    bench.ready = 1
    await bench.until_steady()

    tag = 30
    for window, sizes in ((1, (300,)), (2, (150, 20)), (3, (80, 10, 70)), (4, (70, 0, 65, 64))):
        first = bench.time.write + 3
        for index, size in enumerate(sizes):
            bench.plan[first + index] = (plan_records(size, bench.rng), 0)
        bench.window = window
        bench.trigger_for(first, 1, tag)
        tag += 1
        await bench.until_crossing(first + window + bench.time.latency + 2)
        await bench.drain()
    checker = bench.finish()
    dut._log.info(f"run cap drops {checker.cap_drops()}")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def window_change_caps(dut):
    bench = MatcherBench(dut, 74)
    await bench.start()
    bench.ready = 1
    await bench.until_steady()

    # every crossing holds more records than any run can take
    first = bench.time.write + 3
    for absolute in range(first - 1, first + 4):
        bench.plan[absolute] = (plan_records(260, bench.rng), 0)
    bench.window = 2
    bench.trigger_for(first - 1, 3, 1)
    bench.trigger_for(first, 3, 2)
    await bench.until_crossing(first + bench.time.latency)
    bench.window = 4
    await bench.until_crossing(first + 4 + bench.time.latency + 2)
    await bench.drain()
    checker = bench.finish()

    # the second trigger shares a run of cap 128, so its three new runs get 32
    caps = [checker.caps[absolute] for absolute in range(first - 1, first + 4)]
    if caps != [128, 128, 32, 32, 32]:
        raise MatcherError(f"model caps {caps}, expected [128, 128, 32, 32, 32]")
    counts = [parse_summary(trigger.words[1])["record_count"] for trigger in bench.triggers]
    if [trigger.window for trigger in bench.triggers] != [2, 4] or counts != [256, 224]:
        raise MatcherError(f"events of {counts} records, expected 256 and 224")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def lost_triggers(dut):
    bench = MatcherBench(dut, 54)
    bench.default_records = (1, 3)
    await bench.start()

    # not ready yet
    bench.trigger_at(bench.time.write + 1, 2, 1)
    await bench.idle(3 * PHASES)
    bench.ready = 1
    await bench.until_steady()

    # a second trigger in one crossing is lost and flagged in the next summary
    target = bench.time.write + 2
    bench.trigger_at(target, 0, 2)
    bench.trigger_at(target, 1, 3)
    await bench.until_crossing(target + 2)
    bench.trigger_at(bench.time.write + 1, 6, 4)
    bench.trigger_at(bench.time.write + 1, 7, 5)
    await bench.drain()
    if len(bench.losses) != 3:
        raise MatcherError(f"stimulus lost {len(bench.losses)} triggers, expected 3")

    # a full queue loses the triggers past 32
    bench.event_ready = lambda bench: False
    first = bench.time.write + 2
    for index in range(TRIGGER_DEPTH + 4):
        bench.trigger_at(first + index, 4, 100 + index)
    await bench.until_crossing(first + TRIGGER_DEPTH + 10)
    queued = len(bench.triggers) - bench.current_event
    if queued != TRIGGER_DEPTH:
        raise MatcherError(f"model queued {queued} triggers")
    bench.event_ready = lambda bench: True
    await bench.drain()
    bench.trigger_at(bench.time.write + 2, 3, 200)
    await bench.drain()

    # the output stalls in the middle of an event, which keeps its queue entry
    def stall_after_header(bench):
        return bench.current_event == len(bench.triggers) or not bench.triggers[bench.current_event].words

    bench.event_ready = stall_after_header
    first = bench.time.write + 2
    for index in range(TRIGGER_DEPTH + 3):
        bench.trigger_at(first + index, 5, index)
    await bench.until_crossing(first + TRIGGER_DEPTH + 8)
    if len(bench.triggers) - bench.current_event != TRIGGER_DEPTH:
        raise MatcherError(f"model holds {len(bench.triggers) - bench.current_event} pending triggers")
    bench.event_ready = lambda bench: True
    await bench.drain()
    bench.finish()
    flagged = [
        (trigger.tag, trigger.cycle, trigger.summary_cycle)
        for trigger in bench.triggers
        if parse_summary(trigger.words[1])["trigger_lost"]
    ]
    dut._log.info(f"losses in cycles {bench.losses}, flagged summaries (tag, accepted, presented) {flagged}")


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def held_copies(dut):
    latency = 480
    bench = MatcherBench(dut, 55, latency=latency)
    bench.held_ready_probability = 0.1
    await bench.start()
    bench.ready = 1
    bench.event_ready = lambda bench: False
    first = 6
    targets = [first + 10 * index for index in range(4)] + [first + 40, first + 42]
    for target in targets[:4]:
        bench.plan[target] = (plan_records(64, bench.rng), 0)
    for target in targets[4:]:
        bench.plan[target] = (plan_records(10, bench.rng), 0)

    await bench.until_crossing(first + latency - 1)
    for tag, target in enumerate(targets):
        bench.trigger_at(target + latency, 2, 60 + tag)

    # the first four copies fill the event buffer, so the last two pass their slot deadlines
    await bench.until_crossing(targets[-1] + SLOT_DEADLINE + 12)
    held = [absolute for absolute in targets if bench.crossings[absolute].held]
    if not set(targets[4:]) <= set(held):
        raise MatcherError(f"crossings {held} held at their deadlines, expected at least {targets[4:]}")
    if bench.held_returns:
        raise MatcherError("a held crossing was returned before its copy could end")
    bench.event_ready = lambda bench: True
    await bench.drain()
    bench.trigger_at(bench.time.write + 1, 2, 70)
    await bench.drain()
    bench.finish()
    for trigger in bench.triggers[4:6]:
        summary = parse_summary(trigger.words[1])
        if summary["record_count"] != 10 or summary["truncated"]:
            raise MatcherError(f"held crossing gave summary {summary}")
    if bench.held_returns != bench.holds:
        raise MatcherError(f"{bench.holds} crossings held and {bench.held_returns} returned")
    dut._log.info(f"{bench.holds} crossings held and returned")


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def one_bank_latency_500(dut):
    latency = 500
    bench = MatcherBench(dut, 73, latency=latency)
    bench.default_records = (0, 3)
    await bench.start()
    bench.ready = 1
    await bench.until_steady()

    # a walk on one bank takes two cycles a record, so 200 records outlive the slot
    first = bench.time.write + 2
    bench.plan[first] = (plan_records(200, bench.rng, banks=1), 0)
    bench.window = 1
    bench.trigger_for(first, 3, 1)
    bench.trigger_for(first + 2, 5, 2)
    await bench.until_crossing(first + SLOT_DEADLINE + 8)
    if not bench.crossings[first].held:
        raise MatcherError("the long copy was not held at its deadline")
    await bench.drain()
    bench.finish()
    summary = parse_summary(bench.triggers[0].words[1])
    listed = len(bench.crossings[first].records)
    if summary["record_count"] != listed or summary["truncated"]:
        raise MatcherError(f"held copy gave summary {summary}, expected {listed} records")
    dut._log.info(f"{bench.holds} crossings held, output idle throughout")


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def held_offer_pending(dut):
    latency = 500
    bench = MatcherBench(dut, 75, latency=latency)
    bench.default_records = (1, 4)
    bench.held_ready_probability = 0.0
    await bench.start()
    bench.ready = 1
    await bench.until_steady()

    # a walk of 200 records on one bank outlives its slot, and its return is left offered
    first = bench.time.write + 2
    bench.plan[first] = (plan_records(200, bench.rng, banks=1), 0)
    bench.window = 1
    bench.trigger_for(first, 3, 1)
    await bench.until_crossing(first + SLOT_DEADLINE + 8)
    if not bench.crossings[first].held:
        raise MatcherError("the long copy was not held at its deadline")
    for _ in range(40 * PHASES):
        if bench.signal("held_valid"):
            break
        await bench.step()
    else:
        raise MatcherError("no held return offered after the long copy")

    # later crossings are copied and sent while the return waits
    later = bench.time.trigger + 2
    for index in range(4):
        bench.trigger_for(later + 2 * index, 3, 10 + index)
    for _ in range(60 * PHASES):
        if not bench.scheduled_triggers and bench.current_event == len(bench.triggers):
            break
        await bench.step()
    else:
        raise MatcherError(f"{len(bench.triggers) - bench.current_event} events stuck behind the held return")
    if not bench.signal("held_valid") or bench.held_returns:
        raise MatcherError("the held return was withdrawn")
    if any(bench.crossings[trigger.crossing].held for trigger in bench.triggers[1:]):
        raise MatcherError("a later crossing was held while the return waited")

    bench.held_ready_probability = 1.0
    await bench.drain()
    bench.finish()
    if len(bench.triggers) != 5 or bench.held_returns != bench.holds:
        raise MatcherError(f"{len(bench.triggers)} events, {bench.holds} held and {bench.held_returns} returned")


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def random_order(dut):
    bench = MatcherBench(dut, 56 + EXTRA_SEED, latency=10)
    bench.default_records = (0, 14)
    bench.drop_probability = 0.15
    bench.admission_busy_probability = 0.4
    bench.bank_ready_probability = 0.85
    rng = bench.rng
    bench.event_ready = lambda bench: rng.random() < 0.8
    await bench.start()
    bench.ready = 1
    await bench.until_steady()

    # long enough for the crossing numbers to wrap
    tag = 0
    last = bench.time.write + 600
    for crossing in range(bench.time.write + 2, last):
        if crossing % 12 == 0:
            await bench.until_crossing(crossing - 1, PHASES - 1)
            bench.window = rng.randint(1, 4)
        if rng.random() < 0.45:
            bench.trigger_at(crossing, rng.randrange(PHASES), tag % 256)
            tag += 1
            if rng.random() < 0.1:
                bench.trigger_at(crossing, 7, (tag + 128) % 256)
    await bench.until_crossing(last)
    await bench.drain(40000)
    bench.finish()
    dut._log.info(f"{len(bench.triggers)} events, {len(bench.losses)} lost triggers")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def uncorrectable_records(dut):
    bench = MatcherBench(dut, 57)
    await bench.start()
    bench.ready = 1
    await bench.until_steady()
    first = bench.time.write + 2
    bench.plan[first] = (plan_records(12, bench.rng, errors=2), 0)
    bench.plan[first + 1] = (plan_records(5, bench.rng), 1 << 3)
    bench.window = 2
    bench.trigger_for(first, 5, 7)
    bench.trigger_for(first + 1, 5, 8)
    await summary_error_flags(bench, first, [1, 0])


@cocotb.test(timeout_time=400, timeout_unit="us")
async def lost_flag_next_summary(dut):
    bench = MatcherBench(dut, 58)
    bench.default_records = (1, 4)
    await bench.start()
    bench.ready = 1
    await bench.until_steady()

    # the first event leaves completely before anything is lost
    bench.window = 1
    bench.trigger_at(bench.time.write + 1, 2, 1)
    await bench.drain()

    # the loss comes while the window of the queued trigger is still open
    bench.window = 4
    target = bench.time.write + 2
    bench.trigger_at(target, 1, 2)
    bench.trigger_at(target, 2, 3)
    await bench.until_crossing(target + 1)
    bench.window = 1
    bench.trigger_at(bench.time.write + 8, 2, 4)
    await bench.drain()
    bench.finish()

    # the summary of tag 2 is formed after its window closes, so it is the next one after the loss
    flags = {trigger.tag: parse_summary(trigger.words[1])["trigger_lost"] for trigger in bench.triggers}
    if flags != {1: 0, 2: 1, 4: 0}:
        raise MatcherError(f"lost-trigger flags by tag {flags}, expected {{1: 0, 2: 1, 4: 0}}")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def trigger_phases(dut):
    bench = MatcherBench(dut, 59, latency=4)
    bench.default_records = (2, 9)
    bench.admission_busy_probability = 0.3
    await bench.start()
    bench.ready = 1
    await bench.until_steady()

    # one trigger in each phase of consecutive crossings, overlapping windows of two and four
    for window in (2, 4):
        bench.window = window
        first = bench.time.write + 2
        for phase in range(PHASES):
            bench.trigger_at(first + phase, phase, 16 * window + phase)
        await bench.until_crossing(first + PHASES + 2)
    await bench.drain()
    bench.finish()
    if len(bench.triggers) != 2 * PHASES:
        raise MatcherError(f"{len(bench.triggers)} triggers accepted, expected {2 * PHASES}")


@cocotb.test(timeout_time=800, timeout_unit="us")
async def latency_changes(dut):
    bench = MatcherBench(dut, 60, latency=6)
    bench.default_records = (0, 8)
    rng = bench.rng
    await bench.start()
    bench.ready = 1
    await bench.until_steady()

    # the trigger pointer holds after a rise and moves by two after a fall
    tag = 0
    for latency in (12, 5, 20, 4, 9):
        bench.time.latency = latency
        bench.window = rng.randint(1, 4)
        first = bench.time.write + 1
        for crossing in range(first, first + 24):
            if rng.random() < 0.6:
                bench.trigger_at(crossing, rng.randrange(PHASES), tag)
                tag += 1
        await bench.until_crossing(first + 24)
    await bench.drain()
    bench.finish()
    dut._log.info(f"{len(bench.triggers)} events, {len(bench.losses)} lost triggers")


@cocotb.test(timeout_time=800, timeout_unit="us")
async def burst_of_32(dut):
    bench = MatcherBench(dut, 61, latency=20)
    bench.default_records = (0, 8)
    bench.admission_busy_probability = 0.6
    await bench.start()
    bench.ready = 1
    await bench.until_steady()
    bench.window = 4
    first = bench.time.write + 2
    for index in range(TRIGGER_DEPTH):
        bench.trigger_at(first + index, index % PHASES, index)
    await bench.until_crossing(first + TRIGGER_DEPTH + 4)
    await bench.drain()
    bench.finish()
    late = [trigger.tag for trigger in bench.triggers if trigger.header_cycle is None]
    if len(bench.triggers) != TRIGGER_DEPTH or late:
        raise MatcherError(f"{len(bench.triggers)} triggers accepted, headers missing for {late}")
    if bench.timing_checked != TRIGGER_DEPTH:
        raise MatcherError(f"header timing checked for {bench.timing_checked} of {TRIGGER_DEPTH} events")
    dut._log.info(f"longest header wait {bench.longest_header_wait} cycles")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def broken_walk(dut):
    bench = MatcherBench(dut, 62)
    await bench.start()
    bench.ready = 1
    await bench.until_steady()

    # bank 1 of the crossing has an uncorrectable link word in the middle of its list
    first = bench.time.write + 2
    spec = [(1, column, False) for column in range(6)] + [(2, 7, False), (0, 8, False)]
    spec[3] = (1, 3, False, True)
    bench.plan[first] = (spec, 0)
    bench.window = 2
    bench.trigger_for(first - 1, 3, 1)
    bench.trigger_for(first, 3, 2)
    await summary_error_flags(bench, first, [1, 1])
    if not (bench.quarantine_requests >> 1) & 1:
        raise MatcherError("no quarantine request for the bank with the uncorrectable link word")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def reset_in_traffic(dut):
    bench = MatcherBench(dut, 63)
    bench.default_records = (3, 12)
    bench.event_ready = lambda bench: bench.cycle % 3 != 0
    await bench.start()
    bench.ready = 1
    await bench.until_steady()
    bench.window = 3
    first = bench.time.write + 1
    for index in range(6):
        bench.trigger_at(first + index, 2 * index % PHASES, index)
    await bench.until_crossing(first + 9, 3)
    if not bench.triggers or bench.current_event == len(bench.triggers):
        raise MatcherError("no event in flight at the reset")

    # reset with events in flight, a trigger in the first cycle after it is lost
    bench = MatcherBench(dut, 64)
    bench.default_records = (0, 6)
    await bench.start(clock=False)
    bench.scheduled_triggers[bench.cycle + 1] = 40
    await bench.idle(3 * PHASES)
    bench.ready = 1
    await bench.until_steady()
    bench.window = 2
    first = bench.time.write + 2
    for index in range(4):
        bench.trigger_at(first + 2 * index, 3, 50 + index)
    await bench.until_crossing(first + 10)
    await bench.drain()
    bench.finish()
    if len(bench.losses) != 1 or len(bench.triggers) != 4:
        raise MatcherError(f"{len(bench.losses)} triggers lost and {len(bench.triggers)} accepted after the reset")


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def random_stalls(dut):
    bench = MatcherBench(dut, 65 + EXTRA_SEED, latency=10)
    bench.default_records = (5, 40)
    bench.drop_probability = 0.2
    bench.admission_busy_probability = 0.5
    bench.bank_ready_probability = 0.9
    rng = bench.rng
    stall = {"until": 0}

    # long output stalls fill the event buffer while the runs keep the caps
    def bursts(bench):
        if bench.cycle >= stall["until"] and rng.random() < 0.004:
            stall["until"] = bench.cycle + rng.randrange(100, 400)
        return bench.cycle >= stall["until"]

    bench.event_ready = bursts
    await bench.start()
    bench.ready = 1
    await bench.until_steady()
    tag = 0
    last = bench.time.write + 250
    for crossing in range(bench.time.write + 2, last):
        if crossing % 10 == 0:
            await bench.until_crossing(crossing - 1, PHASES - 1)
            bench.window = rng.randint(1, 4)
        if rng.random() < 0.5:
            bench.trigger_at(crossing, rng.randrange(PHASES), tag % 256)
            tag += 1
    await bench.until_crossing(last)
    await bench.drain(60000)
    bench.finish()
    dut._log.info(f"{len(bench.triggers)} events, {len(bench.losses)} lost triggers, {bench.holds} crossings held")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def uncorrectable_list_word(dut):
    bench = MatcherBench(dut, 66)
    await bench.start()
    bench.ready = 1
    await bench.until_steady()

    # the list of bank 2 cannot be walked, the other banks are copied as usual
    first = bench.time.write + 2
    bench.plan[first] = (plan_records(20, bench.rng), 0)
    bench.bad_list_plan[first] = {2}
    bench.window = 1
    bench.trigger_for(first, 4, 9)
    bench.trigger_for(first + 1, 4, 10)
    await summary_error_flags(bench, first, [1, 0])


@cocotb.test(timeout_time=400, timeout_unit="us")
async def quarantined_bank_still_read(dut):
    bench = MatcherBench(dut, 67)
    bench.default_records = (4, 16)
    bench.quarantined = 0b0100
    await bench.start()
    bench.ready = 1
    await bench.until_steady()
    bench.window = 3
    first = bench.time.write + 2
    for index in range(4):
        bench.trigger_at(first + 2 * index, 6, index)
    await bench.until_crossing(first + 12)
    await bench.drain()
    bench.finish()


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def long_stall_latency_500(dut):
    latency = 500
    bench = MatcherBench(dut, 68, latency=latency)
    bench.default_records = (4, 24)
    bench.admission_busy_probability = 0.5
    stall = {"on": True}
    bench.event_ready = lambda bench: not stall["on"]
    await bench.start()
    bench.ready = 1
    bench.window = 4
    await bench.until_crossing(latency + 2)

    # a trigger every crossing while the output takes nothing for 600 crossings
    first = bench.time.write + 1
    for index in range(600):
        bench.trigger_at(first + index, (5 * index) % PHASES, index % 256)
    await bench.until_crossing(first + 600)
    stall["on"] = False
    await bench.drain(80000)
    bench.finish()
    if len(bench.triggers) != TRIGGER_DEPTH:
        raise MatcherError(f"{len(bench.triggers)} triggers accepted during the stall, expected {TRIGGER_DEPTH}")
    if not bench.holds:
        raise MatcherError("no crossing was held during the stall")
    dut._log.info(f"{len(bench.losses)} lost triggers, {bench.holds} crossings held and returned")


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def latency_slew_phase_6(dut):
    latency = 500
    bench = MatcherBench(dut, 72, latency=latency)
    bench.default_records = (0, 4)
    bench.admission_busy_probability = 1.0
    bench.bank_ready_probability = 0.5
    bench.window = 2
    await bench.start()
    bench.ready = 1
    await bench.until_steady()

    # Admission reads the index in every admission phase and release in every settle phase, so
    # the reader is left phase 6 alone. After the latency falls to 4, two crossings close per
    # crossing and the trigger queue fills.
    first = bench.time.write + 1
    slew = first + 20
    last = slew + 120
    for index, crossing in enumerate(range(first, last)):
        bench.trigger_at(crossing, 2, index % 256)
    await bench.until_crossing(slew)
    bench.time.latency = 4
    await bench.until_crossing(last)
    await bench.drain(40000)
    bench.finish()
    if not bench.losses:
        raise MatcherError("the trigger queue never filled during the slew")

    # the output never stalls, so every event carries every record of its window
    for trigger in bench.triggers:
        summary = parse_summary(trigger.words[1])
        listed = sum(len(bench.crossings[absolute].records)
                     for absolute in range(trigger.crossing, trigger.crossing + trigger.window))
        if summary["truncated"] or summary["crossing_lost"] or summary["record_count"] != listed:
            raise MatcherError(
                f"event with tag {trigger.tag} for crossing {trigger.crossing % NUM_SLOTS} has "
                f"{summary['record_count']} of {listed} records, summary {summary}"
            )
    dut._log.info(
        f"{len(bench.triggers)} events, {len(bench.losses)} lost triggers, "
        f"{bench.free_choices} taken at the freeing of the last entry"
    )


def find_record(dut, value):
    # locate a record in the event buffer by its bits, wherever the entry keeps them
    for index in range(EVENT_BUFFER_DEPTH):
        handle = dut.u_matcher.u_event_ram.memory[index]
        word = int(handle.value)
        for shift in range(len(handle.value) - RECORD_W + 1):
            if (word >> shift) & ((1 << RECORD_W) - 1) == value:
                return handle, shift
    return None, None


@cocotb.test(timeout_time=400, timeout_unit="us")
async def event_buffer_upsets(dut):
    bench = MatcherBench(dut, 69)
    hold = {"on": False}

    # the output stops after the summary, so the records wait in the event buffer
    def after_summary(bench):
        if bench.current_event < len(bench.triggers) and len(bench.triggers[bench.current_event].words) >= 2:
            hold["on"] = hold["on"] or bench.current_event == 0
        return not hold["on"]

    bench.event_ready = after_summary
    await bench.start()
    bench.ready = 1
    await bench.until_steady()
    first = bench.time.write + 2
    bench.plan[first] = (plan_records(60, bench.rng), 0)
    bench.trigger_for(first, 2, 77)
    await bench.until_crossing(first + bench.time.latency + 1)
    for _ in range(20 * PHASES):
        if bench.triggers and len(bench.triggers[0].words) >= 2:
            break
        await bench.step()
    await bench.idle(PHASES)
    if len(bench.triggers[0].words) != 2:
        raise MatcherError(f"event did not stop after its summary, {len(bench.triggers[0].words)} words sent")

    # the tails of two walks are copied last, so they are still in the event buffer and not yet read out
    crossing = bench.crossings[first]
    longest = sorted(crossing.walks, key=len)
    single, double = longest[-1][-1], longest[-2][-1]
    targets = []
    for record, flips in ((single, (0,)), (double, (1, 2))):
        handle, shift = find_record(dut, record.value)
        if handle is None:
            raise MatcherError(f"record {record.value:#x} not found in the event buffer")
        targets.append((handle, tuple(shift + bit for bit in flips)))
    bench.deposits = targets
    await bench.step()
    hold["on"] = False
    bench.event_ready = lambda bench: True
    await bench.drain()

    # the single error is corrected, the double error flags its own record word
    words = [parse_record(word) for word in bench.triggers[0].words[2:]]
    by_value = {word["record"]: word for word in words}
    if single.value not in by_value or by_value[single.value]["uncorrectable"]:
        raise MatcherError("record with a single event buffer error not delivered intact")
    flagged = [word for word in words if word["uncorrectable"]]
    if len(flagged) != 1 or len(words) != len(crossing.records):
        raise MatcherError(f"{len(flagged)} record words flagged of {len(words)}, expected one of {len(crossing.records)}")
    others = {word["record"] for word in words if not word["uncorrectable"]}
    if others != {record.value for record in crossing.records if record is not double}:
        raise MatcherError("records without an upset changed")
    if parse_summary(bench.triggers[0].words[1])["uncorrectable"]:
        raise MatcherError("summary flagged an upset that came after it was sent")
    if not bench.pulses["buffer_uncorrectable"] or not bench.pulses["buffer_corrected"]:
        raise MatcherError(f"event buffer upsets not counted: {bench.pulses}")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def queue_words_in_one_cycle(dut):
    bench = MatcherBench(dut, 70)
    await bench.start()
    bench.ready = 1
    await bench.until_steady()
    queue = dut.u_matcher.u_trigger_queue

    # single errors in four entries and one copy of three bindings, all in one cycle
    entries = (0, 5, 17, 31)
    bindings = (3, 5, 20)
    bench.deposits = [(queue.g_entry[index].u_entry.stored, (2,)) for index in entries]
    bench.deposits += [(queue.g_entry[index].u_binding.copy[1], (0,)) for index in bindings]
    await bench.step()
    await bench.idle(PHASES)
    expected = {"queue_corrected": len(entries) + len(bindings), "queue_uncorrectable": 0}
    got = {name: bench.pulses[name] for name in expected}
    if got != expected:
        raise MatcherError(f"trigger queue upsets counted as {got}, expected {expected}")

    # the corrected entries still carry triggers
    first = bench.time.write + 2
    bench.plan[first] = (plan_records(8, bench.rng), 0)
    bench.trigger_for(first, 1, 21)
    await bench.drain()
    checker = EventChecker(bench.crossings, bench.triggers)
    for trigger in bench.triggers:
        checker.check_event(trigger)
    got = {name: bench.pulses[name] for name in expected}
    if got != expected:
        raise MatcherError(f"trigger queue upsets counted as {got} after an event, expected {expected}")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def buffer_words_in_one_cycle(dut):
    bench = MatcherBench(dut, 71, latency=8)
    bench.default_records = (2, 10)
    await bench.start()
    bench.ready = 1
    await bench.until_steady()

    # Every descriptor and event buffer word gets a single error in the cycle after it is written,
    # so every read of either memory finds one, and a lookup of the next event often meets a
    # record read of the current one.
    memories = [dut.u_matcher.u_run_ram.memory, dut.u_matcher.u_event_ram.memory]
    sizes = [len(memory) for memory in memories]
    flipped = [[None] * size for size in sizes]

    async def corrupt_new_words():
        # out of the read-only phase that a step ends in, still ahead of the next rising edge
        await Timer(1, unit="ns")
        for memory, size, seen in zip(memories, sizes, flipped):
            for index in range(size):
                value = int(memory[index].value)
                if value != seen[index]:
                    seen[index] = value ^ 1
                    memory[index].value = seen[index]

    await corrupt_new_words()
    tag = 40
    for window, burst in ((4, 6), (2, 5), (3, 4)):
        bench.window = window
        first = bench.time.write + 2
        for index in range(burst):
            bench.trigger_at(first + index, (3 * index) % PHASES, tag)
            tag += 1
        while bench.time.write < first + burst + bench.time.latency + 8:
            await bench.step()
            await corrupt_new_words()
    for _ in range(20000):
        if bench.current_event == len(bench.triggers) and not bench.scheduled_triggers:
            break
        await bench.step()
        await corrupt_new_words()
    else:
        raise MatcherError(f"{len(bench.triggers) - bench.current_event} events not sent")
    await bench.idle(4 * PHASES)

    checker = EventChecker(bench.crossings, bench.triggers)
    for trigger in bench.triggers:
        checker.check_event(trigger)
    descriptors = sum(trigger.window for trigger in bench.triggers)
    records = sum(len(trigger.words) - 2 for trigger in bench.triggers)
    dut._log.info(f"{len(bench.triggers)} events read {descriptors} descriptors and {records} records")
    expected = {"buffer_corrected": descriptors + records, "buffer_uncorrectable": 0}
    got = {name: bench.pulses[name] for name in expected}
    if got != expected:
        raise MatcherError(
            f"event buffer and descriptor reads counted as {got}, expected {expected} "
            f"({descriptors} descriptors, {records} records)"
        )


@cocotb.test(timeout_time=600, timeout_unit="us")
async def kept_word_upsets(dut):
    bench = MatcherBench(dut, 74, latency=8)
    await bench.start()
    bench.ready = 1
    bench.event_ready = lambda bench: False
    await bench.until_steady()

    # The first crossing fills the event buffer, so the slot words of the later runs wait in
    # the store while the output is stopped. Runs 3 and 4 are past the staged run.
    first = bench.time.write + 2
    sizes = (300, 10, 10, 12, 12)
    for index, size in enumerate(sizes):
        bench.plan[first + 2 * index] = (plan_records(size, bench.rng), 0)
    for index in range(len(sizes)):
        bench.trigger_for(first + 2 * index, 4, 90 + index)
    await bench.until_crossing(first + 2 * len(sizes) + bench.time.latency + 2)
    crossings = [bench.crossings[first + 2 * index] for index in range(len(sizes))]
    if any(crossing.index_reads != 1 for crossing in crossings):
        raise MatcherError("not every slot was read before the upsets")

    # a single error in the column counts of run 3, a double error in one list of run 4
    store = dut.u_matcher.u_reader.u_slot_ram.memory
    list_code_w = LIST_W + 1 + 7
    counts_base = NUM_BANKS * list_code_w
    bad_bank = crossings[4].records[0].bank
    bench.deposits = [
        (store[3], (counts_base + 7,)),
        (store[4], (bad_bank * list_code_w, bad_bank * list_code_w + 1)),
    ]
    await bench.step()
    crossings[4].bad_lists.add(bad_bank)
    bench.event_ready = lambda bench: True
    await bench.drain()

    checker = EventChecker(bench.crossings, bench.triggers)
    for trigger in bench.triggers:
        checker.check_event(trigger)
    flags = [parse_summary(trigger.words[1])["uncorrectable"] for trigger in bench.triggers]
    if flags != [0, 0, 0, 0, 1]:
        raise MatcherError(f"summary uncorrectable flags {flags}, expected only the last")
    if not (bench.quarantine_requests >> bad_bank) & 1:
        raise MatcherError(f"no quarantine request for bank {bad_bank}")
    expected = {"buffer_corrected": 1, "buffer_uncorrectable": 1}
    got = {name: bench.pulses[name] for name in expected}
    if got != expected:
        raise MatcherError(f"kept word upsets counted as {got}, expected {expected}")
