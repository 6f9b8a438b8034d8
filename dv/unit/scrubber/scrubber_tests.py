from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from scrubber_model import (
    BANKS,
    DEPTH,
    EVERY_CODEWORD,
    PHASES,
    SLOTS,
    ScrubError,
    Timebase,
    Walker,
    list_select,
    random_slot,
    seeded,
)

CLOCK_NS = 4
BANK_DONE = 3
INDEX_PRESENT = 2
INDEX_WRITE = 3
SWEEP_CYCLES = 40
REBUILD_LIMIT = 200
QUARANTINE_LIMIT = 8
WIDE_LATENCY = 400
COUNTS_SELECT = 1 << 1
DROP_SELECT = 1
NEUTRAL_FREE = DEPTH - 2
FREE_W = 11
AUDIT_INPUTS = (
    "usage",
    "shared",
    "take",
    "take_column",
    "take_bank",
    "take_slot",
    "release_clear",
    "release_slot",
    "release_lost",
    "release_list_count",
    "splice_count",
    "held_count",
    "held_return",
    "return_valid",
    "return_group",
    "return_amount",
)


# scrub ports of a bank by their link flag
SCRUB_PORTS = ("data", "link")


def bit(value, index):
    return (value >> index) & 1


class BankPort:
    def __init__(self, bank, rng):
        self.bank = bank
        self.rng = rng
        self.idle = (1.0, 1.0)
        self.data = Walker(f"bank {bank} data walker", DEPTH)
        self.link = Walker(f"bank {bank} link walker", DEPTH)
        self.errors = {}
        self.pending = deque()
        self.quarantined = False
        self.sweep_left = 0
        self.rebuilds = []
        self.quarantine_requests = []
        self.expected_quarantine = None
        self.raise_quarantine = False
        self.noted = None
        self.released_at = None
        self.held_then = 0
        self.granted = (False, False)

    def offer(self):
        self.granted = tuple(self.rng.random() < probability for probability in self.idle)

    def quarantine(self, cycle, timebase):
        if not self.quarantined:
            self.quarantined = True
            self.noted = (cycle, timebase.write, timebase.expiry)
            self.released_at = None


class IndexPort:
    def __init__(self, rng):
        self.rng = rng
        self.idle = 1.0
        self.walker = Walker("index walker", SLOTS)
        self.corrected = {}
        self.uncorrectable = {}
        self.presents = deque()
        self.writes = deque()
        self.written = []
        self.zeroed = []


class ScrubberBench:
    def __init__(self, dut, seed, latency=6, interval=0, steady=False):
        self.dut = dut
        self.rng = seeded(seed)
        self.timebase = Timebase(latency, steady)
        self.interval = interval
        self.cycle = 0
        self.banks = [BankPort(bank, self.rng) for bank in range(BANKS)]
        self.index = IndexPort(self.rng)
        self.ready = False
        self.ready_delay = 20

        # crossings that release holds, and the cycles of their returns
        self.held = 0
        self.returning = False
        self.return_cycles = []
        self.reloads = []
        self.free = [NEUTRAL_FREE] * BANKS

    async def start(self):
        # reset from time zero, because some bound checkers watch before the first reset
        self.dut.rst_n.value = 0
        Clock(self.dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
        await self.reset()

    async def reset(self, cycles=4):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.ready = False
        dut.ready.value = 0
        dut.scrub_interval.value = self.interval
        for name in AUDIT_INPUTS:
            getattr(dut, name).value = 0
        dut.prefetch_count.value = sum(2 << (2 * bank) for bank in range(BANKS))
        for name in ("index_read_grant", "index_read_valid", "index_read_data", "index_read_uncorrectable",
                     "index_read_corrected", "quarantined", "sweeping"):
            getattr(dut, name).value = 0
        for port_name in SCRUB_PORTS:
            for name in ("ready", "done", "corrected", "uncorrectable", "written"):
                getattr(dut, f"scrub_{port_name}_{name}").value = 0
        self.free = [NEUTRAL_FREE] * BANKS
        dut.free_count.value = sum(NEUTRAL_FREE << (FREE_W * bank) for bank in range(BANKS))
        self.timebase = Timebase(self.timebase.latency, self.timebase.steady)
        self.held = 0
        self.returning = False
        self.drive_timebase()
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

        # the blocks behind the scrubber start afresh as well
        self.banks = [BankPort(bank, self.rng) for bank in range(BANKS)]
        index_idle = self.index.idle
        self.index = IndexPort(self.rng)
        self.index.idle = index_idle
        self.ready_at = self.cycle + self.ready_delay

    def drive_held(self):
        """Drives the held count and a return pulse, which takes one off the count from the next cycle."""
        dut = self.dut
        dut.held_count.value = self.held
        dut.free_count.value = sum(free << (FREE_W * bank) for bank, free in enumerate(self.free))
        dut.held_return.value = int(self.returning)
        if self.returning:
            self.return_cycles.append(self.cycle)

        # a noted crossing counts as released in this cycle, with the crossings held now still to return
        for port in self.banks:
            if port.noted and port.released_at is None:
                _, noted, expiry_then = port.noted
                if self.timebase.passed(noted, expiry_then):
                    port.released_at = self.cycle
                    port.held_then = self.held - int(self.returning)
        if self.returning:
            self.held -= 1
            self.returning = False

    async def return_held(self):
        if not self.held:
            raise ScrubError("return of a held crossing with none held")
        self.returning = True
        await self.step()

    def drive_timebase(self):
        dut = self.dut
        timebase = self.timebase
        dut.phase.value = timebase.phase
        dut.boundary.value = int(timebase.phase == 0)
        dut.settle.value = int(timebase.phase == 5)
        dut.write_ptr.value = timebase.write
        dut.trigger_ptr.value = timebase.trigger
        dut.expiry_ptr.value = timebase.expiry

    def signal(self, name):
        return int(getattr(self.dut, name).value)

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        self.timebase.advance()
        self.drive_timebase()
        self.ready = self.cycle >= self.ready_at
        dut.ready.value = int(self.ready)
        self.drive_held()

        # bank results and state, per scrub port
        done, corrected, uncorrectable, written = ([0, 0] for _ in range(4))
        quarantined = sweeping = 0
        for port in self.banks:
            if port.raise_quarantine:
                port.raise_quarantine = False
                port.quarantine(self.cycle, self.timebase)
            if port.sweep_left:
                port.sweep_left -= 1
                if not port.sweep_left:
                    port.quarantined = False
                    port.noted = None
            while port.pending and port.pending[0][0] < self.cycle:
                raise ScrubError(f"bank {port.bank}: result missed")
            while port.pending and port.pending[0][0] == self.cycle:
                _, link, entry = port.pending.popleft()
                kind = port.errors.pop((link, entry), None)
                done[link] |= 1 << port.bank
                corrected[link] |= int(kind == "single") << port.bank
                uncorrectable[link] |= int(kind == "double") << port.bank
                written[link] |= int(kind == "single") << port.bank
            quarantined |= int(port.quarantined) << port.bank
            sweeping |= int(port.sweep_left > 0) << port.bank
        for link, port_name in enumerate(SCRUB_PORTS):
            getattr(dut, f"scrub_{port_name}_done").value = done[link]
            getattr(dut, f"scrub_{port_name}_corrected").value = corrected[link]
            getattr(dut, f"scrub_{port_name}_uncorrectable").value = uncorrectable[link]
            getattr(dut, f"scrub_{port_name}_written").value = written[link]
        dut.quarantined.value = quarantined
        dut.sweeping.value = sweeping
        dut.prefetch_count.value = sum((0 if port.quarantined else 2) << (2 * port.bank) for port in self.banks)

        # index presentation two cycles after the grant
        index = self.index
        dut.index_read_valid.value = 0
        if index.presents and index.presents[0][0] == self.cycle:
            _, slot, data, corrected_mask, uncorrectable_mask = index.presents.popleft()
            dut.index_read_valid.value = 1
            dut.index_read_data.value = data
            dut.index_read_corrected.value = corrected_mask
            dut.index_read_uncorrectable.value = uncorrectable_mask
            self.expect_index_result(slot, data, corrected_mask, uncorrectable_mask)

        # grants follow the requests of this cycle
        await Timer(1, unit="ns")
        ready_mask = [0, 0]
        for port in self.banks:
            port.offer()
            for link, port_name in enumerate(SCRUB_PORTS):
                if bit(self.signal(f"scrub_{port_name}_valid"), port.bank):
                    if port.granted[link] and not port.sweep_left and self.ready:
                        ready_mask[link] |= 1 << port.bank
        for link, port_name in enumerate(SCRUB_PORTS):
            getattr(dut, f"scrub_{port_name}_ready").value = ready_mask[link]
        index_grant = int(self.ready and self.signal("index_read_request") and self.rng.random() < index.idle)
        dut.index_read_grant.value = index_grant

        await ReadOnly()
        self.sample(ready_mask, index_grant)

    def sample(self, ready_mask, index_grant):
        dut = self.dut
        valid = [self.signal(f"scrub_{port_name}_valid") for port_name in SCRUB_PORTS]
        entries = [int(getattr(dut, f"scrub_{port_name}_entry").value) for port_name in SCRUB_PORTS]
        rebuild = self.signal("scrub_rebuild")
        quarantine = self.signal("scrub_quarantine")
        if self.signal("reload_valid"):
            self.reloads.append((self.cycle, self.signal("reload_column"), self.signal("reload_value")))
        if not self.ready and (rebuild or quarantine or self.signal("index_write_request")):
            raise ScrubError(f"cycle {self.cycle}: rebuild, quarantine or index write while ready is low")

        for port in self.banks:
            for link in (0, 1):
                if bit(valid[link], port.bank) and bit(ready_mask[link], port.bank):
                    entry = (entries[link] >> (10 * port.bank)) & (DEPTH - 1)
                    walker = port.link if link else port.data
                    self.check_rate(walker, self.cycle)
                    walker.step(self.cycle, entry)
                    port.pending.append((self.cycle + BANK_DONE, link, entry))
            if bit(quarantine, port.bank):
                port.quarantine_requests.append(self.cycle)
                port.raise_quarantine = True
            if bit(rebuild, port.bank):
                self.check_rebuild(port)

        index = self.index
        if index_grant:
            slot = self.signal("index_read_slot")
            self.check_rate(index.walker, self.cycle)
            index.walker.step(self.cycle, slot)
            data = random_slot(self.rng)
            corrected_mask = index.corrected.pop(slot, 0)
            uncorrectable_mask = index.uncorrectable.pop(slot, 0)
            index.presents.append((self.cycle + INDEX_PRESENT, slot, data, corrected_mask, uncorrectable_mask))

        write_request = self.signal("index_write_request")
        due = index.writes[0] if index.writes and index.writes[0][0] == self.cycle else None
        if index.writes and index.writes[0][0] < self.cycle:
            raise ScrubError(f"index write-back of slot {index.writes[0][1]} missing in cycle {index.writes[0][0]}")
        if write_request and not due:
            raise ScrubError(f"cycle {self.cycle}: index write of slot {self.signal('index_write_slot')} not expected")
        if due and not write_request:
            raise ScrubError(f"cycle {self.cycle}: index write-back of slot {due[1]} missing")
        if due:
            index.writes.popleft()
            seen = (self.signal("index_write_slot"), self.signal("index_write_select"), int(dut.index_write_data.value))
            if seen != due[1:]:
                raise ScrubError(f"cycle {self.cycle}: index write {seen[:2]}, expected {due[1:3]}, data equal {seen[2] == due[3]}")
            index.written.append(due[1])

    def expect_index_result(self, slot, data, corrected_mask, uncorrectable_mask):
        # called in the presentation cycle, whose pointers decide whether the slot holds a crossing
        index = self.index
        write_cycle = self.cycle + INDEX_WRITE - INDEX_PRESENT
        if not self.timebase.holds(slot):
            index.writes.append((write_cycle, slot, EVERY_CODEWORD, 0))
            index.zeroed.append(slot)
            return
        select = corrected_mask & ~uncorrectable_mask
        if select:
            index.writes.append((write_cycle, slot, select, data))
        for bank in range(BANKS):
            if uncorrectable_mask & list_select(bank):
                self.banks[bank].expected_quarantine = self.cycle

    def check_rate(self, walker, cycle):
        if walker.steps and cycle - walker.steps[-1] < self.interval:
            raise ScrubError(
                f"{walker.name}: steps in cycles {walker.steps[-1]} and {cycle} with scrub_interval {self.interval}"
            )

    def check_rebuild(self, port):
        where = f"cycle {self.cycle}: scrub_rebuild of bank {port.bank}"
        if not port.quarantined or port.sweep_left:
            raise ScrubError(f"{where} while the bank is {'sweeping' if port.sweep_left else 'in service'}")
        _, noted_write, expiry_then = port.noted
        if not self.timebase.passed(noted_write, expiry_then):
            raise ScrubError(
                f"{where} with expiry at {self.timebase.expiry}, before it passed crossing {noted_write}"
            )
        returned = sum(1 for cycle in self.return_cycles if port.released_at <= cycle < self.cycle)
        if returned < port.held_then:
            raise ScrubError(
                f"{where}: {returned} of the {port.held_then} crossings held when crossing {noted_write} was "
                "released have been returned"
            )
        port.rebuilds.append(self.cycle)
        port.sweep_left = SWEEP_CYCLES

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        raise ScrubError(f"{what} not seen within {limit} cycles")


def check_no_quarantine(bench):
    for port in bench.banks:
        if port.quarantine_requests or port.rebuilds:
            raise ScrubError(
                f"bank {port.bank}: quarantine requests {port.quarantine_requests}, rebuilds {port.rebuilds} "
                "without any fault"
            )


def check_passes(walkers, passes):
    short = [f"{walker.name} {walker.passes}" for walker in walkers if walker.passes < passes]
    if short:
        raise ScrubError(f"fewer than {passes} passes: {', '.join(short)}")


def all_walkers(bench):
    return [walker for port in bench.banks for walker in (port.data, port.link)] + [bench.index.walker]


def design_passes(dut):
    counters = []
    for bank in range(BANKS):
        unit = dut.u_scrubber.g_bank[bank]
        counters += [unit.u_data_walker.passes, unit.u_link_walker.passes]
    return [int(counter.value) for counter in counters + [dut.u_scrubber.u_index_walker.u_walker.passes]]


@cocotb.test(timeout_time=400, timeout_unit="us")
async def walk_every_entry(dut):
    bench = ScrubberBench(dut, 31)
    await bench.start()
    await bench.run(2 * DEPTH + 400)
    check_passes(all_walkers(bench), 2)
    check_no_quarantine(bench)

    # an idle bank serves both walkers in every cycle, so each pass takes 1,024 cycles
    for port in bench.banks:
        for walker in (port.data, port.link):
            if walker.steps[2 * DEPTH - 1] - walker.steps[0] > 2 * DEPTH:
                raise ScrubError(f"{walker.name}: two passes took {walker.steps[2 * DEPTH - 1] - walker.steps[0]} cycles")
        if port.data.steps[: 2 * DEPTH] != port.link.steps[: 2 * DEPTH]:
            raise ScrubError(f"bank {port.bank}: data and link walkers not stepped in the same cycles")

    # the pass counters of the design count the same passes
    await bench.step()
    model = [walker.passes for walker in all_walkers(bench)]
    if design_passes(dut) != model:
        raise ScrubError(f"pass counters {design_passes(dut)}, expected {model}")


@cocotb.test(timeout_time=800, timeout_unit="us")
async def walk_granted_slots_only(dut):
    bench = ScrubberBench(dut, 32)
    await bench.start()
    for port in bench.banks:
        port.idle = (0.3, 0.5)
    bench.index.idle = 0.25
    await bench.run(9000)
    check_passes(all_walkers(bench), 1)
    check_no_quarantine(bench)


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def interval_spacing(dut):
    bench = ScrubberBench(dut, 33)
    await bench.start()
    for interval in (1, 2, 3, 7, 40, 255):
        bench.interval = interval
        await bench.reset()
        await bench.run(bench.ready_delay + 60 * max(interval, 2))
        for walker in all_walkers(bench):
            gaps = [later - earlier for earlier, later in zip(walker.steps, walker.steps[1:])]
            if len(gaps) < 20:
                raise ScrubError(f"{walker.name}: {len(walker.steps)} steps at scrub_interval {interval}")
            # every slot is idle, so the walker is held back by the interval alone
            if sum(gaps) / len(gaps) > 2 * max(interval, 2) + 2:
                raise ScrubError(f"{walker.name}: mean step gap {sum(gaps) / len(gaps):.1f} at interval {interval}")
    check_no_quarantine(bench)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def index_write_back(dut):
    # most slots hold a crossing, and the rest are written back as zeros
    bench = ScrubberBench(dut, 34, latency=WIDE_LATENCY, steady=True)
    await bench.start()
    rng = bench.rng
    corrected_slots = set()
    for slot in range(SLOTS):
        corrected = rng.getrandbits(6) if rng.random() < 0.5 else 0
        # uncorrectable only in the counts and drop mask, so no bank is quarantined
        uncorrectable = rng.getrandbits(2) if rng.random() < 0.3 else 0
        bench.index.corrected[slot] = corrected
        bench.index.uncorrectable[slot] = uncorrectable
        if corrected & ~uncorrectable:
            corrected_slots.add(slot)
    await bench.run_until(lambda: bench.index.walker.passes >= 1, 4 * SLOTS, "one index pass")
    await bench.run(8)
    zeroed = set(bench.index.zeroed)
    expected = corrected_slots | zeroed
    if set(bench.index.written) != expected:
        raise ScrubError(f"index write-backs of slots {sorted(set(bench.index.written) ^ expected)} wrong")
    live_written = len(corrected_slots - zeroed)
    if not zeroed or live_written < SLOTS // 4:
        raise ScrubError(f"{len(zeroed)} unused slots and {live_written} corrected slots with a crossing walked")
    check_no_quarantine(bench)


async def slot_holding_crossing(bench, ahead):
    """Waits until the slot ``ahead`` steps past the index walker holds a crossing, with the expiry pointer held."""
    bench.timebase.hold_expiry = True
    index = bench.index
    await bench.run_until(lambda: bench.timebase.holds((index.walker.next + ahead) % SLOTS), 4 * SLOTS,
                          f"a slot {ahead} steps ahead of the index walker that holds a crossing")
    return (index.walker.next + ahead) % SLOTS


async def quarantine_by_index(bench, bank, slot):
    bench.index.uncorrectable[slot] = list_select(bank) | (bench.index.uncorrectable.get(slot, 0))
    port = bench.banks[bank]
    await bench.run_until(lambda: port.quarantine_requests, 4 * SLOTS, f"scrub_quarantine of bank {bank}")
    delay = port.quarantine_requests[0] - port.expected_quarantine
    if not 0 <= delay <= QUARANTINE_LIMIT:
        raise ScrubError(f"scrub_quarantine of bank {bank} {delay} cycles after the slot was presented")


async def wait_rebuild(bench, port, hold):
    # hold the expiry pointer, see that nothing happens, then let it pass the noted crossing
    bench.timebase.hold_expiry = True
    await bench.run(hold)
    if port.rebuilds:
        raise ScrubError(f"bank {port.bank} rebuilt while the expiry pointer was held")
    bench.timebase.hold_expiry = False
    _, noted, expiry_then = port.noted
    await bench.run_until(
        lambda: bench.timebase.passed(noted, expiry_then), 64 * 8 * 2, f"expiry past crossing {noted}"
    )
    passed_at = bench.cycle
    await bench.run_until(lambda: port.rebuilds, REBUILD_LIMIT, f"scrub_rebuild of bank {port.bank}")
    return port.rebuilds[0] - passed_at


@cocotb.test(timeout_time=600, timeout_unit="us")
async def list_error_quarantines_and_rebuilds(dut):
    bench = ScrubberBench(dut, 35)
    await bench.start()
    await bench.run(200)
    slot = await slot_holding_crossing(bench, 20)
    await quarantine_by_index(bench, 2, slot)
    await bench.run(4)
    others = [port.bank for port in bench.banks if port.quarantine_requests and port.bank != 2]
    if others or not bench.banks[2].quarantined:
        raise ScrubError(f"list error of bank 2 quarantined banks {others} and bank 2 {bench.banks[2].quarantined}")
    await wait_rebuild(bench, bench.banks[2], 600)

    # back in service after the sweep, and walked again
    await bench.run(SWEEP_CYCLES + 2 * 2 * DEPTH + 200)
    if bench.banks[2].quarantined or len(bench.banks[2].rebuilds) != 1:
        raise ScrubError(f"bank 2 rebuilds {bench.banks[2].rebuilds}")
    check_passes([bench.banks[2].data, bench.banks[2].link], 2)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def rebuild_one_bank(dut):
    bench = ScrubberBench(dut, 36)
    await bench.start()
    await bench.run(300)
    bench.timebase.hold_expiry = True
    port = bench.banks[1]
    port.raise_quarantine = True
    await bench.step()
    await wait_rebuild(bench, port, 800)
    await bench.run(SWEEP_CYCLES + 100)
    if port.quarantined or len(port.rebuilds) != 1:
        raise ScrubError(f"bank 1 rebuilds {port.rebuilds}, quarantined {port.quarantined}")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def rebuild_two_banks(dut):
    bench = ScrubberBench(dut, 37)
    await bench.start()
    await bench.run(300)
    bench.timebase.hold_expiry = True

    # two banks at once, and a third some crossings later with its own noted pointer
    for bank in (0, 3):
        bench.banks[bank].raise_quarantine = True
    await bench.run(5 * 8)
    bench.banks[2].raise_quarantine = True
    await bench.step()
    await bench.run(500)
    bench.timebase.hold_expiry = False
    await bench.run_until(
        lambda: all(bench.banks[bank].rebuilds for bank in (0, 2, 3)), 64 * 8 * 2, "rebuild of banks 0, 2 and 3"
    )
    await bench.run(SWEEP_CYCLES + 100)
    for port in bench.banks:
        if len(port.rebuilds) != (0 if port.bank == 1 else 1) or port.quarantined:
            raise ScrubError(f"bank {port.bank} rebuilds {port.rebuilds}, quarantined {port.quarantined}")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def second_fault_while_waiting(dut):
    bench = ScrubberBench(dut, 38)
    await bench.start()
    await bench.run(300)
    bench.timebase.hold_expiry = True
    port = bench.banks[1]
    port.raise_quarantine = True
    await bench.run(3 * 8)
    noted = port.noted

    # an uncorrectable list word of the waiting bank changes nothing, whether it is requested again or not
    slot = await slot_holding_crossing(bench, 5)
    bench.index.uncorrectable[slot] = list_select(1)
    await bench.run_until(lambda: slot not in bench.index.uncorrectable, 4 * SLOTS, f"index walk over slot {slot}")
    await bench.run(QUARANTINE_LIMIT)
    if port.noted != noted:
        raise ScrubError("bank model lost its quarantine start")
    await wait_rebuild(bench, port, 400)
    await bench.run(SWEEP_CYCLES + 100)
    if len(port.rebuilds) != 1 or port.quarantined:
        raise ScrubError(f"bank 1 rebuilds {port.rebuilds}, quarantined {port.quarantined}")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def reset_during_wait(dut):
    bench = ScrubberBench(dut, 39)
    await bench.start()
    await bench.run(300)
    bench.timebase.hold_expiry = True
    bench.banks[2].raise_quarantine = True
    await bench.run(400)

    # after the reset the bank is in service again, so no rebuild may follow
    await bench.reset()
    await bench.run(2000)
    check_no_quarantine(bench)
    for walker in (bench.banks[2].data, bench.banks[2].link, bench.index.walker):
        if len(walker.steps) < 100:
            raise ScrubError(f"{walker.name} took {len(walker.steps)} steps after the reset")

    # and a new quarantine is handled from scratch
    bench.timebase.hold_expiry = True
    port = bench.banks[2]
    port.raise_quarantine = True
    await bench.step()
    await wait_rebuild(bench, port, 300)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def unused_slot_zeroed(dut):
    bench = ScrubberBench(dut, 40)
    await bench.start()
    await bench.run(200)

    # a bad list codeword of bank 1 and bad column counts in a slot well ahead of the write pointer
    index = bench.index
    index.zeroed.clear()
    index.written.clear()
    slot = (index.walker.next + 20) % SLOTS
    if bench.timebase.holds(slot):
        raise ScrubError(f"slot {slot} holds a crossing")
    index.uncorrectable[slot] = list_select(1) | COUNTS_SELECT
    index.corrected[slot] = DROP_SELECT
    await bench.run_until(lambda: slot in index.written, 4 * SLOTS, f"write-back of slot {slot}")
    if slot not in index.zeroed:
        raise ScrubError(f"slot {slot} held a crossing when it was presented")
    await bench.run(QUARANTINE_LIMIT + 4)
    check_no_quarantine(bench)


async def grant_in_phase(bench, slot, phase):
    """Grants the index walker ``slot`` in ``phase`` of the crossing before the write pointer reaches the slot."""
    index = bench.index
    timebase = bench.timebase
    await bench.run_until(lambda: index.walker.next == slot, 4 * SLOTS, f"index walker at slot {slot}")
    index.idle = 0.0

    # the grant is drawn after the timebase steps, so stop one phase early
    await bench.run_until(lambda: timebase.write == (slot - 1) % SLOTS and timebase.phase == (phase - 1) % PHASES,
                          (SLOTS + 1) * PHASES, f"phase {phase} before crossing {slot}")
    index.idle = 1.0
    await bench.step()
    if not index.walker.steps or index.walker.steps[-1] != bench.cycle or index.walker.next != (slot + 1) % SLOTS:
        raise ScrubError(f"slot {slot} not granted in phase {phase}")


@cocotb.test(timeout_time=800, timeout_unit="us")
async def unused_slot_at_boundary(dut):
    bench = ScrubberBench(dut, 41)
    await bench.start()
    await bench.run(200)
    index = bench.index
    index.zeroed.clear()
    index.written.clear()

    # presented in phase 7 the slot is still ahead of the write pointer, presented in phase 0 it is the write pointer
    early = (bench.timebase.write + 80) % SLOTS
    late = (early + 40) % SLOTS
    index.uncorrectable[early] = list_select(1)
    index.uncorrectable[late] = list_select(3)
    await grant_in_phase(bench, early, PHASES - 3)
    await grant_in_phase(bench, late, PHASES - 2)
    index.idle = 1.0
    await bench.run(QUARANTINE_LIMIT + 4)

    if early not in index.zeroed or early not in index.written:
        raise ScrubError(f"slot {early}, presented ahead of the write pointer, was not written back as zeros")
    if late in index.zeroed or late in index.written:
        raise ScrubError(f"slot {late}, presented as the write pointer, was written back")
    if bench.banks[1].quarantine_requests:
        raise ScrubError(f"bank 1 quarantined for slot {early} in cycles {bench.banks[1].quarantine_requests}")
    port = bench.banks[3]
    if not port.quarantine_requests:
        raise ScrubError(f"bank 3 not quarantined for slot {late}")
    delay = port.quarantine_requests[0] - port.expected_quarantine
    if not 0 <= delay <= QUARANTINE_LIMIT:
        raise ScrubError(f"scrub_quarantine of bank 3 {delay} cycles after slot {late} was presented")


USAGE_W = 13
AUDIT_TAIL = 40
AUDIT_COLUMN = 3
AUDIT_USAGE = 5
AUDIT_BANK = 1
AUDIT_FREE = DEPTH - 24
HOLD_CYCLES = 10
LOST_SLOT = 100


async def audit_pass(bench, passes):
    await bench.run_until(lambda: bench.index.walker.passes >= passes, 4 * SLOTS, f"index pass {passes}")


def check_audit_quiet(bench, where):
    if bench.reloads or bench.banks[AUDIT_BANK].quarantine_requests:
        raise ScrubError(
            f"{where}: reloads {bench.reloads}, quarantine of bank {AUDIT_BANK} in cycles "
            f"{bench.banks[AUDIT_BANK].quarantine_requests}"
        )


@cocotb.test(timeout_time=800, timeout_unit="us")
async def untrusted_pass_with_hold(dut):
    """Column 3 counts five records that no slot holds, as after a release with uncorrectable column counts.

    The first pass reads those column counts uncorrectable and is not trusted for that. Then bank 1 misses 24
    free entries. A pass with a crossing held from its first slot, and one with a hold and its return in the
    middle, must reload no column and check no free count. The next pass without a hold must reload column 3
    with zero and quarantine bank 1, which shows that the difference is seen.
    """
    bench = ScrubberBench(dut, 43, latency=WIDE_LATENCY, steady=True)
    await bench.start()
    bench.index.uncorrectable[LOST_SLOT] = COUNTS_SELECT
    dut.usage.value = AUDIT_USAGE << (USAGE_W * AUDIT_COLUMN)
    await audit_pass(bench, 1)
    bench.held = 1
    await bench.run(AUDIT_TAIL)
    check_audit_quiet(bench, "pass that read uncorrectable column counts")

    # held from the read of slot 0, returned before the compares
    bench.free[AUDIT_BANK] = AUDIT_FREE
    await audit_pass(bench, 2)
    await bench.return_held()
    await bench.run(AUDIT_TAIL)
    check_audit_quiet(bench, "pass with a crossing held from its start")

    # a hold and its return while the walker is halfway
    await bench.run_until(lambda: bench.index.walker.next >= SLOTS // 2, 4 * SLOTS, "half of the third pass")
    bench.held = 1
    await bench.run(HOLD_CYCLES)
    await bench.return_held()
    await audit_pass(bench, 3)
    await bench.run(AUDIT_TAIL)
    check_audit_quiet(bench, "pass with a hold in its middle")

    # without a hold the same state is repaired
    await audit_pass(bench, 4)
    await bench.run(AUDIT_TAIL)
    if [(column, value) for _, column, value in bench.reloads] != [(AUDIT_COLUMN, 0)]:
        raise ScrubError(f"reloads {bench.reloads} in the pass without a hold")
    quarantined = [port.bank for port in bench.banks if port.quarantine_requests]
    if quarantined != [AUDIT_BANK]:
        raise ScrubError(f"banks {quarantined} quarantined by the pass without a hold")


@cocotb.test(timeout_time=800, timeout_unit="us")
async def rebuild_waits_for_held_return(dut):
    """Banks 1 and 3 wait while two crossings held when their noted crossing was released are out.

    A crossing held after that cycle must not delay them, and they are rebuilt once the second return starts.
    """
    bench = ScrubberBench(dut, 44)
    await bench.start()
    await bench.run(300)
    bench.timebase.hold_expiry = True
    waiting = [bench.banks[1], bench.banks[3]]
    for port in waiting:
        port.raise_quarantine = True
    await bench.step()
    await bench.run(3 * PHASES)

    bench.held = 2
    await bench.run(200)
    bench.timebase.hold_expiry = False
    await bench.run_until(
        lambda: all(port.released_at is not None for port in waiting), 64 * 8 * 2, "release of the noted crossing"
    )
    if [port.held_then for port in waiting] != [2, 2]:
        raise ScrubError(f"crossings held at the release {[port.held_then for port in waiting]}")
    bench.held += 1
    await bench.run(400)
    await bench.return_held()
    await bench.run(100)
    if any(port.rebuilds for port in waiting):
        raise ScrubError(f"rebuilt in cycles {[port.rebuilds for port in waiting]} with a held crossing out")

    returned_at = bench.cycle + 1
    await bench.return_held()
    await bench.run_until(lambda: all(port.rebuilds for port in waiting), REBUILD_LIMIT, "rebuild of banks 1 and 3")
    delays = [port.rebuilds[0] - returned_at for port in waiting]
    if max(delays) > QUARANTINE_LIMIT:
        raise ScrubError(f"rebuilds {delays} cycles after the last return")
    await bench.run(SWEEP_CYCLES + 100)
    for port in bench.banks:
        expected = 1 if port in waiting else 0
        if len(port.rebuilds) != expected or port.quarantined:
            raise ScrubError(f"bank {port.bank} rebuilds {port.rebuilds}, quarantined {port.quarantined}")
