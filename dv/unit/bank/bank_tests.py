import os
import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from bank_model import (
    BANK_DEPTH,
    DATA_CODE_W,
    LINK_CODE_W,
    RECORD_W,
    BankModelError,
    FreeListModel,
    classify,
    encode,
    pack_link,
    unpack_link,
)

CLOCK_NS = 4
# another seed for the random tests, fixed at zero in regression
EXTRA_SEED = int(os.environ.get("KHB_EXTRA_SEED", "0"))
SWEEP_LIMIT = 4 * BANK_DEPTH
# scrub ports by their link flag
SCRUB_PORTS = ("data", "link")
SETTLE_CYCLES = 16
PULSES = (
    "data_corrected",
    "data_uncorrectable",
    "link_corrected",
    "link_uncorrectable",
    "state_corrected",
    "state_uncorrectable",
)
INPUTS = (
    "append_valid",
    "append_record",
    "append_link",
    "read_valid",
    "read_entry",
    "splice_valid",
    "splice_list",
    "scrub_data_valid",
    "scrub_data_entry",
    "scrub_link_valid",
    "scrub_link_entry",
    "admission_quarantine",
    "release_quarantine",
    "reader_quarantine",
    "scrub_rebuild",
    "scrub_quarantine",
)


class Expect:
    def __init__(self, entry, record=None, link=None, record_error=0, link_error=0, next_entry=None):
        self.entry = entry
        self.record = record
        self.link = link
        self.record_error = record_error
        self.link_error = link_error
        self.next_entry = next_entry


class BankBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = FreeListModel()
        self.cycle = 0
        self.appends = deque()
        self.reads = deque()
        self.splices = deque()
        self.responses = deque()
        self.pulses = Counter()
        self.reading = Counter()
        self.written = {}
        self.handed_out = []
        self.deposits = []
        self.append_probability = 1.0
        self.read_probability = 1.0
        self.discard_splices = False
        self.scrubs = deque()
        self.scrub_accepted = []
        self.scrub_results = []
        self.scrub_writes = []
        self.watches = []
        self.strobes = set()
        self.strobed = set()

    async def start(self):
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start()
        await self.reset()

    async def reset(self, first_reads=()):
        dut = self.dut
        await FallingEdge(dut.clk)
        for name in INPUTS:
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

        # the first edge out of reset already counts the pulse outputs, so they are sampled here too
        for name in PULSES:
            self.pulses[name] += self.read_signal(name)

        # nothing survives a reset, and the bank starts from a fresh sweep
        self.model = FreeListModel()
        self.appends.clear()
        self.splices.clear()
        self.responses.clear()
        self.reading.clear()
        self.handed_out = []
        self.reads = deque(first_reads)

        seen_high = 0
        for _ in range(SWEEP_LIMIT):
            await self.step()
            if int(dut.sweeping.value):
                seen_high += 1
            elif seen_high:
                break
        else:
            state = "still running" if seen_high else "never started"
            raise BankModelError(f"relink sweep {state} after {SWEEP_LIMIT} cycles")
        # one write per entry on a one-port RAM, give or take the cycles around reset
        if seen_high < BANK_DEPTH - 8:
            raise BankModelError(f"sweeping high for only {seen_high} cycles")
        await self.idle(SETTLE_CYCLES)

    def read_signal(self, name):
        return int(getattr(self.dut, name).value)

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        for handle, bits in self.deposits:
            value = int(handle.value)
            for bit in bits:
                value ^= 1 << bit
            handle.value = value
        self.deposits = []

        # one-cycle requests such as scrub_rebuild
        for name in self.strobed - self.strobes:
            getattr(dut, name).value = 0
        for name in self.strobes:
            getattr(dut, name).value = 1
        self.strobed, self.strobes = self.strobes, set()

        prefetch_count = self.read_signal("prefetch_count")
        prefetch_entry = self.read_signal("prefetch_entry")
        in_service = self.read_signal("in_service")

        # admission side
        appended = None
        dut.append_valid.value = 0
        if (
            self.appends
            and prefetch_count > 0
            and in_service
            and self.rng.random() < self.append_probability
        ):
            name, record, column = self.appends.popleft()
            head = self.model.head(name)
            link = pack_link(head if head is not None else self.rng.getrandbits(10), column)
            dut.append_valid.value = 1
            dut.append_record.value = record
            dut.append_link.value = link
            appended = (name, prefetch_entry, record, link)

        # reader side
        read_offered = None
        dut.read_valid.value = 0
        if self.reads and self.rng.random() < self.read_probability:
            read_offered = self.reads[0]
            dut.read_valid.value = 1
            dut.read_entry.value = read_offered.entry

        # release side
        splice_offered = None
        dut.splice_valid.value = 0
        if self.splices:
            splice_offered = self.splices[0]
            dut.splice_valid.value = 1
            dut.splice_list.value = self.model.list_word(splice_offered)

        # scrub side, the oldest request of each port
        scrub_offered = {}
        for request in self.scrubs:
            scrub_offered.setdefault(request[0], request)
        for link, port in enumerate(SCRUB_PORTS):
            getattr(dut, f"scrub_{port}_valid").value = int(link in scrub_offered)
            if link in scrub_offered:
                getattr(dut, f"scrub_{port}_entry").value = scrub_offered[link][1]

        await ReadOnly()
        for name in PULSES:
            self.pulses[name] += self.read_signal(name)
        for link, port in enumerate(SCRUB_PORTS):
            if link in scrub_offered and self.read_signal(f"scrub_{port}_ready"):
                self.scrubs.remove(scrub_offered[link])
                self.scrub_accepted.append((self.cycle, link))
            if self.read_signal(f"scrub_{port}_written"):
                self.scrub_writes.append((self.cycle, link))
            if self.read_signal(f"scrub_{port}_done"):
                self.scrub_results.append(
                    {
                        "cycle": self.cycle,
                        "link": link,
                        "corrected": self.read_signal(f"scrub_{port}_corrected"),
                        "uncorrectable": self.read_signal(f"scrub_{port}_uncorrectable"),
                    }
                )
        for watch in self.watches:
            watch.sample(self.cycle)

        if appended:
            name, entry, record, link = appended
            self.model.append(name, entry, record, link)
            self.written[entry] = self.cycle
            self.handed_out.append(entry)

        if read_offered and self.read_signal("read_ready"):
            self.reads.popleft()
            self.reading[read_offered.entry] += 1
            self.responses.append((self.cycle + 2, read_offered))

        if splice_offered is not None and self.read_signal("splice_ready"):
            self.splices.popleft()
            if self.discard_splices:
                self.model.drop(splice_offered)
            else:
                self.model.splice(splice_offered)

        self.check_response()

    def check_response(self):
        response_valid = self.read_signal("response_valid")
        due = bool(self.responses) and self.responses[0][0] == self.cycle
        if self.responses and self.responses[0][0] < self.cycle:
            raise BankModelError(f"cycle {self.cycle}: response for entry {self.responses[0][1].entry} missed")
        if response_valid and not due:
            raise BankModelError(f"cycle {self.cycle}: response without a read accepted two cycles before")
        if not due:
            return
        if not response_valid:
            raise BankModelError(
                f"cycle {self.cycle}: no response two cycles after the read of entry {self.responses[0][1].entry}"
            )
        _, expect = self.responses.popleft()
        self.reading[expect.entry] -= 1
        record = self.read_signal("response_record")
        link = self.read_signal("response_link")
        record_error = self.read_signal("response_record_error")
        link_error = self.read_signal("response_link_error")
        where = f"cycle {self.cycle}, entry {expect.entry}"
        if expect.record_error is not None and record_error != expect.record_error:
            raise BankModelError(f"{where}: record error flag {record_error}, expected {expect.record_error}")
        if expect.link_error is not None and link_error != expect.link_error:
            raise BankModelError(f"{where}: link error flag {link_error}, expected {expect.link_error}")
        if expect.record is not None and record != expect.record:
            raise BankModelError(f"{where}: record {record:#012x}, expected {expect.record:#012x}")
        if expect.link is not None and link != expect.link:
            raise BankModelError(f"{where}: link next/column {unpack_link(link)}, expected {unpack_link(expect.link)}")
        if expect.next_entry is not None and unpack_link(link)[0] != expect.next_entry:
            raise BankModelError(f"{where}: next {unpack_link(link)[0]}, expected {expect.next_entry}")

    def expect_contents(self, entry):
        record, link = self.model.contents[entry]
        return Expect(entry, record=record, link=link)

    def busy(self):
        return bool(self.appends or self.reads or self.splices or self.responses)

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit):
        for _ in range(limit):
            if not self.busy():
                return
            await self.step()
        raise BankModelError(
            f"operations still pending after {limit} cycles: {len(self.appends)} appends, "
            f"{len(self.reads)} reads, {len(self.splices)} splices, {len(self.responses)} responses; "
            f"model has {len(self.model.free)} free, bank shows prefetch_count {self.read_signal('prefetch_count')} "
            f"has_free {self.read_signal('has_free')} in_service {self.read_signal('in_service')}"
        )

    async def append_many(self, names, column=None):
        for name in names:
            self.appends.append(
                (name, self.rng.getrandbits(RECORD_W), self.rng.getrandbits(4) if column is None else column)
            )
        await self.drain(20 * len(names) + 100)

    async def take_everything(self, prefix):
        # pops every remaining entry by appending until the bank offers none
        starved = 0
        index = 0
        while self.model.free:
            if not self.appends:
                self.appends.append((f"{prefix}{index}", self.rng.getrandbits(RECORD_W), index % 16))
                index += 1
            await self.step()
            starved = starved + 1 if self.read_signal("prefetch_count") == 0 else 0
            if starved > 40:
                raise BankModelError(
                    f"bank offers nothing while {len(self.model.free)} entries should be free "
                    f"(next {self.model.free[0]})"
                )
        await self.drain(100)
        await self.idle(SETTLE_CYCLES)
        self.check_offer()
        self.model.check_complete()

    def check_offer(self):
        prefetch_count = self.read_signal("prefetch_count")
        has_free = self.read_signal("has_free")
        expected_count = min(2, len(self.model.free))
        if prefetch_count != expected_count:
            raise BankModelError(f"prefetch_count {prefetch_count}, expected {expected_count} when quiet")
        if has_free != (len(self.model.free) > 0):
            raise BankModelError(f"has_free {has_free} with {len(self.model.free)} free entries")
        if expected_count and self.read_signal("prefetch_entry") != self.model.free[0]:
            raise BankModelError(
                f"prefetch_entry {self.read_signal('prefetch_entry')}, expected {self.model.free[0]}"
            )

    def check_no_upsets(self):
        seen = {name: count for name, count in self.pulses.items() if count}
        if seen:
            raise BankModelError(f"upset pulses without any upset: {seen}")

    async def bring_free_to(self, target, prefix):
        while len(self.model.free) > target:
            self.appends.append((f"{prefix}{len(self.model.free)}", self.rng.getrandbits(RECORD_W), 3))
            await self.drain(100)
        spare = [name for name in self.model.lists if name.startswith("single") and len(self.model.lists[name]) == 1]
        while len(self.model.free) < target:
            if not spare:
                raise BankModelError("no single-entry list left to splice")
            self.splices.append(spare.pop())
            await self.drain(100)
        await self.idle(SETTLE_CYCLES)
        self.check_offer()


def data_word(dut, entry):
    return dut.u_bank.u_data_ram.memory[entry]


def link_word(dut, entry):
    return dut.u_bank.u_link_ram.memory[entry]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def sweep_and_walk(dut):
    bench = BankBench(dut, 11)
    await bench.start()
    if not bench.read_signal("in_service") or bench.read_signal("quarantined"):
        raise BankModelError("bank not in service after the relink sweep")
    bench.check_offer()

    # every data word valid, links 0 -> 1 -> ... -> 1023
    for entry in range(BANK_DEPTH):
        bench.reads.append(Expect(entry, next_entry=entry + 1 if entry < BANK_DEPTH - 1 else None))
    await bench.drain(4 * BANK_DEPTH)

    # pop the whole free list in order
    await bench.take_everything("walk")
    if bench.handed_out != list(range(BANK_DEPTH)):
        raise BankModelError("free list not walked as 0..1023")

    # read back record, column and next
    for entry in range(BANK_DEPTH):
        bench.reads.append(bench.expect_contents(entry))
    await bench.drain(4 * BANK_DEPTH)
    bench.check_no_upsets()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def appends_and_reads_with_bubbles(dut):
    bench = BankBench(dut, 12)
    await bench.start()

    names = [f"list{index % 7}" for index in range(300)]
    bench.append_probability = 0.6
    await bench.append_many(names)

    # reads beside appends, with random gaps, every response two cycles after acceptance
    bench.read_probability = 0.7
    entries = list(bench.model.owner)
    for _ in range(3):
        bench.rng.shuffle(entries)
        for entry in entries:
            bench.reads.append(bench.expect_contents(entry))
        for index in range(100):
            bench.appends.append((f"late{index % 5}", bench.rng.getrandbits(RECORD_W), index % 16))
        await bench.drain(4000)
        entries = [entry for entry in bench.model.owner if bench.written[entry] < bench.cycle - 3]

    # lists read back as linked by the appends
    for name, members in bench.model.lists.items():
        for position, entry in enumerate(members[:-1]):
            if unpack_link(bench.model.contents[entry][1])[0] != members[position + 1]:
                raise BankModelError(f"list {name} not linked head first")
    bench.check_no_upsets()


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def splice_with_pop_in_flight(dut):
    bench = BankBench(dut, 13)
    await bench.start()

    # keep a supply of single-entry lists to top the free list up
    await bench.append_many([f"single{index}" for index in range(BANK_DEPTH - 40)])

    scenario = 0
    cases = [(free_count, 1) for free_count in (2, 1, 0, -1, -2, -3)] + [(1, 2), (0, 2), (-1, 2)]
    for free_count, pops in cases:
        for delay in range(6):
            for length in (1, 3):
                race = f"race{scenario}"
                if len(bench.model.free) < length:
                    await bench.bring_free_to(length, f"top{scenario}_")
                await bench.append_many([race] * length, column=scenario % 16)

                # free list holds free_count + 1 entries behind the prefetch, pops go out
                await bench.bring_free_to(free_count + 3, f"fill{scenario}_")
                if free_count >= -2:
                    for pop in range(pops):
                        bench.appends.append((f"trigger{scenario}_{pop}", bench.rng.getrandbits(RECORD_W), 1))
                        await bench.step()
                        if bench.appends:
                            raise BankModelError("append not issued with entries prefetched")
                    for _ in range(delay):
                        await bench.step()
                bench.splices.append(race)
                await bench.drain(100)
                await bench.idle(SETTLE_CYCLES)
                bench.check_offer()
                scenario += 1

    # every entry comes back exactly once
    await bench.take_everything("drain")
    bench.check_no_upsets()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def random_traffic(dut):
    bench = BankBench(dut, 14 + EXTRA_SEED)
    await bench.start()
    rng = bench.rng
    pending_lists = Counter()
    list_index = 0

    for _ in range(40000):
        owned = bench.model.owned()
        low_free = len(bench.model.free) < 8

        if not bench.appends and rng.random() < (0.2 if low_free else 0.6):
            names = [name for name in bench.model.lists if name not in bench.splices]
            if not names or rng.random() < 0.15:
                name = f"random{list_index}"
                list_index += 1
            else:
                name = rng.choice(names)
            bench.appends.append((name, rng.getrandbits(RECORD_W), rng.getrandbits(4)))
            pending_lists[name] += 1

        splice_chance = 0.3 if low_free else (0.02 if owned < 200 else 0.08)
        if not bench.splices and rng.random() < splice_chance:
            busy = {expect.entry for expect in bench.reads}
            busy.update(entry for entry, count in bench.reading.items() if count)
            names = [
                name
                for name, members in bench.model.lists.items()
                if not pending_lists[name] and not busy.intersection(members)
            ]
            if names:
                bench.splices.append(rng.choice(names))

        if len(bench.reads) < 2 and owned and rng.random() < 0.5:
            spliced = set(bench.splices)
            candidates = [
                entry
                for entry in rng.sample(sorted(bench.model.owner), min(owned, 8))
                if bench.written[entry] < bench.cycle - 3 and bench.model.owner[entry] not in spliced
            ]
            if candidates:
                bench.reads.append(bench.expect_contents(candidates[0]))

        appends_before = len(bench.appends)
        await bench.step()
        if appends_before and not bench.appends:
            pending_lists[bench.model.owner[bench.handed_out[-1]]] -= 1
        if len(bench.model.owner) + len(bench.model.free) != BANK_DEPTH:
            raise BankModelError(f"cycle {bench.cycle}: entries do not add up")

    await bench.drain(200)
    await bench.take_everything("final")
    bench.check_no_upsets()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def quarantine_on_link_read(dut):
    bench = BankBench(dut, 15)
    await bench.start()
    await bench.append_many(["victim"] * 8 + ["other"] * 4)
    await bench.idle(SETTLE_CYCLES)
    entry = bench.model.lists["victim"][3]
    bench.deposits.append((link_word(dut, entry), (2, 7)))
    await bench.step()

    record, _ = bench.model.contents[entry]
    bench.reads.append(Expect(entry, record=record, link_error=1))
    await bench.drain(50)
    await bench.idle(SETTLE_CYCLES)
    if not bench.read_signal("quarantined") or bench.read_signal("in_service"):
        raise BankModelError("uncorrectable link word on a read did not quarantine the bank")
    if bench.pulses["link_uncorrectable"] != 1:
        raise BankModelError(f"link_uncorrectable pulsed {bench.pulses['link_uncorrectable']} times, expected 1")
    if bench.read_signal("prefetch_count") != 0:
        raise BankModelError("prefetched entries kept after quarantine")

    # splices accepted and discarded, reads still served
    bench.discard_splices = True
    bench.splices.append("other")
    await bench.drain(100)
    await bench.idle(SETTLE_CYCLES)
    if bench.read_signal("prefetch_count") != 0 or bench.read_signal("in_service"):
        raise BankModelError("quarantined bank offers entries after a splice")
    survivor = bench.model.lists["victim"][0]
    bench.reads.append(bench.expect_contents(survivor))
    await bench.drain(50)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def quarantine_on_pop(dut):
    bench = BankBench(dut, 16)
    await bench.start()
    bad_entry = 5
    bench.deposits.append((link_word(dut, bad_entry), (0, 12)))
    await bench.step()

    for index in range(8):
        if not bench.read_signal("in_service"):
            break
        bench.appends.append((f"pop{index}", bench.rng.getrandbits(RECORD_W), index))
        await bench.drain(100)
        await bench.idle(40)
    if not bench.read_signal("quarantined") or bench.read_signal("in_service"):
        raise BankModelError("uncorrectable link word on a pop did not quarantine the bank")
    if any(entry >= bad_entry for entry in bench.handed_out):
        raise BankModelError(f"entries {bench.handed_out} handed out past the pop of entry {bad_entry}")
    if bench.pulses["link_uncorrectable"] < 1:
        raise BankModelError("link_uncorrectable not pulsed")
    if bench.read_signal("prefetch_count") != 0:
        raise BankModelError("prefetched entries kept after quarantine")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def corrected_and_flagged_words(dut):
    bench = BankBench(dut, 17)
    await bench.start()
    await bench.append_many(["words"] * 6)
    await bench.idle(SETTLE_CYCLES)
    single_data, double_data, single_link, single_check = bench.model.lists["words"][:4]

    # single data bit corrected and counted
    bench.deposits.append((data_word(dut, single_data), (9,)))
    await bench.step()
    bench.reads.append(bench.expect_contents(single_data))
    await bench.drain(50)
    if bench.pulses["data_corrected"] != 1 or bench.pulses["data_uncorrectable"]:
        raise BankModelError(f"single data error counted as {dict(bench.pulses)}")

    # check bit of a data word
    bench.deposits.append((data_word(dut, single_check), (RECORD_W + 2,)))
    await bench.step()
    bench.reads.append(bench.expect_contents(single_check))
    await bench.drain(50)
    if bench.pulses["data_corrected"] != 2:
        raise BankModelError(f"check-bit error counted as {dict(bench.pulses)}")

    # double data error flagged, bank stays in service
    bench.deposits.append((data_word(dut, double_data), (0, 30)))
    await bench.step()
    _, link = bench.model.contents[double_data]
    bench.reads.append(Expect(double_data, link=link, record_error=1))
    await bench.drain(50)
    if bench.pulses["data_uncorrectable"] != 1:
        raise BankModelError(f"double data error counted as {dict(bench.pulses)}")
    await bench.idle(SETTLE_CYCLES)
    if bench.read_signal("quarantined") or not bench.read_signal("in_service"):
        raise BankModelError("data error quarantined the bank")

    # single link bit corrected and counted
    bench.deposits.append((link_word(dut, single_link), (11,)))
    await bench.step()
    bench.reads.append(bench.expect_contents(single_link))
    await bench.drain(50)
    if bench.pulses["link_corrected"] != 1 or bench.pulses["link_uncorrectable"]:
        raise BankModelError(f"single link error counted as {dict(bench.pulses)}")
    if bench.pulses["state_corrected"] or bench.pulses["state_uncorrectable"]:
        raise BankModelError("free-list state error reported without an upset")


async def scrub(bench, link, entry, limit=200):
    done_before = len(bench.scrub_results)
    bench.scrubs.append((link, entry))
    for _ in range(limit):
        await bench.step()
        if len(bench.scrub_results) > done_before:
            if len(bench.scrub_results) > done_before + 1 or bench.scrubs:
                raise BankModelError("scrub done without its request accepted")
            return bench.scrub_results[-1]
    raise BankModelError(f"scrub of {'link' if link else 'data'} word {entry} not done in {limit} cycles")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def scrub_words(dut):
    bench = BankBench(dut, 18)
    await bench.start()
    await bench.append_many(["scrubbed"] * 4)
    await bench.idle(SETTLE_CYCLES)
    single, double, link_single, clean = bench.model.lists["scrubbed"]

    # single errors are written back corrected, in data and link words
    for handle_of, entry, link in ((data_word, single, 0), (link_word, link_single, 1)):
        handle = handle_of(dut, entry)
        stored = int(handle.value)
        bench.deposits.append((handle, (5,)))
        await bench.step()
        result = await scrub(bench, link, entry)
        await bench.idle(4)
        if int(handle.value) != stored:
            raise BankModelError(
                f"scrub reported {result}, written pulses {bench.scrub_writes}, left word {int(handle.value):#x}, "
                f"expected {stored:#x}"
            )
        written = [cycle for cycle, _ in bench.scrub_writes if bench.scrub_accepted[-1][0] <= cycle]
        if not result["corrected"] or result["uncorrectable"] or written:
            raise BankModelError(f"scrub of a single error reported {result}, written pulses {bench.scrub_writes}")

    # a double error is reported and its stored bits are kept
    handle = data_word(dut, double)
    bench.deposits.append((handle, (1, 2)))
    await bench.step()
    flipped = int(handle.value)
    result = await scrub(bench, 0, double)
    await bench.idle(4)
    written = [cycle for cycle, _ in bench.scrub_writes if bench.scrub_accepted[-1][0] <= cycle]
    if not result["uncorrectable"] or written or int(handle.value) != flipped:
        raise BankModelError(f"scrub of a double error reported {result} and left {int(handle.value):#x}")

    result = await scrub(bench, 0, clean)
    if result["corrected"] or result["uncorrectable"]:
        raise BankModelError(f"scrub of a clean word reported {result}")

    # an append to the scrubbed word after the scrub read wins over the write-back
    for delay in range(6):
        entry = bench.model.free[0]
        bench.deposits.append((data_word(dut, entry), (7,)))
        await bench.step()
        bench.scrubs.append((0, entry))
        while bench.scrubs:
            await bench.step()
        for _ in range(delay):
            await bench.step()
        bench.appends.append((f"collide{delay}", bench.rng.getrandbits(RECORD_W), delay))
        await bench.drain(100)
        await bench.idle(SETTLE_CYCLES)
        if bench.handed_out[-1] != entry:
            raise BankModelError(f"append took entry {bench.handed_out[-1]}, expected {entry}")
        bench.reads.append(bench.expect_contents(entry))
        await bench.drain(50)

    # a splice that links the free-list tail after the scrub read wins over the write-back
    for delay in range(6):
        spliced = f"spliced{delay}"
        await bench.append_many([spliced] * 2)
        await bench.idle(SETTLE_CYCLES)
        tail = bench.model.free[-1]
        bench.deposits.append((link_word(dut, tail), (6,)))
        await bench.step()
        bench.scrubs.append((1, tail))
        while bench.scrubs:
            await bench.step()
        for _ in range(delay):
            await bench.step()
        head = bench.model.lists[spliced][0]
        bench.splices.append(spliced)
        await bench.drain(100)
        await bench.idle(SETTLE_CYCLES)
        bench.reads.append(Expect(tail, next_entry=head))
        await bench.drain(50)
    await bench.take_everything("scrubbed_walk")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def reset_in_traffic(dut):
    bench = BankBench(dut, 19)
    await bench.start()
    rng = bench.rng

    for round_index in range(3):
        for cycle in range(300 + 97 * round_index):
            if not bench.appends and rng.random() < 0.7:
                bench.appends.append((f"r{round_index}_{cycle % 9}", rng.getrandbits(RECORD_W), cycle % 16))
            if not bench.splices and bench.model.lists and rng.random() < 0.05:
                busy = {expect.entry for expect in bench.reads}
                busy.update(entry for entry, count in bench.reading.items() if count)
                names = [name for name, members in bench.model.lists.items() if not busy.intersection(members)]
                pending = {name for name, _, _ in bench.appends}
                names = [name for name in names if name not in pending]
                if names:
                    bench.splices.append(rng.choice(names))
            if not bench.reads and bench.model.owner and rng.random() < 0.5:
                entry = rng.choice(sorted(bench.model.owner))
                if bench.written[entry] < bench.cycle - 3 and bench.model.owner[entry] not in bench.splices:
                    bench.reads.append(bench.expect_contents(entry))
            await bench.step()

        # reset with operations in flight, and a read offered in the first cycle after it
        await bench.reset(first_reads=[Expect(5, record_error=None, link_error=None)])
        await bench.drain(100)
        await bench.idle(SETTLE_CYCLES)
        bench.check_offer()

    await bench.take_everything("after")
    if bench.handed_out != list(range(BANK_DEPTH)):
        raise BankModelError("free list after the reset not walked as 0..1023")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def quarantine_requests(dut):
    bench = BankBench(dut, 20)
    await bench.start()
    for index, name in enumerate(("admission_quarantine", "release_quarantine", "reader_quarantine")):
        if index:
            await bench.reset()
        await bench.append_many([f"{name}{index}"] * 3)
        await bench.idle(SETTLE_CYCLES)

        # one request cycle from a client takes the bank out of service for good
        await FallingEdge(dut.clk)
        getattr(dut, name).value = 1
        await FallingEdge(dut.clk)
        getattr(dut, name).value = 0
        await bench.idle(SETTLE_CYCLES)
        if not bench.read_signal("quarantined") or bench.read_signal("in_service"):
            raise BankModelError(f"{name} did not quarantine the bank")
        if bench.read_signal("prefetch_count"):
            raise BankModelError(f"prefetched entries kept after {name}")
        entry = bench.model.lists[f"{name}{index}"][1]
        bench.reads.append(bench.expect_contents(entry))
        await bench.drain(50)
        await bench.idle(4 * SETTLE_CYCLES)
        if not bench.read_signal("quarantined"):
            raise BankModelError(f"quarantine after {name} did not last")
    bench.check_no_upsets()


def ram_of(dut, link):
    return dut.u_bank.u_link_ram if link else dut.u_bank.u_data_ram


class WordWatch:
    def __init__(self, dut, link, entry):
        self.ram = ram_of(dut, link)
        self.width = LINK_CODE_W if link else DATA_CODE_W
        self.entry = entry
        self.events = []
        self.start = 0

    # sampled before the edge, so a read sees the stored word of this cycle
    def sample(self, cycle):
        ram = self.ram
        if not int(ram.enable.value) or int(ram.address.value) != self.entry:
            return
        if int(ram.write.value):
            self.events.append(("write", cycle - self.start, int(ram.write_data.value)))
        else:
            self.events.append(("read", cycle - self.start, int(ram.memory[self.entry].value)))

    def reads(self):
        return [(cycle, word) for kind, cycle, word in self.events if kind == "read"]

    def writes(self):
        return [(cycle, word) for kind, cycle, word in self.events if kind == "write"]

    def stored(self):
        return int(self.ram.memory[self.entry].value)


def flip(bench, link, entry, bits):
    bench.deposits.append((ram_of(bench.dut, link).memory[entry], bits))


async def watched_ports(bench, links, entry, scrub_at=None, operation_at=None, operation=None, limit=3000):
    """Scrubs of one entry on the given ports in one cycle, and one competing operation."""
    watches = {link: WordWatch(bench.dut, link, entry) for link in links}
    for watch in watches.values():
        watch.start = bench.cycle + 1
    bench.watches = list(watches.values())
    pulses = Counter(bench.pulses)
    results = len(bench.scrub_results)
    written = len(bench.scrub_writes)
    last = max(offset for offset in (scrub_at, operation_at, 0) if offset is not None)

    for offset in range(last + 1):
        if offset == scrub_at:
            bench.scrubs.extend((link, entry) for link in links)
        if offset == operation_at:
            operation()
        await bench.step()
    await bench.idle(4)

    waiting = scrub_at is not None
    for _ in range(limit):
        done = not waiting or len(bench.scrub_results) >= results + len(links)
        if done and not bench.busy() and not bench.read_signal("sweeping"):
            break
        await bench.step()
    else:
        raise BankModelError(f"entry {entry}: scrub or competing operation not finished in {limit} cycles")
    await bench.idle(SETTLE_CYCLES)
    bench.watches = []

    outcome = {}
    for link, watch in watches.items():
        finished = [result for result in bench.scrub_results[results:] if result["link"] == link]
        if len(finished) != (1 if waiting else 0):
            raise BankModelError(f"entry {entry}: {len(finished)} scrub results for {int(waiting)} scrubs")

        # with both ports watched, the pulses of the other port are left out
        other = SCRUB_PORTS[1 - link] if len(links) > 1 else None
        counted = Counter(
            {name: bench.pulses[name] - pulses[name] for name in PULSES if not (other and name.startswith(other))}
        )

        # scrub_written pulses are counted over the whole case, because no cycle is given for them
        result = None
        if finished:
            writes = [cycle for cycle, port in bench.scrub_writes[written:] if port == link]
            result = dict(finished[0], written=len(writes))
            result["written_at"] = [cycle - watch.start for cycle in writes]
            result["done_at"] = result["cycle"] - watch.start
            result["accepted_at"] = [
                cycle - watch.start for cycle, port in bench.scrub_accepted if port == link and cycle >= watch.start
            ]
        outcome[link] = (watch, result, counted)
    return outcome


async def watched(bench, link, entry, scrub_at=None, operation_at=None, operation=None, limit=3000):
    outcome = await watched_ports(bench, (link,), entry, scrub_at, operation_at, operation, limit)
    return outcome[link]


def check_counts(watch, counted, link):
    kinds = Counter(classify(word, watch.width)[0] for _, word in watch.reads())
    prefix = "link" if link else "data"
    expected = Counter({f"{prefix}_corrected": kinds["single"], f"{prefix}_uncorrectable": kinds["double"]})
    for name in PULSES:
        if counted[name] != expected[name]:
            raise BankModelError(
                f"entry {watch.entry}: {name} counted {counted[name]} times, expected {expected[name]} "
                f"from the reads {watch.reads()}"
            )


def judge_write(watch, result, counted, link, competing):
    """Order of a scrub and one competing write of the same word, checked against the write-back rule."""
    where = f"{'link' if link else 'data'} word {watch.entry}, accesses {watch.events}, scrub {result}"
    reads = watch.reads()
    if len(reads) != 1:
        raise BankModelError(f"{where}: expected the scrub read alone")
    read_cycle, read_word = reads[0]
    kind, data = classify(read_word, watch.width)
    check_counts(watch, counted, link)

    writes = watch.writes()
    matches = [index for index, (_, word) in enumerate(writes) if competing(word)]
    if not matches:
        raise BankModelError(f"{where}: the competing write is missing")
    write_cycle, final = writes[matches[0]]
    writebacks = [access for index, access in enumerate(writes) if index != matches[0]]

    # scrub flags
    if result["corrected"] != (kind == "single") or result["uncorrectable"] != (kind == "double"):
        raise BankModelError(f"{where}: scrub read a {kind} word")

    # write-back rule
    if len(writebacks) > 1:
        raise BankModelError(f"{where}: more than one write-back")
    for cycle, word in writebacks:
        if word != encode(data, watch.width) or cycle < read_cycle:
            raise BankModelError(f"{where}: write-back of the wrong word or before the scrub read")
        if kind == "double":
            raise BankModelError(f"{where}: uncorrectable word written back")
        if read_cycle < write_cycle < cycle:
            raise BankModelError(f"{where}: write-back after a newer write of the word")
    if kind == "single" and not writebacks and write_cycle < read_cycle:
        raise BankModelError(f"{where}: corrected word never written back")

    # scrub_written comes with the result exactly when the write-back was dropped for the newer write
    dropped = kind == "single" and not writebacks and read_cycle < write_cycle
    if result["written"] != int(dropped) or (dropped and result["written_at"] != [result["done_at"]]):
        raise BankModelError(f"{where}: scrub_written at {result['written_at']}, dropped write-back {dropped}")

    # the competing value survives
    if watch.stored() != final or classify(final, watch.width)[0] != "clean":
        raise BankModelError(f"{where}: word left as {watch.stored():#x}, expected {final:#x}")

    if write_cycle < read_cycle:
        return "before the read"
    if writebacks:
        return "after the write-back"
    return "between read and write-back"


def offsets(scrub_read, scrub_writeback, operation_access):
    # scrub_at and operation_at that land the competing access from two cycles before the scrub read
    # to two cycles after the write-back
    base = max(0, operation_access - scrub_read + 2)
    for distance in range(-2, scrub_writeback - scrub_read + 3):
        yield base, base + scrub_read + distance - operation_access


async def calibrate_scrub(bench, link, entry, bit):
    # uncontested scrub of a single flip, gives the read and write-back offsets
    original = int(ram_of(bench.dut, link).memory[entry].value)
    flip(bench, link, entry, (bit,))
    await bench.step()
    watch, result, counted = await watched(bench, link, entry, scrub_at=0)
    check_counts(watch, counted, link)
    reads, writes = watch.reads(), watch.writes()
    if len(reads) != 1 or len(writes) != 1 or watch.stored() != original:
        raise BankModelError(f"uncontested scrub of entry {entry}: accesses {watch.events}")
    if not result["corrected"] or result["uncorrectable"] or result["written"] != 0:
        raise BankModelError(f"uncontested scrub of entry {entry} reported {result}")
    return reads[0][0], writes[0][0]


async def calibrate_operation(bench, link, entry, operation):
    watch, _, _ = await watched(bench, link, entry, operation_at=0, operation=operation)
    if not watch.events:
        raise BankModelError(f"competing operation never touched entry {entry}")
    return watch.events[0][1]


def require_orders(orders, wanted, what):
    missing = [order for order in wanted if order not in orders]
    if missing:
        raise BankModelError(f"{what}: no case landed {', '.join(missing)} (seen {sorted(orders)})")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def scrub_meets_read(dut):
    bench = BankBench(dut, 21)
    await bench.start()
    await bench.append_many([f"read{index % 3}" for index in range(60)])
    await bench.idle(SETTLE_CYCLES)
    entries = iter(sorted(bench.model.owner))

    for link in (0, 1):
        scrub_read, scrub_writeback = await calibrate_scrub(bench, link, next(entries), 3)
        entry = next(entries)
        read_access = await calibrate_operation(
            bench, link, entry, lambda entry=entry: bench.reads.append(bench.expect_contents(entry))
        )

        orders = set()
        for scrub_at, read_at in offsets(scrub_read, scrub_writeback, read_access):
            entry = next(entries)
            original = int(ram_of(dut, link).memory[entry].value)
            flip(bench, link, entry, (bench.rng.randrange(14 if link else 47),))
            await bench.step()

            # the response is corrected whichever access comes first
            watch, result, counted = await watched(
                bench, link, entry, scrub_at, read_at, lambda entry=entry: bench.reads.append(bench.expect_contents(entry))
            )
            where = f"{'link' if link else 'data'} word {entry}, accesses {watch.events}, scrub {result}"
            check_counts(watch, counted, link)
            writes = watch.writes()
            if len(watch.reads()) != 2 or len(writes) != 1 or writes[0][1] != original:
                raise BankModelError(f"{where}: expected two reads and one write-back of {original:#x}")
            if not result["corrected"] or result["uncorrectable"] or result["written"] != 0:
                raise BankModelError(f"{where}: scrub of a single error met by a read")
            if watch.stored() != original:
                raise BankModelError(f"{where}: word left as {watch.stored():#x}")
            late = [cycle for cycle, _ in watch.reads() if cycle > writes[0][0]]
            orders.add("after the write-back" if late else "before the write-back")
        require_orders(orders, ("before the write-back", "after the write-back"), "read")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def scrub_meets_append(dut):
    bench = BankBench(dut, 22)
    await bench.start()
    await bench.append_many(["append"] * 4)
    await bench.idle(SETTLE_CYCLES)

    def append():
        bench.appends.append(("append", bench.rng.getrandbits(RECORD_W), bench.rng.getrandbits(4)))

    for link in (0, 1):
        scrub_read, scrub_writeback = await calibrate_scrub(bench, link, bench.model.free[0], 9 if link else 20)
        append_access = await calibrate_operation(bench, link, bench.model.free[0], append)

        orders = set()
        for scrub_at, append_at in offsets(scrub_read, scrub_writeback, append_access):
            entry = bench.model.free[0]
            flip(bench, link, entry, (bench.rng.randrange(14 if link else 47),))
            await bench.step()
            watch, result, counted = await watched(bench, link, entry, scrub_at, append_at, append)
            if bench.handed_out[-1] != entry:
                raise BankModelError(f"append took entry {bench.handed_out[-1]}, expected {entry}")
            record, link_value = bench.model.contents[entry]
            written = encode(link_value, LINK_CODE_W) if link else encode(record, DATA_CODE_W)
            orders.add(judge_write(watch, result, counted, link, lambda word, written=written: word == written))

            # read back through the port
            bench.reads.append(bench.expect_contents(entry))
            await bench.drain(50)
        require_orders(
            orders, ("before the read", "between read and write-back", "after the write-back"), "append"
        )


async def splice_bench(dut, seed):
    """A bank with 40 two-entry lists to splice, and a function that names the next one with its splice."""
    bench = BankBench(dut, seed)
    await bench.start()
    await bench.append_many([f"splice{index // 2}" for index in range(80)])
    await bench.idle(SETTLE_CYCLES)
    spare = iter(sorted(bench.model.lists))

    def splice_next():
        name = next(spare)
        return name, lambda: bench.splices.append(name)

    return bench, splice_next


def spliced_to(head):
    """A clean link word that names head, as a splice writes it."""

    def spliced(word):
        kind, data = classify(word, LINK_CODE_W)
        return kind == "clean" and unpack_link(data)[0] == head

    return spliced


@cocotb.test(timeout_time=400, timeout_unit="us")
async def scrub_meets_splice(dut):
    bench, splice_next = await splice_bench(dut, 23)

    tail = bench.model.free[-1]
    scrub_read, scrub_writeback = await calibrate_scrub(bench, 1, tail, 4)
    name, splice = splice_next()
    splice_access = await calibrate_operation(bench, 1, bench.model.free[-1], splice)

    orders = set()
    for scrub_at, splice_at in offsets(scrub_read, scrub_writeback, splice_access):
        name, splice = splice_next()
        tail = bench.model.free[-1]
        head = bench.model.lists[name][0]
        flip(bench, 1, tail, (bench.rng.randrange(20),))
        await bench.step()
        watch, result, counted = await watched(bench, 1, tail, scrub_at, splice_at, splice)

        orders.add(judge_write(watch, result, counted, 1, spliced_to(head)))
        bench.reads.append(Expect(tail, next_entry=head))
        await bench.drain(50)
    require_orders(orders, ("before the read", "between read and write-back", "after the write-back"), "splice")

    # the free list still holds every entry once
    await bench.take_everything("splice_walk")


async def quarantine_fresh(bench, name):
    # a new list, then the bank out of service so that a rebuild is allowed
    await bench.append_many([name] * 12)
    await bench.idle(SETTLE_CYCLES)
    bench.strobes.add("admission_quarantine")
    await bench.idle(SETTLE_CYCLES)
    if not bench.read_signal("quarantined"):
        raise BankModelError("admission_quarantine did not quarantine the bank")


def rebuild(bench):
    bench.strobes.add("scrub_rebuild")


def after_rebuild(bench):
    bench.model = FreeListModel()
    bench.handed_out = []
    if bench.read_signal("quarantined") or not bench.read_signal("in_service"):
        raise BankModelError("bank not back in service after the rebuild")
    bench.check_offer()


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def scrub_meets_sweep(dut):
    bench = BankBench(dut, 24)
    await bench.start()

    for link in (0, 1):
        await quarantine_fresh(bench, "calibrate")
        entry = bench.model.lists["calibrate"][-3]
        scrub_read, scrub_writeback = await calibrate_scrub(bench, link, entry, 5)
        sweep_access = await calibrate_operation(bench, link, entry, lambda: rebuild(bench))
        after_rebuild(bench)

        orders = set()
        for scrub_at, rebuild_at in offsets(scrub_read, scrub_writeback, sweep_access):
            await quarantine_fresh(bench, "swept")
            entry = bench.model.lists["swept"][-3]
            original = int(ram_of(dut, link).memory[entry].value)
            flip(bench, link, entry, (bench.rng.randrange(14 if link else 47),))
            await bench.step()
            watch, result, counted = await watched(bench, link, entry, scrub_at, rebuild_at, lambda: rebuild(bench))
            after_rebuild(bench)

            def swept(word, original=original, entry=entry):
                kind, data = classify(word, watch.width)
                if link:
                    return kind == "clean" and unpack_link(data)[0] == entry + 1
                return kind == "clean" and word != original

            orders.add(judge_write(watch, result, counted, link, swept))
            bench.reads.append(Expect(entry, next_entry=entry + 1 if link else None))
            await bench.drain(50)
        require_orders(orders, ("before the read", "between read and write-back"), "relink sweep")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def scrub_double_error(dut):
    bench = BankBench(dut, 25)
    await bench.start()
    await bench.append_many(["double"] * 6)
    await bench.idle(SETTLE_CYCLES)

    for link, entry, bits in ((0, bench.model.lists["double"][1], (3, 33)), (1, bench.model.lists["double"][3], (2, 16))):
        flip(bench, link, entry, bits)
        await bench.step()
        flipped = int(ram_of(dut, link).memory[entry].value)
        watch, result, counted = await watched(bench, link, entry, scrub_at=0)
        where = f"{'link' if link else 'data'} word {entry}, accesses {watch.events}, scrub {result}"
        check_counts(watch, counted, link)
        if len(watch.reads()) != 1 or watch.writes() or watch.stored() != flipped:
            raise BankModelError(f"{where}: double error rewritten")
        if not result["uncorrectable"] or result["corrected"] or result["written"]:
            raise BankModelError(f"{where}: double error reported wrongly")

        # only an uncorrectable link word takes the bank out of service
        if bench.read_signal("quarantined") != link:
            raise BankModelError(f"{where}: quarantined is {bench.read_signal('quarantined')}")
        record, link_value = bench.model.contents[entry]
        if link:
            bench.reads.append(Expect(entry, record=record, link_error=1))
        else:
            bench.reads.append(Expect(entry, link=link_value, record_error=1))
        await bench.drain(50)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def scrub_meets_release(dut):
    bench = BankBench(dut, 26)
    await bench.start()
    await bench.append_many([f"release{index // 3}" for index in range(120)])
    await bench.idle(SETTLE_CYCLES)
    names = iter(sorted(bench.model.lists))

    # the splice writes only the free-list tail, so a scrub of the spliced list's own words keeps its write-back
    tail = bench.model.free[-1]
    scrub_read, scrub_writeback = await calibrate_scrub(bench, 1, tail, 8)
    name = next(names)
    splice_access = await calibrate_operation(bench, 1, tail, lambda name=name: bench.splices.append(name))

    for link in (0, 1):
        for position in (0, -1):
            for scrub_at, splice_at in offsets(scrub_read, scrub_writeback, splice_access):
                name = next(names)
                entry = bench.model.lists[name][position]
                original = int(ram_of(dut, link).memory[entry].value)
                flip(bench, link, entry, (bench.rng.randrange(14 if link else 47),))
                await bench.step()
                watch, result, counted = await watched(
                    bench, link, entry, scrub_at, splice_at, lambda name=name: bench.splices.append(name)
                )
                where = f"{'link' if link else 'data'} word {entry}, accesses {watch.events}, scrub {result}"
                check_counts(watch, counted, link)
                writes = watch.writes()
                if len(watch.reads()) != 1 or len(writes) != 1 or writes[0][1] != original:
                    raise BankModelError(f"{where}: expected the scrub read and its write-back alone")
                if not result["corrected"] or result["uncorrectable"] or result["written"] or watch.stored() != original:
                    raise BankModelError(f"{where}: correction lost in a release")
    await bench.take_everything("release_walk")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def prefetched_link_double_error(dut):
    bench = BankBench(dut, 27)
    await bench.start()
    bench.check_offer()

    # prefetched entry, scrubbed from before to after the append that rewrites it
    orders = set()
    for scrub_at in range(6):
        entry = bench.model.free[0]
        flip(bench, 1, entry, (1, 9))
        await bench.step()
        name = f"prefetched{scrub_at}"

        def append(name=name):
            bench.appends.append((name, bench.rng.getrandbits(RECORD_W), 5))

        watch, result, counted = await watched(bench, 1, entry, scrub_at, 2, append)
        where = f"link word {entry}, accesses {watch.events}, scrub {result}"
        check_counts(watch, counted, 1)
        reads, writes = watch.reads(), watch.writes()
        if bench.handed_out[-1] != entry or len(reads) != 1 or len(writes) != 1:
            raise BankModelError(f"{where}: expected one scrub read and the append alone")
        _, link = bench.model.contents[entry]
        if watch.stored() != encode(link, LINK_CODE_W):
            raise BankModelError(f"{where}: append not kept")
        read_first = reads[0][0] < writes[0][0]
        if result["uncorrectable"] != int(read_first) or result["corrected"] or result["written"]:
            raise BankModelError(f"{where}: scrub reported wrongly")
        if bench.read_signal("quarantined") or not bench.read_signal("in_service"):
            raise BankModelError(f"{where}: bank quarantined for a prefetched entry")
        orders.add("scrub first" if read_first else "append first")
        bench.reads.append(bench.expect_contents(entry))
        await bench.drain(50)
    require_orders(orders, ("scrub first", "append first"), "prefetched link word")

    # same double error in a list entry
    await bench.append_many(["listed"] * 3)
    await bench.idle(SETTLE_CYCLES)
    bench.check_offer()
    entry = bench.model.lists["listed"][1]
    flip(bench, 1, entry, (0, 12))
    await bench.step()
    flipped = int(link_word(dut, entry).value)
    watch, result, counted = await watched(bench, 1, entry, scrub_at=0)
    check_counts(watch, counted, 1)
    if not result["uncorrectable"] or watch.writes() or watch.stored() != flipped:
        raise BankModelError(f"listed link word {entry}: accesses {watch.events}, scrub {result}")
    if not bench.read_signal("quarantined"):
        raise BankModelError(f"listed link word {entry}: bank not quarantined")

    # and in a free entry behind the prefetch
    await bench.reset()
    bench.check_offer()
    entry = bench.model.free[10]
    flip(bench, 1, entry, (3, 7))
    await bench.step()
    flipped = int(link_word(dut, entry).value)
    watch, result, counted = await watched(bench, 1, entry, scrub_at=0)
    check_counts(watch, counted, 1)
    if not result["uncorrectable"] or watch.writes() or watch.stored() != flipped:
        raise BankModelError(f"free link word {entry}: accesses {watch.events}, scrub {result}")
    if not bench.read_signal("quarantined"):
        raise BankModelError(f"free link word {entry}: bank not quarantined")


def flip_both(bench, entry):
    originals = {link: int(ram_of(bench.dut, link).memory[entry].value) for link in (0, 1)}
    flip(bench, 0, entry, (bench.rng.randrange(47),))
    flip(bench, 1, entry, (bench.rng.randrange(20),))
    return originals


def check_writeback_alone(where, watch, result, counted, link, original, reads=1):
    check_counts(watch, counted, link)
    writes = watch.writes()
    if len(watch.reads()) != reads or len(writes) != 1 or writes[0][1] != original:
        raise BankModelError(f"{where}: expected {reads} reads and one write-back of {original:#x}")
    if not result["corrected"] or result["uncorrectable"] or result["written"] or watch.stored() != original:
        raise BankModelError(f"{where}: correction lost")


async def calibrate_both(bench, entry):
    # both scrubs of one entry, uncontested, must be granted together
    originals = flip_both(bench, entry)
    await bench.step()
    outcome = await watched_ports(bench, (0, 1), entry, scrub_at=0)
    for link, (watch, result, counted) in outcome.items():
        where = f"{SCRUB_PORTS[link]} word {entry}, accesses {watch.events}, scrub {result}"
        check_writeback_alone(where, watch, result, counted, link, originals[link])
    accepted = [outcome[link][1]["accepted_at"] for link in (0, 1)]
    if len(accepted[0]) != 1 or accepted[0] != accepted[1]:
        raise BankModelError(f"idle bank granted the data and link scrubs of entry {entry} at {accepted}")
    read_cycle = outcome[0][0].reads()[0][0]
    writeback_cycle = max(outcome[link][0].writes()[0][0] for link in (0, 1))
    return read_cycle, writeback_cycle


def check_meetings(dut, kind):
    if int(getattr(dut.u_bank.u_checker, f"{kind}_meetings").value) == 0:
        raise BankModelError(f"no scrub correction met a {kind}")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def both_scrubs_meet_read(dut):
    bench = BankBench(dut, 28)
    await bench.start()
    await bench.append_many([f"read{index % 3}" for index in range(60)])
    await bench.idle(SETTLE_CYCLES)
    entries = iter(sorted(bench.model.owner))

    def read(entry):
        return lambda: bench.reads.append(bench.expect_contents(entry))

    scrub_read, scrub_writeback = await calibrate_both(bench, next(entries))
    entry = next(entries)
    read_access = await calibrate_operation(bench, 0, entry, read(entry))

    orders = {0: set(), 1: set()}
    for scrub_at, read_at in offsets(scrub_read, scrub_writeback, read_access):
        entry = next(entries)
        originals = flip_both(bench, entry)
        await bench.step()
        outcome = await watched_ports(bench, (0, 1), entry, scrub_at, read_at, read(entry))
        for link, (watch, result, counted) in outcome.items():
            where = f"{SCRUB_PORTS[link]} word {entry}, accesses {watch.events}, scrub {result}"
            check_writeback_alone(where, watch, result, counted, link, originals[link], reads=2)
            late = [cycle for cycle, _ in watch.reads() if cycle > watch.writes()[0][0]]
            orders[link].add("after the write-back" if late else "before the write-back")
    for link in (0, 1):
        require_orders(orders[link], ("before the write-back", "after the write-back"), f"{SCRUB_PORTS[link]} read")
    check_meetings(dut, "read")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def both_scrubs_meet_append(dut):
    bench = BankBench(dut, 29)
    await bench.start()
    await bench.append_many(["append"] * 4)
    await bench.idle(SETTLE_CYCLES)

    def append():
        bench.appends.append(("append", bench.rng.getrandbits(RECORD_W), bench.rng.getrandbits(4)))

    scrub_read, scrub_writeback = await calibrate_both(bench, bench.model.free[0])
    append_access = await calibrate_operation(bench, 0, bench.model.free[0], append)

    orders = {0: set(), 1: set()}
    for scrub_at, append_at in offsets(scrub_read, scrub_writeback, append_access):
        entry = bench.model.free[0]
        flip_both(bench, entry)
        await bench.step()
        outcome = await watched_ports(bench, (0, 1), entry, scrub_at, append_at, append)
        if bench.handed_out[-1] != entry:
            raise BankModelError(f"append took entry {bench.handed_out[-1]}, expected {entry}")
        record, link_value = bench.model.contents[entry]
        for link, (watch, result, counted) in outcome.items():
            written = encode(link_value, LINK_CODE_W) if link else encode(record, DATA_CODE_W)
            orders[link].add(judge_write(watch, result, counted, link, lambda word, written=written: word == written))
        bench.reads.append(bench.expect_contents(entry))
        await bench.drain(50)
    for link in (0, 1):
        require_orders(
            orders[link],
            ("before the read", "between read and write-back", "after the write-back"),
            f"{SCRUB_PORTS[link]} append",
        )
    check_meetings(dut, "append")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def both_scrubs_meet_splice(dut):
    bench, splice_next = await splice_bench(dut, 30)

    scrub_read, scrub_writeback = await calibrate_both(bench, bench.model.free[-1])
    _, splice = splice_next()
    splice_access = await calibrate_operation(bench, 1, bench.model.free[-1], splice)

    # the splice writes the link word of the free-list tail and leaves its data word alone
    orders = set()
    for scrub_at, splice_at in offsets(scrub_read, scrub_writeback, splice_access):
        name, splice = splice_next()
        tail = bench.model.free[-1]
        head = bench.model.lists[name][0]
        originals = flip_both(bench, tail)
        await bench.step()
        outcome = await watched_ports(bench, (0, 1), tail, scrub_at, splice_at, splice)

        orders.add(judge_write(*outcome[1], 1, spliced_to(head)))
        watch, result, counted = outcome[0]
        where = f"data word {tail}, accesses {watch.events}, scrub {result}"
        check_writeback_alone(where, watch, result, counted, 0, originals[0])
        bench.reads.append(Expect(tail, next_entry=head))
        await bench.drain(50)
    require_orders(orders, ("before the read", "between read and write-back", "after the write-back"), "splice")
    check_meetings(dut, "splice")
    await bench.take_everything("splice_walk")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def both_scrubs_meet_release(dut):
    bench = BankBench(dut, 31)
    await bench.start()
    await bench.append_many([f"release{index // 3}" for index in range(90)])
    await bench.idle(SETTLE_CYCLES)
    names = iter(sorted(bench.model.lists))

    scrub_read, scrub_writeback = await calibrate_both(bench, bench.model.lists[next(names)][0])
    name = next(names)
    splice_access = await calibrate_operation(bench, 1, bench.model.free[-1], lambda: bench.splices.append(name))

    # a splice moves the list without writing its words, so both write-backs go ahead
    for position in (0, -1):
        for scrub_at, splice_at in offsets(scrub_read, scrub_writeback, splice_access):
            name = next(names)
            entry = bench.model.lists[name][position]
            originals = flip_both(bench, entry)
            await bench.step()
            outcome = await watched_ports(
                bench, (0, 1), entry, scrub_at, splice_at, lambda name=name: bench.splices.append(name)
            )
            for link, (watch, result, counted) in outcome.items():
                where = f"{SCRUB_PORTS[link]} word {entry}, accesses {watch.events}, scrub {result}"
                check_writeback_alone(where, watch, result, counted, link, originals[link])
    check_meetings(dut, "release")
    await bench.take_everything("release_walk")


def free_list_register(dut, name):
    return getattr(dut.u_bank.u_free_list, f"u_free_{name}").stored


@cocotb.test(timeout_time=400, timeout_unit="us")
async def free_list_upsets_in_sweep(dut):
    bench = BankBench(dut, 23)
    await bench.start()
    before = Counter(bench.pulses)

    # Upset the registers in the first cycle of the sweep after a reset. The sweep loads them only in
    # its last cycle, so the double errors are read for about 1,024 cycles but count once each.
    bench.deposits = [
        (free_list_register(dut, "head"), (0, 3)),
        (free_list_register(dut, "tail"), (2, 7)),
        (free_list_register(dut, "count"), (4,)),
    ]
    await bench.reset()
    counted = {name: bench.pulses[name] - before[name] for name in ("state_corrected", "state_uncorrectable")}
    if counted != {"state_corrected": 1, "state_uncorrectable": 2}:
        raise BankModelError(f"free-list upsets in the sweep counted as {counted}, expected 1 corrected and 2")

    # the sweep rewrote them, and the bank starts clean
    if bench.read_signal("quarantined") or not bench.read_signal("in_service"):
        raise BankModelError("bank not in service after a sweep that met free-list upsets")
    bench.check_offer()
    await bench.take_everything("after")
    if bench.handed_out != list(range(BANK_DEPTH)):
        raise BankModelError("free list not walked as 0..1023 after the sweep")
