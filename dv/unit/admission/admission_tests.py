import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from admission_model import (
    ADMITTED,
    BANK_DEPTH,
    COLUMN_W,
    CROSSING_W,
    LATE,
    LIST_COUNT_W,
    LIST_W,
    ENTRY_W,
    NUM_BANKS,
    NUM_COLUMNS,
    NUM_SLOTS,
    POOL,
    QUOTA_RESET,
    RECORD_W,
    REFUSED,
    RESERVE,
    SELECT_ALL,
    SELECT_COUNT,
    SELECT_DROP,
    SLOT_COUNT_CAP,
    SLOT_COUNT_W,
    THRESHOLD_UNITY,
    AdmissionModel,
    is_open,
    select_list,
    unpack_link,
    unpack_slot,
)

CLOCK_NS = 4
# another seed for the random tests, fixed at zero in regression
EXTRA_SEED = int(os.environ.get("KHB_EXTRA_SEED", "0"))
PHASES = 8
SETTLE_PHASE = 5
READER_PHASE = 6
ADMISSION_PHASES = (7, 0, 1, 2, 3, 4)
TAKE_TO_WRITE = 3
RESPONSE_DELAY = 2
QUIET_CYCLES = 8
QUOTA_W = 13
START_LIMIT = 6000
RELEASE_GROUP = 4
WAIT_LIMIT = 16
DECIDE_DELAY = 2
RECOUNT_STEPS = 16
USAGE_W = 13


class AdmissionError(AssertionError):
    pass


def pack_list(head, tail, count):
    return (((head << ENTRY_W) | tail) << LIST_COUNT_W) | count


class TimeModel:
    def __init__(self, latency):
        self.latency = latency
        self.phase = 0
        self.write = 0
        self.trigger = NUM_SLOTS - 1
        self.expiry = NUM_SLOTS - 1

    def advance(self):
        self.phase = (self.phase + 1) % PHASES
        if self.phase == 0:
            distance = (self.write - self.trigger) % NUM_SLOTS
            if distance == self.latency:
                self.trigger = (self.trigger + 1) % NUM_SLOTS
            elif distance > self.latency:
                self.trigger = (self.trigger + 2) % NUM_SLOTS
            self.write = (self.write + 1) % NUM_SLOTS

    def pointers(self):
        return self.write, self.trigger, self.expiry


class AdmissionBench:
    def __init__(self, dut, seed, latency=40):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = AdmissionModel()
        self.time = TimeModel(latency)
        self.cycle = 0
        self.records = deque()
        self.source = None
        self.offer = True
        self.pending = {}
        self.last_take = -100
        self.refused_pulses = [0] * NUM_COLUMNS
        self.late_pulses = [0] * NUM_COLUMNS
        self.release = None
        self.pending_returns = [0] * NUM_COLUMNS
        self.usage_drive = None
        self.usage_applied = []
        self.splices = [deque() for _ in range(NUM_BANKS)]
        self.live = [set() for _ in range(NUM_BANKS)]
        self.readbacks = deque()
        self.reader = None
        self.readback_results = {}
        self.bank_reads = [deque() for _ in range(NUM_BANKS)]
        self.bank_expect = [deque() for _ in range(NUM_BANKS)]
        self.quarantine_request = 0
        self.deposits = []
        self.config_dirty = True
        self.banks_appended = []
        self.scheduled = {}
        self.index_corrections = 0
        self.readback_count = 0
        self.wait = 0
        self.longest_wait = 0
        self.expect_free = False
        self.counter_upsets = []
        self.state_uncorrectable = 0
        self.state_corrected = 0
        self.never_wait = set()
        self.must_take = False
        self.must_take_offers = {}
        self.cap_notes = {}
        self.in_service_before = (1 << NUM_BANKS) - 1

    # stimulus helpers

    def record(self, stamp):
        return (self.rng.getrandbits(RECORD_W - CROSSING_W) << CROSSING_W) | (stamp % NUM_SLOTS)

    def send(self, column, stamp):
        self.records.append((column, self.record(stamp)))

    def set_quota(self, column, value):
        self.model.quota[column] = value
        self.config_dirty = True

    def set_threshold(self, value):
        self.model.threshold = value
        self.config_dirty = True

    def signal(self, name):
        return int(getattr(self.dut, name).value)

    # reset and the clear of index and banks

    async def start(self, clock=True):
        dut = self.dut
        if clock:
            Clock(dut.clk, CLOCK_NS, unit="ns").start()
        else:
            await FallingEdge(dut.clk)
        for name in (
            "record_valid",
            "record_data",
            "usage_valid",
            "usage_group",
            "usage_amount",
            "release_read_request",
            "release_read_slot",
            "release_write_request",
            "release_write_slot",
            "release_write_select",
            "release_write_data",
            "reader_read_request",
            "reader_read_slot",
            "release_quarantine",
            "splice_valid",
            "splice_list",
            "splice_coming",
            "bank_read_valid",
            "bank_read_entry",
        ):
            getattr(dut, name).value = 0
        self.drive_time()
        self.drive_config()
        dut.rst_n.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

        clearing_seen = False
        for _ in range(START_LIMIT):
            await self.step()
            clearing = self.signal("clearing")
            clearing_seen = clearing_seen or bool(clearing)
            if clearing_seen and not clearing and not self.signal("sweeping"):
                break
        else:
            raise AdmissionError("index clear or relink sweep did not finish")
        await self.idle(16)
        if self.signal("in_service") != (1 << NUM_BANKS) - 1:
            raise AdmissionError(f"banks in service {self.signal('in_service'):04b} after the sweep")

    def drive_time(self):
        dut = self.dut
        time = self.time
        dut.phase.value = time.phase
        dut.boundary.value = int(time.phase == 0)
        dut.settle.value = int(time.phase == SETTLE_PHASE)
        dut.write_ptr.value = time.write
        dut.trigger_ptr.value = time.trigger
        dut.expiry_ptr.value = time.expiry
        dut.latency.value = time.latency

    def drive_config(self):
        quota = 0
        for column in reversed(range(NUM_COLUMNS)):
            quota = (quota << QUOTA_W) | self.model.quota[column]
        self.dut.quota.value = quota
        self.dut.threshold.value = self.model.threshold
        self.dut.window_less_one.value = 0
        self.config_dirty = False

    # one clock cycle

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        for handle, flips in self.deposits:
            value = int(handle.value)
            for bit in flips:
                value ^= 1 << bit
            handle.value = value
        self.deposits = []

        if self.cycle > 1:
            self.time.advance()
        for action in self.scheduled.pop(self.cycle, []):
            action()
        self.drive_time()
        if self.config_dirty:
            self.drive_config()
        phase = self.time.phase

        # record stream
        offered = None
        if self.offer and not self.records and self.source:
            produced = self.source(self)
            if produced:
                self.records.append(produced)
        if self.offer and self.records:
            offered = self.records[0]
            dut.record_valid.value = 1
            dut.record_data.value = (offered[0] << RECORD_W) | offered[1]
        else:
            dut.record_valid.value = 0

        # usage returned, driven the cycle before admission applies it
        for column, amount in self.usage_applied:
            self.model.give_back(column, amount)
        self.usage_applied = []
        if self.usage_drive:
            group, amounts = self.usage_drive
            dut.usage_valid.value = 1
            dut.usage_group.value = group
            dut.usage_amount.value = sum(amount << (SLOT_COUNT_W * index) for index, amount in enumerate(amounts))
            self.usage_applied = [(group * RELEASE_GROUP + index, amount) for index, amount in enumerate(amounts)]
            self.usage_drive = None
        else:
            dut.usage_valid.value = 0

        # release reads at the settle phase and clears three cycles after the grant
        release_request = False
        dut.release_write_request.value = 0
        if self.release and self.cycle == self.release["grant"] + TAKE_TO_WRITE:
            dut.release_write_request.value = 1
            dut.release_write_slot.value = self.release["slot"]
            dut.release_write_select.value = SELECT_ALL
            dut.release_write_data.value = 0
        if (
            self.release is None
            and phase == SETTLE_PHASE
            and self.time.expiry != self.time.trigger
        ):
            release_request = True
            dut.release_read_slot.value = self.time.expiry
        dut.release_read_request.value = int(release_request)

        # reader port readback
        reader_request = self.reader is None and bool(self.readbacks) and phase == READER_PHASE
        dut.reader_read_request.value = int(reader_request)
        if reader_request:
            dut.reader_read_slot.value = self.readbacks[0]

        # splices and bank reads
        splice_valid = 0
        splice_list = 0
        read_valid = 0
        read_entry = 0
        for bank in range(NUM_BANKS):
            if self.splices[bank]:
                splice_valid |= 1 << bank
                splice_list |= self.splices[bank][0][0] << (LIST_W * bank)
            if self.bank_reads[bank]:
                read_valid |= 1 << bank
                read_entry |= self.bank_reads[bank][0][0] << (ENTRY_W * bank)
        dut.splice_valid.value = splice_valid
        dut.splice_list.value = splice_list
        dut.splice_coming.value = splice_valid
        dut.bank_read_valid.value = read_valid
        dut.bank_read_entry.value = read_entry
        dut.release_quarantine.value = self.quarantine_request
        self.quarantine_request = 0

        await ReadOnly()
        self.sample(offered, phase, release_request, reader_request, splice_valid, read_valid)

    def sample(self, offered, phase, release_request, reader_request, splice_valid, read_valid):
        in_service = self.signal("in_service")

        if self.signal("admission_read_grant") and phase not in ADMISSION_PHASES:
            raise AdmissionError(f"cycle {self.cycle}: admission granted an index read in phase {phase}")

        # admission cycles in which an offered record waits for a prefetched entry
        if offered and phase in ADMISSION_PHASES:
            if self.signal("record_ready") and self.wait and offered[0] in self.never_wait:
                raise AdmissionError(f"cycle {self.cycle}: column {offered[0]} waited {self.wait} admission cycles")
            self.wait = 0 if self.signal("record_ready") else self.wait + 1
            self.longest_wait = max(self.longest_wait, self.wait)
            if self.wait > WAIT_LIMIT:
                raise AdmissionError(f"cycle {self.cycle}: record offered for {self.wait} admission cycles")

        # records refused whatever the entry are taken in the cycle they are offered
        if offered and phase in ADMISSION_PHASES and self.must_take:
            reason = self.refusal_known(*offered)
            if reason:
                self.must_take_offers[reason] = self.must_take_offers.get(reason, 0) + 1
                if not self.signal("record_ready"):
                    raise AdmissionError(
                        f"cycle {self.cycle}: record of column {offered[0]} waits, although refused by {reason}"
                    )

        # take and decision
        if offered and self.signal("record_ready"):
            if phase not in ADMISSION_PHASES:
                raise AdmissionError(f"cycle {self.cycle}: record taken in phase {phase}")
            column, record = offered
            has_free = self.signal("has_free")
            banks_out = NUM_BANKS - bin(in_service).count("1")
            any_free = bool(in_service & (has_free | splice_valid))
            if self.expect_free and any_free != bool(in_service):
                raise AdmissionError(f"cycle {self.cycle}: banks {in_service:04b} in service but none has a free entry")
            trusted = self.shared_trusted(self.cycle + DECIDE_DELAY)
            decision = self.model.decide(column, record, self.time.pointers(), banks_out, any_free, trusted)
            decision.take_cycle = self.cycle
            self.pending[self.cycle + TAKE_TO_WRITE] = decision
            if (
                decision.outcome != LATE
                and decision.stamp not in self.model.bad_count_words
                and decision.counts[column] >= SLOT_COUNT_CAP
            ):
                self.cap_notes[column] = (decision.stamp, self.cycle + TAKE_TO_WRITE)
            self.records.popleft()
            self.last_take = self.cycle

        refused = self.signal("refused")
        late = self.signal("late")
        self.check_write(in_service, refused, late)

        self.index_corrections += self.signal("index_corrected")
        self.state_uncorrectable += self.signal("state_uncorrectable")
        self.state_corrected += self.signal("state_corrected")
        for column in range(NUM_COLUMNS):
            self.refused_pulses[column] += (refused >> column) & 1
            self.late_pulses[column] += (late >> column) & 1

        self.sample_release(release_request, in_service)
        self.sample_reader(reader_request)

        # a cap note ends before its slot opens for a new crossing
        if phase == PHASES - 1:
            opening = (self.time.write + 1) % NUM_SLOTS
            for column in [column for column, note in self.cap_notes.items() if note[0] == opening]:
                del self.cap_notes[column]
        self.in_service_before = in_service

        splice_ready = self.signal("splice_ready")
        read_ready = self.signal("bank_read_ready")
        for bank in range(NUM_BANKS):
            if (splice_valid >> bank) & 1 and (splice_ready >> bank) & 1:
                _, entries = self.splices[bank].popleft()
                self.live[bank].difference_update(entries)
            if (read_valid >> bank) & 1 and (read_ready >> bank) & 1:
                entry, expected = self.bank_reads[bank].popleft()
                self.bank_expect[bank].append((self.cycle + RESPONSE_DELAY, entry, expected))
        self.check_bank_responses()

    def refusal_known(self, column, record):
        # the take conditions of the specification, from the counts of the cycle before
        stamp = record & ((1 << CROSSING_W) - 1)
        if not is_open(stamp, *self.time.pointers()):
            return "late"
        note = self.cap_notes.get(column)
        if note and note[0] == stamp and self.cycle >= note[1]:
            return "slot count cap"

        # takes of the last three cycles are not decided yet
        usage = list(self.model.usage)
        for decision in self.pending.values():
            if decision.outcome == ADMITTED:
                usage[decision.column] -= 1
        banks_out = NUM_BANKS - bin(self.in_service_before).count("1")
        before = self.cycle - 1
        starts = [upset for upset in self.counter_upsets if upset <= before]
        if starts and before <= max(starts) + RECOUNT_STEPS - 3:
            trusted = False
        elif self.shared_trusted(before):
            trusted = True
        else:
            trusted = None
        return self.model.count_refusal(column, usage, banks_out, trusted)

    def shared_trusted(self, cycle):
        # each upset opens a recount of RECOUNT_STEPS cycles, and a later upset in it starts it again
        start = end = None
        for upset in sorted(self.counter_upsets):
            if end is not None and upset <= end:
                end = upset + RECOUNT_STEPS
            else:
                if start is not None and start <= cycle <= end:
                    return False
                start, end = upset, upset + RECOUNT_STEPS
        return not (start is not None and start <= cycle <= end)

    def upset_counter(self, handle, bits, apply=None, ahead=4):
        # takes up to two cycles before the upset are decided in its recount, so it is known ahead
        upset = self.cycle + ahead

        def deposit():
            self.deposits.append((handle, bits))
            if apply:
                apply()

        self.scheduled.setdefault(upset - 1, []).append(deposit)
        self.counter_upsets.append(upset)
        return upset

    def check_write(self, in_service, refused, late):
        decision = self.pending.pop(self.cycle, None)
        appends = [bank for bank in range(NUM_BANKS) if (self.signal("append_valid") >> bank) & 1]
        write_request = self.signal("admission_write_request")
        where = f"cycle {self.cycle}"
        if decision is None:
            if appends:
                raise AdmissionError(f"{where}: append to bank {appends} without a take three cycles before")
            if write_request:
                raise AdmissionError(f"{where}: index write without a take three cycles before")
            if refused or late:
                raise AdmissionError(f"{where}: refused {refused:04x} or late {late:04x} without a take before")
            return

        # the count goes out with the write, exactly three cycles after the take
        column_bit = 1 << decision.column
        expected_refused = column_bit if decision.outcome == REFUSED else 0
        expected_late = column_bit if decision.outcome == LATE else 0
        if (refused, late) != (expected_refused, expected_late):
            raise AdmissionError(
                f"{where}: refused {refused:04x} late {late:04x} for the take of cycle {decision.take_cycle}, "
                f"expected {expected_refused:04x} and {expected_late:04x}"
            )

        where = (
            f"{where}: record of column {decision.column} for crossing {decision.stamp} "
            f"taken in cycle {decision.take_cycle}, expected {decision.outcome}"
        )
        if decision.reason:
            where += f" ({decision.reason})"
        if decision.outcome == LATE:
            if appends or write_request:
                raise AdmissionError(f"{where}: appended {appends} or index written {write_request}")
            return

        if not write_request and not (decision.outcome == REFUSED and decision.stamp in self.model.bad_drop_words):
            raise AdmissionError(f"{where}: no index write three cycles after the take")
        slot = self.model.slot(decision.stamp)
        select = self.signal("admission_write_select") if write_request else 0
        data = self.signal("admission_write_data") if write_request else 0
        if write_request and self.signal("admission_write_slot") != decision.stamp:
            raise AdmissionError(f"{where}: index write to slot {self.signal('admission_write_slot')}")
        lists, counts, drop_mask = unpack_slot(data)

        if decision.outcome == ADMITTED:
            if len(appends) != 1:
                raise AdmissionError(f"{where}: appends to banks {appends}")
            bank = appends[0]
            if not (in_service >> bank) & 1:
                raise AdmissionError(f"{where}: appended to bank {bank} out of service")
            record = (self.signal("append_record") >> (RECORD_W * bank)) & ((1 << RECORD_W) - 1)
            link = (self.signal("append_link") >> ((ENTRY_W + COLUMN_W) * bank)) & ((1 << (ENTRY_W + COLUMN_W)) - 1)
            entry = (self.signal("prefetch_entry") >> (ENTRY_W * bank)) & ((1 << ENTRY_W) - 1)
            if record != decision.record:
                raise AdmissionError(f"{where}: bank {bank} appended record {record:#x}, sent {decision.record:#x}")
            old = slot.list_word(bank)
            next_entry, column = unpack_link(link)
            if column != decision.column or (old and next_entry != old[0]):
                raise AdmissionError(
                    f"{where}: link next {next_entry} column {column}, expected next {old[0] if old else 'any'} "
                    f"column {decision.column}"
                )
            if entry in self.live[bank]:
                raise AdmissionError(f"{where}: entry {entry} of bank {bank} is still in a crossing list")
            self.live[bank].add(entry)
            slot.append(bank, entry, record, decision.column)
            self.banks_appended.append(bank)
            needed = select_list(bank) | SELECT_COUNT
            if select & needed != needed:
                raise AdmissionError(f"{where}: write select {select:06b} misses list {bank} or column counts")
        else:
            if appends:
                raise AdmissionError(f"{where}: appended to bank {appends}")
            if decision.stamp not in self.model.bad_drop_words and not select & SELECT_DROP:
                raise AdmissionError(f"{where}: write select {select:06b} misses the drop mask")

        # every selected codeword carries the model value
        if select & SELECT_COUNT and counts != decision.counts:
            raise AdmissionError(f"{where}: column counts written {counts}, expected {decision.counts}")
        if select & SELECT_DROP and drop_mask != decision.drop_mask:
            raise AdmissionError(f"{where}: drop mask written {drop_mask:04x}, expected {decision.drop_mask:04x}")
        for bank in range(NUM_BANKS):
            if select & select_list(bank):
                expected = slot.list_word(bank) or (0, 0, 0)
                if lists[bank] != expected:
                    raise AdmissionError(f"{where}: list {bank} written {lists[bank]}, expected {expected}")
        self.check_bad_words_kept(decision.stamp, select, where)

    def check_bad_words_kept(self, stamp, select, where):
        if stamp in self.model.bad_count_words and select & SELECT_COUNT:
            raise AdmissionError(f"{where}: uncorrectable column-count codeword rewritten")
        if stamp in self.model.bad_drop_words and select & SELECT_DROP:
            raise AdmissionError(f"{where}: uncorrectable drop-mask codeword rewritten")
        if stamp in self.model.bad_list_slots and select & (((1 << NUM_BANKS) - 1) << 2):
            raise AdmissionError(f"{where}: uncorrectable list codeword rewritten")

    def compare_slot(self, crossing, value, uncorrectable, expected, where):
        lists, counts, drop_mask = unpack_slot(value)
        expected_lists, expected_counts, expected_drop = expected
        for bank in range(NUM_BANKS):
            if (uncorrectable >> (2 + bank)) & 1:
                continue
            if lists[bank] != expected_lists[bank]:
                raise AdmissionError(
                    f"{where}: slot {crossing} list {bank} is {lists[bank]}, expected {expected_lists[bank]}"
                )
        if not (uncorrectable >> 1) & 1 and counts != expected_counts:
            raise AdmissionError(f"{where}: slot {crossing} column counts {counts}, expected {expected_counts}")
        if not uncorrectable & 1 and drop_mask != expected_drop:
            raise AdmissionError(f"{where}: slot {crossing} drop mask {drop_mask:04x}, expected {expected_drop:04x}")

    def snapshot(self, crossing):
        slot = self.model.slots.get(crossing)
        if slot is None:
            return [(0, 0, 0)] * NUM_BANKS, [0] * NUM_COLUMNS, 0
        lists = [slot.list_word(bank) or (0, 0, 0) for bank in range(NUM_BANKS)]
        return lists, list(slot.counts), slot.drop_mask

    def sample_release(self, release_request, in_service):
        dut = self.dut
        if release_request and self.signal("release_read_grant"):
            crossing = int(dut.release_read_slot.value)
            self.release = {"grant": self.cycle, "slot": crossing, "expected": self.snapshot(crossing)}
        if not self.release:
            return
        if self.cycle == self.release["grant"] + RESPONSE_DELAY:
            if not self.signal("release_read_valid"):
                raise AdmissionError(f"cycle {self.cycle}: release read data not valid two cycles after the grant")
            crossing = self.release["slot"]
            self.compare_slot(
                crossing,
                self.signal("release_read_data"),
                self.signal("release_read_uncorrectable"),
                self.release["expected"],
                f"cycle {self.cycle}, release",
            )
        if self.cycle == self.release["grant"] + TAKE_TO_WRITE:
            crossing = self.release["slot"]
            slot = self.model.release(crossing)
            self.model.bad_count_words.discard(crossing)
            self.model.bad_drop_words.discard(crossing)
            self.model.bad_list_slots.discard(crossing)
            for bank in range(NUM_BANKS):
                word = slot.list_word(bank)
                if not word:
                    continue
                entries = [member[0] for member in slot.lists[bank]]
                if (in_service >> bank) & 1:
                    self.splices[bank].append((pack_list(*word), entries))
                else:
                    self.live[bank].difference_update(entries)
            for column in range(NUM_COLUMNS):
                self.pending_returns[column] += slot.counts[column]
            self.time.expiry = (crossing + 1) % NUM_SLOTS
            self.release = None

    def sample_reader(self, reader_request):
        # the data holds every write issued before it is presented, which is every take up to phase 4
        # before the grant in phase 6, with its counts known at the take and its list one cycle after the grant
        if reader_request and not self.signal("reader_read_grant"):
            raise AdmissionError(f"cycle {self.cycle}: reader not granted its own phase")
        if reader_request:
            crossing = self.readbacks.popleft()
            self.reader = (self.cycle, crossing, self.snapshot(crossing))
        if self.reader and self.cycle == self.reader[0] + 1:
            grant, crossing, (_, counts, drop_mask) = self.reader
            lists, _, _ = self.snapshot(crossing)
            self.reader = (grant, crossing, (lists, counts, drop_mask))
        if self.reader and self.cycle == self.reader[0] + RESPONSE_DELAY:
            _, crossing, expected = self.reader
            if not self.signal("reader_read_valid"):
                raise AdmissionError(f"cycle {self.cycle}: reader data not valid two cycles after the grant")
            value = self.signal("reader_read_data")
            uncorrectable = self.signal("reader_read_uncorrectable")
            self.readback_results[crossing] = (unpack_slot(value), uncorrectable)
            self.readback_count += 1
            self.compare_slot(crossing, value, uncorrectable, expected, f"cycle {self.cycle}, readback")
            self.reader = None

    def check_bank_responses(self):
        valid = self.signal("bank_response_valid")
        for bank in range(NUM_BANKS):
            queue = self.bank_expect[bank]
            due = bool(queue) and queue[0][0] == self.cycle
            if bool((valid >> bank) & 1) != due:
                raise AdmissionError(f"cycle {self.cycle}: bank {bank} response valid {(valid >> bank) & 1}")
            if not due:
                continue
            _, entry, (record, next_entry, column) = queue.popleft()
            got_record = (self.signal("bank_response_record") >> (RECORD_W * bank)) & ((1 << RECORD_W) - 1)
            link = (self.signal("bank_response_link") >> ((ENTRY_W + COLUMN_W) * bank)) & ((1 << 14) - 1)
            got_next, got_column = unpack_link(link)
            errors = ((self.signal("bank_response_record_error") >> bank) & 1) | (
                (self.signal("bank_response_link_error") >> bank) & 1
            )
            if got_record != record or got_column != column or errors:
                raise AdmissionError(f"bank {bank} entry {entry}: record {got_record:#x} column {got_column}")
            if next_entry is not None and got_next != next_entry:
                raise AdmissionError(f"bank {bank} entry {entry}: next {got_next}, expected {next_entry}")

    # sequences

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def stream(self, count, choose):
        sent = 0

        def produce(bench):
            nonlocal sent
            if sent >= count:
                return None
            sent += 1
            return choose(sent - 1, bench.time), bench.record(bench.time.write)

        self.source = produce
        self.offer = True
        for _ in range(40 * count + 200):
            if sent >= count and not self.records:
                break
            await self.step()
        else:
            raise AdmissionError(f"{count - sent} records not taken in time")
        self.source = None
        await self.idle(QUIET_CYCLES)

    async def run_records(self, limit=None):
        self.offer = True
        limit = limit or 40 * len(self.records) + 200
        for _ in range(limit):
            if not self.records:
                break
            await self.step()
        else:
            raise AdmissionError(f"{len(self.records)} records not taken in {limit} cycles")
        await self.idle(QUIET_CYCLES)

    async def quiet(self):
        self.offer = False
        while self.cycle - self.last_take < QUIET_CYCLES or self.pending:
            await self.step()

    async def give_back_usage(self):
        await self.quiet()
        for group in range(NUM_COLUMNS // RELEASE_GROUP):
            while any(self.pending_returns[group * RELEASE_GROUP : (group + 1) * RELEASE_GROUP]):
                amounts = []
                for index in range(RELEASE_GROUP):
                    column = group * RELEASE_GROUP + index
                    amount = min(self.pending_returns[column], SLOT_COUNT_CAP)
                    self.pending_returns[column] -= amount
                    amounts.append(amount)
                self.usage_drive = (group, amounts)
                await self.step()
        await self.idle(QUIET_CYCLES)
        self.offer = True

    async def change_config(self, action):
        await self.quiet()
        action()
        await self.idle(QUIET_CYCLES)
        self.offer = True

    async def read_slot(self, crossing):
        self.readbacks.append(crossing)
        for _ in range(200):
            await self.step()
            if not self.readbacks and self.reader is None:
                return self.readback_results[crossing]
        raise AdmissionError(f"readback of slot {crossing} not granted")

    async def walk_slot(self, crossing):
        slot = self.model.slots[crossing]
        for bank in range(NUM_BANKS):
            members = slot.lists[bank]
            for position, (entry, record, column) in enumerate(members):
                next_entry = members[position + 1][0] if position + 1 < len(members) else None
                self.bank_reads[bank].append((entry, (record, next_entry, column)))
        for _ in range(2000):
            if not any(self.bank_reads) and not any(self.bank_expect):
                return
            await self.step()
        raise AdmissionError("bank reads not served")

    async def quarantine(self, mask):
        self.quarantine_request = mask
        for _ in range(50):
            await self.step()
            if not self.signal("in_service") & mask:
                return
        raise AdmissionError(f"banks {mask:04b} still in service after a quarantine request")

    def check_counters(self):
        for column in range(NUM_COLUMNS):
            if self.refused_pulses[column] != self.model.refused[column]:
                raise AdmissionError(
                    f"column {column}: {self.refused_pulses[column]} refused pulses, model {self.model.refused[column]}"
                )
            if self.late_pulses[column] != self.model.late[column]:
                raise AdmissionError(
                    f"column {column}: {self.late_pulses[column]} late pulses, model {self.model.late[column]}"
                )

    async def finish(self):
        await self.quiet()
        await self.idle(QUIET_CYCLES)
        self.check_counters()


def current(bench):
    return bench.time.write


def index_word(dut, name, crossing, bank=None):
    if name == "list":
        return dut.u_index.g_list[bank].u_list_ram.memory[crossing]
    if name == "count":
        return dut.u_index.u_count_ram.memory[crossing]
    return dut.u_index.u_drop_ram.memory[crossing]


def model_limit(threshold, columns, banks_out, count):
    model = AdmissionModel()
    model.threshold = threshold
    for index in range(count):
        stamp = (index // 6) % 400
        model.decide(columns[index % len(columns)], stamp, (stamp, NUM_SLOTS - 1, NUM_SLOTS - 1), banks_out, True)
    return model.usage


@cocotb.test(timeout_time=400, timeout_unit="us")
async def reserve_and_pool(dut):
    bench = AdmissionBench(dut, 31)
    await bench.start()

    # one hot column fills its reserve and the pool up to the unity threshold
    await bench.stream(1700, lambda index, time: 1 if index % 40 == 39 else 0)
    await bench.finish()
    expected_usage = RESERVE + POOL // 2
    if bench.model.usage[0] != expected_usage:
        raise AdmissionError(f"model usage {bench.model.usage[0]} of the hot column, expected {expected_usage}")
    if bench.model.refused[0] == 0 or bench.model.refused[1]:
        raise AdmissionError("stimulus did not reach the pool limit")

    # usage given back opens the pool again
    await bench.idle(60 * PHASES)
    await bench.give_back_usage()
    await bench.stream(30, lambda index, time: 0)
    await bench.finish()
    if bench.model.admitted[0] <= expected_usage:
        raise AdmissionError("no record admitted after the usage came back")


def threshold_test(threshold):
    async def run(dut):
        bench = AdmissionBench(dut, 40 + threshold, latency=200)
        await bench.start()
        await bench.quarantine(0b1100)
        await bench.change_config(lambda: bench.set_threshold(threshold))

        hot = (3, 9)
        limit = model_limit(threshold, hot, 2, 4000)
        await bench.stream(limit[3] + limit[9] + 60, lambda index, time: hot[index % 2])

        # the reserve of another column is never denied
        await bench.stream(20, lambda index, time: 12)
        await bench.finish()
        if bench.model.refused[12] or not bench.model.refused[3]:
            raise AdmissionError(f"threshold {threshold}: stimulus did not reach the threshold")
        dut._log.info(f"threshold {threshold}: usage {bench.model.usage[3]} and {bench.model.usage[9]}")

    run.__name__ = run.__qualname__ = f"threshold_{threshold}"
    return cocotb.test(timeout_time=400, timeout_unit="us")(run)


for _threshold in range(8):
    globals()[f"threshold_{_threshold}"] = threshold_test(_threshold)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def quotas(dut):
    bench = AdmissionBench(dut, 32)
    await bench.start()

    def setup():
        bench.set_quota(1, 0)
        bench.set_quota(2, 10)
        bench.set_quota(3, 100)

    await bench.change_config(setup)
    for index in range(240):
        bench.send((1, 2, 3, 4)[index % 4], bench.time.write + index // 24)
    await bench.run_records()

    # quota lowered below usage, and a column turned on again
    def change():
        bench.set_quota(3, 50)
        bench.set_quota(1, 5)
        bench.set_quota(4, 0)

    await bench.change_config(change)
    for index in range(80):
        bench.send((1, 3, 4, 5)[index % 4], bench.time.write + index // 24)
    await bench.run_records()
    await bench.finish()
    if bench.model.admitted[1] != 5 or bench.model.admitted[2] != 10 or bench.model.admitted[3] != 60:
        raise AdmissionError(f"stimulus did not reach the quotas: {bench.model.admitted[:4]}")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def slot_count_cap(dut):
    bench = AdmissionBench(dut, 33, latency=100)
    await bench.start()
    crossing = (bench.time.write + 1) % NUM_SLOTS
    while bench.time.write != crossing:
        await bench.step()
    for _ in range(SLOT_COUNT_CAP + 7):
        bench.send(5, crossing)
    for _ in range(10):
        bench.send(6, crossing)
    await bench.run_records()
    await bench.finish()

    (lists, counts, drop_mask), uncorrectable = await bench.read_slot(crossing)
    if counts[5] != SLOT_COUNT_CAP or counts[6] != 10 or drop_mask != 1 << 5 or uncorrectable:
        raise AdmissionError(f"slot {crossing}: counts {counts[5]}, {counts[6]}, drop mask {drop_mask:04x}")
    if sum(count for _, _, count in lists) != SLOT_COUNT_CAP + 10:
        raise AdmissionError(f"slot {crossing}: list counts {lists}")
    await bench.walk_slot(crossing)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def late_records(dut):
    bench = AdmissionBench(dut, 34, latency=12)
    await bench.start()
    while (bench.time.write - bench.time.trigger) % NUM_SLOTS != 12:
        await bench.step()

    def mixed(bench):
        bench.mixed_sent = getattr(bench, "mixed_sent", 0) + 1
        bench.offer = True
        if bench.mixed_sent > 300:
            return None
        time = bench.time
        choice = bench.mixed_sent % 6
        stamp = {
            0: time.write,
            1: time.write + 1,
            2: time.trigger,
            3: time.trigger + 1,
            4: time.write + 7,
            5: time.expiry,
        }[choice]
        return choice + 2 * (bench.mixed_sent % 3), bench.record(stamp)

    bench.source = mixed
    while getattr(bench, "mixed_sent", 0) <= 300:
        await bench.step()
    bench.source = None
    await bench.finish()
    if not sum(bench.model.late) or not sum(bench.model.admitted):
        raise AdmissionError("stimulus gave no late or no admitted record")
    for crossing, slot in bench.model.slots.items():
        if slot.drop_mask:
            raise AdmissionError(f"slot {crossing} has drop bits from late records")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def forwarding_back_to_back(dut):
    bench = AdmissionBench(dut, 35, latency=60)
    await bench.start()
    base = bench.time.write
    while bench.time.write != (base + 5) % NUM_SLOTS:
        await bench.step()

    # one crossing back to back, then two and three crossings interleaved
    for index in range(36):
        bench.send(index % 16, base)
    for index in range(48):
        bench.send((3 * index) % 16, base + 1 + index % 2)
    for index in range(48):
        bench.send((5 * index) % 16, base + 3 + index % 3)
    await bench.run_records()
    await bench.finish()

    for crossing in range(base, base + 6):
        await bench.read_slot(crossing % NUM_SLOTS)
        await bench.walk_slot(crossing % NUM_SLOTS)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def refusal_flags(dut):
    bench = AdmissionBench(dut, 36, latency=60)
    await bench.start()

    def setup():
        bench.set_quota(7, 0)
        bench.set_quota(8, 0)

    await bench.change_config(setup)
    base = bench.time.write
    for index in range(30):
        bench.send((6, 7, 8)[index % 3], base)
    bench.send(9, base + 5)
    await bench.run_records()
    await bench.finish()
    (_, _, drop_mask), _ = await bench.read_slot(base)
    if drop_mask != (1 << 7) | (1 << 8):
        raise AdmissionError(f"drop mask {drop_mask:04x} after quota refusals")

    # with every bank out of service every record goes through to be refused
    await bench.quarantine(0b1111)
    base = bench.time.write
    for index in range(12):
        bench.send(index, base)
    await bench.run_records()
    await bench.finish()
    (_, counts, drop_mask), _ = await bench.read_slot(base)
    if drop_mask != (1 << 12) - 1 or any(counts):
        raise AdmissionError(f"drop mask {drop_mask:04x} counts {counts} with no bank in service")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def release_return_at_reserve(dut):
    bench = AdmissionBench(dut, 37, latency=300)
    await bench.start()
    await bench.quarantine(0b1100)
    probe_column = 2
    boundary_column = 6
    held = 341

    # with 3 * held + 1 = 1024 the probe sits exactly on the threshold at k = 3
    def setup():
        bench.set_threshold(3)
        bench.set_quota(probe_column, RESERVE + held)

    await bench.change_config(setup)
    await bench.stream(RESERVE + held, lambda index, time: probe_column)
    await bench.stream(RESERVE, lambda index, time: boundary_column)
    await bench.change_config(lambda: bench.set_quota(probe_column, QUOTA_RESET))
    give_back = (boundary_column // RELEASE_GROUP, [1 if index == boundary_column % RELEASE_GROUP else 0
                                                   for index in range(RELEASE_GROUP)])

    for offset in range(-4, 8):
        await bench.quiet()
        take = bench.cycle + 8
        while (bench.time.phase + take - bench.cycle) % PHASES != 1:
            take += 1

        def offer():
            bench.offer = True
            bench.records.append((boundary_column, bench.record(bench.time.write)))

        def usage():
            bench.usage_drive = give_back

        bench.scheduled.setdefault(take, []).append(offer)
        bench.scheduled.setdefault(take + offset, []).append(usage)
        while bench.cycle < take + 12:
            await bench.step()
        dut._log.info(f"return offset {offset}: record taken in cycle {bench.last_take}, offered in {take}")

        # the probe is admitted exactly once if the shared count came back to its value
        await bench.stream(2, lambda index, time: probe_column)
        await bench.quiet()
        bench.usage_drive = (probe_column // RELEASE_GROUP, [0, 0, 1, 0])
        await bench.idle(QUIET_CYCLES)
    await bench.finish()
    if bench.model.usage[boundary_column] != RESERVE or bench.model.usage[probe_column] != RESERVE + held:
        raise AdmissionError("stimulus did not keep the columns at the boundary")
    if bench.model.admitted[probe_column] != RESERVE + held + 12:
        raise AdmissionError("probe records not admitted once per trial")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def uncorrectable_slot_words(dut):
    bench = AdmissionBench(dut, 38, latency=100)
    await bench.start()
    base = (bench.time.write + 1) % NUM_SLOTS

    # an uncorrectable column-count word refuses and sets the drop bit, and stays as stored
    count_slot, drop_slot, list_slot = base, (base + 1) % NUM_SLOTS, (base + 2) % NUM_SLOTS
    count_handle = index_word(dut, "count", count_slot)
    bench.deposits.append((count_handle, (0, 1)))
    bench.model.bad_count_words.add(count_slot)
    drop_handle = index_word(dut, "drop", drop_slot)
    bench.deposits.append((drop_handle, (0, 1)))
    bench.model.bad_drop_words.add(drop_slot)
    await bench.step()
    stored_count = int(count_handle.value)
    stored_drop = int(drop_handle.value)
    while bench.time.write != list_slot:
        await bench.step()

    def setup():
        bench.set_quota(9, 0)

    await bench.change_config(setup)
    for index in range(6):
        bench.send(index, count_slot)
    for index in range(3):
        bench.send(9, drop_slot)
        bench.send(10, drop_slot)
    await bench.run_records()
    await bench.finish()
    if int(count_handle.value) != stored_count or int(drop_handle.value) != stored_drop:
        raise AdmissionError("uncorrectable index codeword rewritten")
    (_, _, drop_mask), uncorrectable = await bench.read_slot(count_slot)
    if drop_mask != (1 << 6) - 1 or not uncorrectable & 0b10:
        raise AdmissionError(f"slot {count_slot}: drop mask {drop_mask:04x}, uncorrectable {uncorrectable:06b}")

    # each refusal on a bad list word quarantines the chosen bank
    handles = [index_word(dut, "list", list_slot, bank) for bank in range(NUM_BANKS)]
    for handle in handles:
        bench.deposits.append((handle, (0, 1)))
    bench.model.bad_list_slots.add(list_slot)
    await bench.step()
    stored = [int(handle.value) for handle in handles]
    for index in range(NUM_BANKS):
        bench.send(index, list_slot)
        await bench.run_records()
        await bench.finish()
        out = NUM_BANKS - bin(bench.signal("in_service")).count("1")
        if out != index + 1:
            raise AdmissionError(f"{out} banks out of service after {index + 1} refusals on bad list codewords")
    if [int(handle.value) for handle in handles] != stored:
        raise AdmissionError("uncorrectable list codeword rewritten")


async def random_segments(dut, seed, quarantines):
    bench = AdmissionBench(dut, seed + EXTRA_SEED, latency=30)
    await bench.start()
    rng = bench.rng
    hot_columns = (0, 5, 11)
    sent = 0

    def traffic(bench):
        nonlocal sent
        sent += 1
        time = bench.time
        if rng.random() < 0.6:
            column = rng.choice(hot_columns)
        else:
            column = rng.randrange(NUM_COLUMNS)
        roll = rng.random()
        if roll < 0.07:
            stamp = time.trigger - rng.randrange(3)
        elif roll < 0.1:
            stamp = time.write + 1 + rng.randrange(4)
        elif roll < 0.3:
            span = (time.write - time.trigger) % NUM_SLOTS
            stamp = time.trigger + 1 + rng.randrange(max(span, 1))
        else:
            stamp = time.write
        return column, bench.record(stamp)

    for segment in range(24):
        if segment in quarantines:
            await bench.quiet()
            await bench.quarantine(quarantines[segment])
        if segment % 3 == 0:
            threshold = rng.randrange(8)
            quotas = {column: rng.choice((0, 20, 70, 150, 400, QUOTA_RESET)) for column in rng.sample(range(16), 4)}

            def setup():
                bench.set_threshold(threshold)
                for column in range(NUM_COLUMNS):
                    bench.set_quota(column, quotas.get(column, QUOTA_RESET))

            await bench.change_config(setup)
        bench.source = traffic
        bench.offer = True
        for _ in range(rng.randrange(20, 60) * PHASES):
            await bench.step()
        bench.source = None
        if rng.random() < 0.5:
            await bench.give_back_usage()
    await bench.finish()
    dut._log.info(
        f"{sent} records, admitted {sum(bench.model.admitted)}, refused {sum(bench.model.refused)}, "
        f"late {sum(bench.model.late)}, shared {bench.model.shared()}"
    )
    if not sum(bench.model.refused) or not sum(bench.model.late):
        raise AdmissionError("random traffic gave no refusal or no late record")


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def random_mix(dut):
    await random_segments(dut, 39, {})


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def random_with_quarantine(dut):
    await random_segments(dut, 43, {8: 0b0010, 16: 0b1000})


@cocotb.test(timeout_time=600, timeout_unit="us")
async def quota_change_pool_full(dut):
    bench = AdmissionBench(dut, 40, latency=60)
    await bench.start()
    await bench.quarantine(0b0011)
    await bench.change_config(lambda: bench.set_threshold(7))

    # three columns fill the pool of the two banks left in service
    await bench.stream(1300, lambda index, time: (0, 1, 2)[index % 3])
    await bench.finish()
    if bench.model.shared() < 900:
        raise AdmissionError(f"pool holds only {bench.model.shared()} shared entries")

    # a quota below the usage refuses the column, a raised quota still meets the pool
    def change():
        bench.set_quota(0, 300)
        bench.set_quota(3, QUOTA_RESET)

    await bench.change_config(change)
    await bench.stream(120, lambda index, time: (0, 3, 1)[index % 3])
    await bench.idle(70 * PHASES)
    await bench.give_back_usage()
    await bench.stream(300, lambda index, time: (0, 3)[index % 2])
    await bench.finish()
    dut._log.info(f"usage {bench.model.usage[:4]}, shared {bench.model.shared()}, refused {bench.model.refused[:4]}")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def reset_in_traffic(dut):
    bench = AdmissionBench(dut, 41, latency=100)
    await bench.start()
    await bench.quarantine(0b0110)
    await bench.change_config(lambda: bench.set_threshold(0))
    await bench.stream(300, lambda index, time: (4, 13)[index % 2])
    if not bench.model.refused[4]:
        raise AdmissionError("stimulus did not reach the threshold before the reset")
    filled = sorted(bench.model.slots)

    # reset with records in the pipeline, then the same columns start from zero usage
    bench.source = lambda bench: (4, bench.record(bench.time.write))
    bench.offer = True
    await bench.idle(13)
    bench = AdmissionBench(dut, 42, latency=100)
    await bench.start(clock=False)
    await bench.change_config(lambda: bench.set_threshold(0))
    for crossing in filled[:4]:
        (lists, counts, drop_mask), uncorrectable = await bench.read_slot(crossing)
        if any(count for _, _, count in lists) or any(counts) or drop_mask or uncorrectable:
            raise AdmissionError(f"slot {crossing} not cleared by the reset")
    await bench.stream(300, lambda index, time: (4, 13)[index % 2])
    await bench.finish()
    if bench.model.admitted[4] < 100:
        raise AdmissionError("stimulus admitted too few records after the reset")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def bank_rotation(dut):
    bench = AdmissionBench(dut, 44, latency=60)
    await bench.start()

    # with every prefetch full the banks take turns, and a bank out of service is skipped
    for in_service in (0b1111, 0b1011):
        if in_service != 0b1111:
            await bench.quarantine(0b1111 & ~in_service)
        bench.banks_appended = []
        for index in range(24):
            bench.send(index % NUM_COLUMNS, bench.time.write)
            await bench.run_records()
            await bench.idle(2 * PHASES)
        order = [bank for bank in range(NUM_BANKS) if (in_service >> bank) & 1]
        start = order.index(bench.banks_appended[0])
        expected = [order[(start + index) % len(order)] for index in range(len(bench.banks_appended))]
        if bench.banks_appended != expected:
            raise AdmissionError(f"banks chosen {bench.banks_appended}, expected the rotation {expected}")
    await bench.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def corrected_slot_words(dut):
    bench = AdmissionBench(dut, 45, latency=100)
    await bench.start()
    crossing = (bench.time.write + 1) % NUM_SLOTS
    while bench.time.write != crossing:
        await bench.step()
    for index in range(12):
        bench.send(index % 5, crossing)
    await bench.run_records()
    await bench.idle(QUIET_CYCLES)

    # single flips in every codeword of the slot are corrected on the next read-modify-write
    bench.deposits.append((index_word(dut, "count", crossing), (7,)))
    bench.deposits.append((index_word(dut, "drop", crossing), (3,)))
    for bank in range(NUM_BANKS):
        bench.deposits.append((index_word(dut, "list", crossing, bank), (bank + 11,)))
    await bench.step()
    await bench.change_config(lambda: bench.set_quota(9, 0))
    for index in range(12):
        bench.send((index % 5, 9)[index % 2], crossing)
    await bench.run_records()
    await bench.finish()
    (lists, counts, drop_mask), uncorrectable = await bench.read_slot(crossing)
    if uncorrectable or drop_mask != 1 << 9 or not bench.index_corrections:
        raise AdmissionError(
            f"slot {crossing} after single flips: drop {drop_mask:04x}, uncorrectable {uncorrectable:06b}, "
            f"{bench.index_corrections} corrections counted"
        )
    await bench.walk_slot(crossing)


@cocotb.test(timeout_time=800, timeout_unit="us")
async def latency_500(dut):
    latency = 500
    bench = AdmissionBench(dut, 46, latency=latency)
    await bench.start()
    while (bench.time.write - bench.time.trigger) % NUM_SLOTS != latency:
        await bench.step()

    # offsets from the expiry pointer keep every open crossing open across the wrap
    rng = bench.rng

    def spread(bench):
        time = bench.time
        roll = rng.random()
        if roll < 0.1:
            stamp = time.trigger - rng.randrange(4)
        elif roll < 0.15:
            stamp = time.write + 1 + rng.randrange(8)
        else:
            stamp = time.trigger + 1 + rng.randrange(latency)
        return rng.randrange(NUM_COLUMNS), bench.record(stamp)

    bench.source = spread
    while bench.time.write != 40:
        await bench.step()
    bench.source = None
    await bench.finish()
    if sum(bench.model.admitted) < 200 or not sum(bench.model.late):
        raise AdmissionError("stimulus at latency 500 gave too few admitted or no late records")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def single_bank(dut):
    bench = AdmissionBench(dut, 47, latency=20)
    await bench.start()
    await bench.quarantine(0b1110)

    # with no pool left the reserves still admit, at the pace one bank can append
    await bench.stream(600, lambda index, time: index % NUM_COLUMNS)
    await bench.idle(30 * PHASES)
    await bench.give_back_usage()
    await bench.stream(300, lambda index, time: (3 * index) % NUM_COLUMNS)
    await bench.finish()
    if sum(bench.model.admitted) < 800:
        raise AdmissionError(f"only {sum(bench.model.admitted)} records admitted with one bank in service")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def readback_in_traffic(dut):
    bench = AdmissionBench(dut, 48, latency=100)
    await bench.start()
    crossing = (bench.time.write + 1) % NUM_SLOTS
    while bench.time.write != crossing:
        await bench.step()

    # every phase 6 the reader reads the slot that admission writes in phases 5 to 7
    sent = 0

    def same_crossing(bench):
        nonlocal sent
        sent += 1
        if len(bench.readbacks) < 2:
            bench.readbacks.append(crossing)
        return sent % NUM_COLUMNS, bench.record(crossing)

    bench.source = same_crossing
    while sent < 300:
        await bench.step()
    bench.source = None
    await bench.finish()
    if bench.readback_count < 40:
        raise AdmissionError(f"only {bench.readback_count} readbacks under traffic")


async def full_rate(bench, crossings, columns=range(NUM_COLUMNS), stamps=None):
    order = list(columns)
    stamps = stamps or {}
    sent = 0

    def every_column(bench):
        nonlocal sent
        sent += 1
        column = order[sent % len(order)]
        return column, bench.record(stamps.get(column, bench.time.write))

    bench.source = every_column
    bench.offer = True
    first = bench.time.write
    while (bench.time.write - first) % NUM_SLOTS < crossings:
        await bench.step()
    bench.source = None
    await bench.quiet()


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def banks_out_full_rate(dut):
    bench = AdmissionBench(dut, 49, latency=24)
    await bench.start()
    bench.expect_free = True

    # one, two and three banks out with a record offered in every admission cycle
    for mask in (0b0100, 0b0110, 0b0111):
        await bench.quarantine(mask)
        taken = sum(bench.model.admitted) + sum(bench.model.refused) + sum(bench.model.late)
        await full_rate(bench, 40)
        taken = sum(bench.model.admitted) + sum(bench.model.refused) + sum(bench.model.late) - taken
        dut._log.info(
            f"banks out {mask:04b}: {taken / 40:.2f} records taken per crossing, longest wait {bench.longest_wait}"
        )
    await bench.finish()
    if sum(bench.model.refused) or sum(bench.model.late):
        raise AdmissionError("records below the reserve refused or late with banks out of service")

    # six records below the reserve in one crossing into the last bank
    while bench.time.phase != 6:
        await bench.step()
    crossing = bench.time.write
    for column in range(6):
        bench.send(column + 9, crossing)
    await bench.run_records()
    await bench.finish()
    (lists, counts, _), _ = await bench.read_slot(crossing)
    if counts[9:15] != [1] * 6 or lists[3][2] != 6:
        raise AdmissionError(f"slot {crossing}: counts {counts[9:15]}, lists {lists}")
    await bench.walk_slot(crossing)

    # all four out: every record is taken in its own cycle and refused
    await bench.quarantine(0b1000)
    bench.expect_free = False
    before = sum(bench.model.refused)
    await full_rate(bench, 20)
    await bench.finish()
    if sum(bench.model.refused) - before < 6 * 19 or bench.wait:
        raise AdmissionError(f"{sum(bench.model.refused) - before} refusals in 20 crossings with no bank in service")


def counter_value(handle):
    return int(handle.value) & ((1 << USAGE_W) - 1)


@cocotb.test(timeout_time=800, timeout_unit="us")
async def shared_count_double_error(dut):
    bench = AdmissionBench(dut, 50, latency=200)
    await bench.start()
    usage_block = dut.u_admission.u_usage
    hot, quiet = 3, 12

    # the hot column runs above its reserve, the quiet one below it
    await bench.stream(100, lambda index, time: hot)
    if bench.model.usage[hot] <= RESERVE or bench.model.shared() >= 1024:
        raise AdmissionError(f"hot column holds {bench.model.usage[hot]}, shared {bench.model.shared()}")

    # a double error that raises the shared count past the pool, met by records of both columns
    async def upset_in_traffic(handle, bits, apply):
        sent = 0

        def mixed(bench):
            nonlocal sent
            sent += 1
            return (hot, hot, quiet)[sent % 3], bench.record(bench.time.write)

        bench.source = mixed
        bench.offer = True
        await bench.idle(5 * PHASES)
        refused_before = bench.model.refused[hot]
        bench.upset_counter(handle, bits, apply)
        await bench.idle(8 * PHASES)
        bench.source = None
        await bench.finish()
        return bench.model.refused[hot] - refused_before

    # a double error in either word of the shared count: the recount refuses the hot column
    for name in ("u_shared", "u_shared_twin"):
        shared_handle = getattr(usage_block, name).stored
        true_shared = counter_value(shared_handle)
        if true_shared >> 10:
            raise AdmissionError(f"shared count {true_shared} already has bit 10 or 11 set")
        refused = await upset_in_traffic(shared_handle, (10, 11), None)
        dut._log.info(f"{name} upset: {refused} records of the hot column refused during the recount")
        if not refused or bench.model.refused[quiet]:
            raise AdmissionError(f"{refused} hot and {bench.model.refused[quiet]} quiet refusals around the upset")
        if int(usage_block.shared.value) != bench.model.shared():
            raise AdmissionError(
                f"shared count {int(usage_block.shared.value)} after the recount, model {bench.model.shared()}"
            )

    # a double error in either word of a usage counter: the other word keeps the column's usage
    counter = usage_block.g_usage[hot]
    for name in ("u_usage", "u_twin"):
        usage_handle = getattr(counter, name).stored
        if counter_value(usage_handle) & 0b11 << 9:
            raise AdmissionError(f"usage {counter_value(usage_handle)} already has bit 9 or 10 set")
        refused = await upset_in_traffic(usage_handle, (9, 10), None)
        dut._log.info(f"{name} upset of column {hot}: {refused} records refused, usage {bench.model.usage[hot]}")
        words = [counter_value(getattr(counter, word).stored) for word in ("u_usage", "u_twin")]
        if words != [bench.model.usage[hot]] * 2:
            raise AdmissionError(f"usage words {words} after the upset, model {bench.model.usage[hot]}")
        if int(usage_block.shared.value) != bench.model.shared():
            raise AdmissionError(
                f"shared count {int(usage_block.shared.value)} after the recount, model {bench.model.shared()}"
            )
    if bench.state_uncorrectable != 4:
        raise AdmissionError(f"{bench.state_uncorrectable} uncorrectable counter words counted, expected 4")

    # returns still merge with the recount result
    await bench.idle(210 * PHASES)
    await bench.give_back_usage()
    await bench.stream(60, lambda index, time: (hot, quiet)[index % 2])
    await bench.finish()
    if int(usage_block.shared.value) != bench.model.shared():
        raise AdmissionError(f"shared count {int(usage_block.shared.value)} after the returns, model {bench.model.shared()}")


@cocotb.test(timeout_time=800, timeout_unit="us")
async def refused_records_never_wait(dut):
    bench = AdmissionBench(dut, 51, latency=24)
    await bench.start()
    await bench.quarantine(0b0111)
    bench.expect_free = True
    off, full, busy = 2, 5, (9, 11, 13)

    # one column at its reserve with no pool left, one turned off
    await bench.stream(RESERVE, lambda index, time: full)
    await bench.change_config(lambda: bench.set_quota(off, 0))

    # their records are taken in the cycle they are offered, ahead of the prefetch
    bench.never_wait = {off, full}
    bench.must_take = True
    await full_rate(bench, 30, (busy[0], busy[1], off, busy[2], busy[0], full))
    await bench.finish()
    if bench.model.admitted[off] or bench.model.admitted[full] != RESERVE or not bench.model.refused[full]:
        raise AdmissionError(f"admitted {bench.model.admitted[off]} and {bench.model.admitted[full]}")
    if not all(bench.model.admitted[column] for column in busy) or bench.longest_wait == 0:
        raise AdmissionError(f"busy columns admitted {[bench.model.admitted[c] for c in busy]}, "
                             f"longest wait {bench.longest_wait}")


async def refusals_taken_at_once(bench, order, reason, crossings=30, stamps=None):
    # every record that the counts refuse is taken when offered, while the others meet a short prefetch
    bench.must_take = True
    bench.must_take_offers = {}
    bench.longest_wait = 0
    before = list(bench.model.admitted)
    await full_rate(bench, crossings, order, stamps)
    await bench.finish()
    bench.must_take = False
    offers = bench.must_take_offers.get(reason, 0)
    bench.dut._log.info(f"{offers} records refused by {reason} taken at once, longest wait {bench.longest_wait}")
    if offers < 4 or bench.longest_wait == 0:
        raise AdmissionError(f"{offers} records refused by {reason}, longest wait {bench.longest_wait}")
    return [after - start for after, start in zip(bench.model.admitted, before)]


@cocotb.test(timeout_time=600, timeout_unit="us")
async def threshold_refusals_never_wait(dut):
    bench = AdmissionBench(dut, 52, latency=200)
    await bench.start()
    await bench.quarantine(0b1100)
    hot, busy = (3, 9), (5, 11, 13)

    # two hot columns meet the threshold with a third of the pool free
    limit = model_limit(THRESHOLD_UNITY, hot, 2, 4000)
    await bench.stream(limit[3] + limit[9] + 20, lambda index, time: hot[index % 2])
    if not all(bench.model.refused[column] for column in hot) or bench.model.shared() >= POOL - 2 * BANK_DEPTH:
        raise AdmissionError(f"hot columns hold {bench.model.usage}, shared {bench.model.shared()}")

    admitted = await refusals_taken_at_once(bench, (busy[0], hot[0], busy[1], hot[1], busy[2]), "pool or threshold")
    if admitted[3] or admitted[9] or not all(admitted[column] for column in busy):
        raise AdmissionError(f"admitted {admitted}")


@cocotb.test(timeout_time=900, timeout_unit="us")
async def pool_full_refusals_never_wait(dut):
    bench = AdmissionBench(dut, 53, latency=450)
    await bench.start()
    await bench.quarantine(0b1100)
    await bench.change_config(lambda: bench.set_threshold(7))
    busy = (9, 11, 13)

    # four columns fill the pool of two banks, each up to its first refusal
    for column, count in ((0, 976), (1, 166), (2, 76), (3, 66)):
        await bench.stream(count, lambda index, time, column=column: column)
    if bench.model.shared() != POOL - 2 * BANK_DEPTH or bench.model.usage[3] <= RESERVE:
        raise AdmissionError(f"shared {bench.model.shared()}, usage {bench.model.usage[:4]}")

    admitted = await refusals_taken_at_once(bench, (busy[0], 0, busy[1], 3, busy[2]), "pool or threshold")
    if admitted[0] or admitted[3] or not all(admitted[column] for column in busy):
        raise AdmissionError(f"admitted {admitted}")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def recount_refusals_never_wait(dut):
    bench = AdmissionBench(dut, 54, latency=200)
    await bench.start()
    await bench.quarantine(0b1100)
    hot, busy = 3, (9, 11, 13)
    await bench.stream(100, lambda index, time: hot)

    # upsets of check bits alone leave the value and start a recount each
    shared_word = dut.u_admission.u_usage.u_shared.stored
    for index in range(12):
        bench.upset_counter(shared_word, (USAGE_W, USAGE_W + 1), ahead=20 + 40 * index)
    await refusals_taken_at_once(bench, (busy[0], hot, busy[1], busy[2]), "shared count not trusted", crossings=64)
    if not bench.model.refused[hot] or any(bench.model.refused[column] for column in busy):
        raise AdmissionError(f"refused {bench.model.refused}")


@cocotb.test(timeout_time=900, timeout_unit="us")
async def count_cap_refusals_never_wait(dut):
    bench = AdmissionBench(dut, 55, latency=100)
    await bench.start()
    await bench.quarantine(0b0111)
    capped, busy = 5, (9, 11, 13)
    crossing = (bench.time.write + 1) % NUM_SLOTS
    while bench.time.write != crossing:
        await bench.step()

    # the crossing reaches the cap of one column, whose later records for it are refused
    for _ in range(SLOT_COUNT_CAP):
        bench.send(capped, crossing)
    await bench.run_records()
    admitted = await refusals_taken_at_once(
        bench, (busy[0], capped, busy[1], busy[2]), "slot count cap", crossings=20, stamps={capped: crossing}
    )
    if admitted[capped] or bench.model.slot(crossing).counts[capped] != SLOT_COUNT_CAP:
        raise AdmissionError(f"admitted {admitted}, count {bench.model.slot(crossing).counts[capped]}")

    # the note ends with its crossing, so records of the slot's next crossing wait and are admitted
    await bench.idle(PHASES * 120)
    await bench.give_back_usage()
    while bench.time.write != crossing:
        await bench.step()
    before = bench.model.admitted[capped]
    await full_rate(bench, 8, (busy[0], capped, busy[1], busy[2]), {capped: crossing})
    await bench.finish()
    if bench.model.admitted[capped] - before < 2:
        raise AdmissionError(f"{bench.model.admitted[capped] - before} records of the new crossing admitted")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def counter_words_in_one_cycle(dut):
    bench = AdmissionBench(dut, 51)
    await bench.start()
    usage_block = dut.u_admission.u_usage
    await bench.stream(40, lambda index, time: index % 4)
    await bench.finish()

    # Every word is hit in the same cycle. Only check bits are flipped, so no value changes, and
    # both words of column 7 stay uncorrectable until its next take.
    doubles = [
        usage_block.g_usage[5].u_usage.stored,
        usage_block.g_usage[6].u_twin.stored,
        usage_block.g_usage[7].u_usage.stored,
        usage_block.g_usage[7].u_twin.stored,
        usage_block.u_shared_twin.stored,
    ]
    singles = [
        usage_block.g_usage[8].u_usage.stored,
        usage_block.g_usage[9].u_twin.stored,
        usage_block.u_shared.stored,
    ]
    uncorrectable_before = bench.state_uncorrectable
    corrected_before = bench.state_corrected
    upset = None
    for handle in doubles:
        upset = bench.upset_counter(handle, (USAGE_W, USAGE_W + 1))
    bench.scheduled.setdefault(upset - 1, []).append(
        lambda: bench.deposits.extend((handle, (USAGE_W + 2,)) for handle in singles)
    )
    await bench.idle(RECOUNT_STEPS + 4 * PHASES)
    counted = (bench.state_uncorrectable - uncorrectable_before, bench.state_corrected - corrected_before)
    if counted != (len(doubles), len(singles)):
        raise AdmissionError(f"counter words counted as {counted}, expected {(len(doubles), len(singles))}")

    # a take of column 7 rewrites both its words, which are counted no more
    await bench.stream(6, lambda index, time: 7)
    await bench.finish()
    words = [counter_value(getattr(usage_block.g_usage[7], word).stored) for word in ("u_usage", "u_twin")]
    if words != [bench.model.usage[7]] * 2:
        raise AdmissionError(f"usage words {words} of column 7, model {bench.model.usage[7]}")
    counted = (bench.state_uncorrectable - uncorrectable_before, bench.state_corrected - corrected_before)
    if counted != (len(doubles), len(singles)):
        raise AdmissionError(f"counter words counted as {counted} after the rewrite, expected the same")
