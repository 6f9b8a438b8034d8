import random
from collections import Counter

import cocotb

from apb import ApbDriver
from bench import named_seed
from env import COUNTER_ADDRESSES, variant_has_scrubber, variant_is_triplicated
from model import Decision
from scenario import (
    ADDRESS_CORRECTED,
    ADDRESS_CROSSINGS_LOST,
    ADDRESS_EVENTS_SENT,
    ADDRESS_ID,
    ADDRESS_LATENCY,
    ADDRESS_READBACK,
    ADDRESS_REPORT,
    ADDRESS_RUN_CAP_DROPS,
    ADDRESS_SCRUB_INTERVAL,
    ADDRESS_STATUS,
    ADDRESS_THRESHOLD,
    ADDRESS_TRIGGERS_ACCEPTED,
    ADDRESS_TRIGGERS_LOST,
    ADDRESS_UNCORRECTABLE,
    ADDRESS_WINDOW,
    late_address,
    quota_address,
    refused_address,
    report,
    started,
)
from traffic import poisson, random_payload
from upsets import CLEAN, DOUBLE, SINGLE, Flip, RandomFlips, Word, code_of, flip, memory_handle, upset_source
from words import CHANNEL_EVENT, CHANNEL_SERVICE, NUM_COLUMNS, NUM_SLOTS, OUTPUT_CREDITS, PHASES, SERVICE_READBACK

RESERVE = 64
QUOTA_MAX = 4096
LATENCY_MAX = 500
SLOT_DEADLINE = 508
READBACK_QUEUE = 4
RELINK_CYCLES = 1024
UPSET_SOURCES = 12
# cycles without a trigger or an APB access before a channel counts as quiet
QUIET_CYCLES = 16
# dense crossings at the start of a long stall, enough to fill the event buffer several times
DENSE_CROSSINGS = 96
BACKLOG_LIMIT = 12
# long enough for any readback held behind a withheld service channel
APB_WAIT_LIMIT = 4000
FLIP_GAP = 200
FLIP_WEIGHTS = {"data": 30, "link": 25, "list": 15, "count": 10, "drop": 10, "timebase": 10}
# four bank walker passes and an index pass on idle memories
FINAL_PASS_CYCLES = 5 * 1024
NUM_BANKS = 4
# records waiting in the column FIFOs before a plant, so that reservations are in flight as the bank leaves
PLANT_BACKLOG = 24
PLANT_WAIT_LIMIT = 4000

UNMAPPED = (0x008, 0x00C, 0x028, 0x030, 0x03C, 0x120, 0x13C, 0x170, 0x17C, 0x1B0, 0x1FC, 0x200, 0x7F0, 0xFFC)


def readable_addresses():
    addresses = [ADDRESS_ID, ADDRESS_STATUS, ADDRESS_LATENCY, ADDRESS_WINDOW, ADDRESS_THRESHOLD,
                 ADDRESS_SCRUB_INTERVAL, ADDRESS_READBACK, ADDRESS_REPORT]
    addresses += [quota_address(column) for column in range(NUM_COLUMNS)]
    return addresses + list(COUNTER_ADDRESSES)


READABLE = readable_addresses()


class ColumnSpells:
    """Column traffic in spells: idle, light, loss-like, one hot column, bursts, floods and dense crossings.

    A dense spell stamps every record with one crossing while it is open and has a trigger planned on it,
    so that its run can pass the cap and one column can reach 63 records in the crossing.
    """

    KINDS = ("idle", "light", "loss", "hot", "burst", "flood", "dense")
    WEIGHTS = (2, 4, 3, 3, 2, 1, 1)

    def __init__(self, env, rng, triggers):
        self.env = env
        self.rng = rng
        self.triggers = triggers
        self.enabled = False
        self.left = 0
        self.forced_until = None
        self.target = None
        self.rates = [0.0] * NUM_COLUMNS
        self.fixed = {}
        self.burst = {}
        self.old_share = 0.0
        self.offered = 0
        self.spells = Counter()
        env.bench.cycle_hooks.append(self._tick)

    def start(self):
        self.enabled = True

    def stop(self):
        self.enabled = False

    def force_dense(self, crossings):
        self.forced_until = self.env.crossings_since_reset(self.env.bench.cycle) + crossings
        self.left = 0

    def _spell(self, crossing):
        rng = self.rng
        kind = rng.choices(self.KINDS, self.WEIGHTS)[0]
        if self.forced_until is not None and crossing < self.forced_until:
            kind = "dense"
        self.spells[kind] += 1
        self.left = rng.randint(4, 80)
        self.rates = [0.0] * NUM_COLUMNS
        self.fixed = {}
        self.target = None
        if kind == "light":
            self.rates = [rng.uniform(0.5, 3.0) / NUM_COLUMNS] * NUM_COLUMNS
        elif kind == "loss":
            self.rates = [4.0 / NUM_COLUMNS] * NUM_COLUMNS
        elif kind == "hot":
            self.rates = [0.25] * NUM_COLUMNS
            self.fixed[rng.randrange(NUM_COLUMNS)] = rng.choice((1, 1, 2))
        elif kind == "burst":
            self.rates = [0.3 / NUM_COLUMNS] * NUM_COLUMNS
            for column in rng.sample(range(NUM_COLUMNS), rng.randint(1, 6)):
                self.burst[column] = rng.randint(3, 10)
        elif kind == "flood":
            self.left = rng.randint(3, 20)
            self.fixed = {column: 1 for column in range(NUM_COLUMNS)}
        elif kind == "dense":
            self.left = rng.randint(6, 24)
            if self.forced_until is not None and crossing < self.forced_until:
                self.left = rng.randint(6, 10)
            self.target = crossing
            if rng.random() < 0.5:
                self.fixed = {column: 1 for column in range(NUM_COLUMNS)}
            else:
                self.fixed = {rng.randrange(NUM_COLUMNS): 6}
            self.triggers.plan(crossing)
        self.old_share = rng.choice((0.0, 0.0, 0.05, 0.2))

    # a stamp up to two crossings behind the oldest open one, so some records are late
    def _stamp(self, crossing):
        pointer = self.env.timeline.trigger_pointer(crossing)
        if self.target is not None and pointer < self.target:
            return self.target % NUM_SLOTS
        if self.rng.random() >= self.old_share:
            return None
        back = self.rng.randrange(max(1, crossing - pointer) + 2)
        return (crossing - back) % NUM_SLOTS

    def _tick(self):
        env = self.env
        bench = env.bench
        if not self.enabled or bench.in_reset or not bench.ready:
            return
        if bench.phase_of(bench.cycle + 1) != 0:
            return
        crossing = env.crossings_since_reset(bench.cycle + 1)
        if self.left <= 0:
            self._spell(crossing)
        self.left -= 1
        burst, self.burst = self.burst, {}
        for column in range(NUM_COLUMNS):
            count = self.fixed.get(column, 0) + burst.get(column, 0) + poisson(self.rng, self.rates[column])
            room = BACKLOG_LIMIT - env.columns.backlog(column)
            for _ in range(max(0, min(count, room))):
                env.columns.send(column, random_payload(self.rng), stamp=self._stamp(crossing))
                self.offered += 1


class TriggerSpells:
    """Triggers in gaps, sparse runs, bursts of one per crossing and pairs in one crossing."""

    KINDS = ("gap", "sparse", "burst", "pair")
    WEIGHTS = (3, 4, 2, 1)

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.enabled = False
        self.left = 0
        self.probability = 0.0
        self.pairs = 0.0
        self.planned = set()
        self.forced_until = 0
        self.spells = Counter()
        env.bench.cycle_hooks.append(self._tick)

    def start(self):
        self.enabled = True

    def stop(self):
        self.enabled = False

    def plan(self, crossing):
        """A trigger in the crossing in which the trigger pointer is expected to reach ``crossing``."""
        reached = self.env.timeline.reached(crossing)
        if reached is not None:
            self.planned.add(reached)

    def force_gap(self, crossings):
        """Only the planned triggers in the next ``crossings``."""
        self.forced_until = self.env.crossings_since_reset(self.env.bench.cycle) + crossings
        self.left = 0

    def _spell(self, crossing):
        rng = self.rng
        kind = rng.choices(self.KINDS, self.WEIGHTS)[0]
        if crossing < self.forced_until:
            kind = "gap"
        self.spells[kind] += 1
        self.pairs = 0.0
        if kind == "gap":
            self.left = rng.randint(5, 100)
            self.probability = 0.0
        elif kind == "sparse":
            self.left = rng.randint(20, 200)
            self.probability = rng.uniform(1 / 40, 1 / 4)
        elif kind == "burst":
            self.left = rng.randint(2, 40)
            self.probability = 1.0
        else:
            self.left = rng.randint(4, 20)
            self.probability = 0.5
            self.pairs = 0.5
        if crossing < self.forced_until:
            self.left = self.forced_until - crossing

    def _tick(self):
        env = self.env
        bench = env.bench
        if not self.enabled or bench.in_reset or not bench.ready:
            return
        if bench.phase_of(bench.cycle + 1) != 0:
            return
        crossing = env.crossings_since_reset(bench.cycle + 1)
        if self.left <= 0:
            self._spell(crossing)
        self.left -= 1
        planned = crossing in self.planned
        self.planned.discard(crossing)
        if self.rng.random() >= self.probability and not planned:
            return
        if self.rng.random() < self.pairs:
            phases = sorted(self.rng.sample(range(PHASES), 2))
        else:
            phases = [self.rng.randrange(PHASES)]
        for phase in phases:
            env.triggers.fire(phase=phase, cycle=bench.cycle + 1)


class CreditSpells:
    """Free, slow and withheld spells of the receiver, on each channel."""

    def __init__(self, env, rng, longest):
        self.env = env
        self.rng = rng
        self.longest = longest
        self.running = False
        self.held = [False, False]
        self.withheld_cycles = [0, 0]

    def start(self):
        self.running = True
        for channel in (CHANNEL_EVENT, CHANNEL_SERVICE):
            cocotb.start_soon(self._run(channel))

    def stop(self):
        self.running = False
        for link in self.env.receiver.channels:
            link.withheld = False
            link.drain = lambda cycle: True

    async def _run(self, channel):
        rng = self.rng
        bench = self.env.bench
        link = self.env.receiver.channels[channel]
        while self.running:
            kind = rng.choices(("free", "slow", "withheld"), (4, 3, 2))[0]
            duration = rng.randint(16, self.longest)
            if self.held[channel]:
                kind = "held"
            elif kind == "free":
                link.drain = lambda cycle: True
            elif kind == "slow":
                probability = rng.uniform(0.05, 0.6)
                link.drain = lambda cycle, probability=probability: rng.random() < probability
            else:
                link.withheld = True
                self.withheld_cycles[channel] += duration
            await bench.cycles(duration)
            if self.running and not self.held[channel]:
                link.withheld = False

    async def stall(self, channel, cycles):
        """Holds every credit of ``channel`` back for ``cycles``."""
        link = self.env.receiver.channels[channel]
        if not self.running:
            return
        self.held[channel] = True
        link.withheld = True
        self.withheld_cycles[channel] += cycles
        await self.env.bench.cycles(cycles)
        link.withheld = False
        self.held[channel] = False


class ReadyCheck:
    """Outside the wait state of a read, PREADY is low only for a READBACK write that finds the reply queue full.

    A waiting write must see at least four replies queued and not yet on the link, counted from the
    READBACK writes that completed without PSLVERR.
    """

    def __init__(self, env):
        self.env = env
        self.queued = 0
        self.replied = 0
        self.waits = 0
        self.longest = 0
        env.apb.listeners.append(self._completed)
        env.service.listeners.append(self._service)
        env.bench.reset_hooks.append(self._reset)
        env.bench.cycle_hooks.append(self._tick)

    def _reset(self):
        self.queued = 0
        self.replied = 0

    def _completed(self, access):
        if access.write and access.address == ADDRESS_READBACK and not access.error:
            self.queued += 1
        if access.wait_cycles:
            self.waits += 1
            self.longest = max(self.longest, access.wait_cycles)

    def _service(self, word, cycle):
        if word.kind == SERVICE_READBACK and not self.env.bench.in_reset:
            self.replied += 1

    def _tick(self):
        apb = self.env.apb
        bench = self.env.bench
        access = apb.current
        if bench.in_reset or apb.state != ApbDriver.ACCESS or access is None or access.wait_cycles != 1:
            return
        what = f"{'write' if access.write else 'read'} of {access.address:#05x}"
        if not (access.write and access.address == ADDRESS_READBACK):
            bench.fail(f"PREADY low for a {what}")
        waiting = self.queued - self.replied
        bench.check(waiting >= READBACK_QUEUE,
                    f"PREADY low for a READBACK write with {waiting} replies queued or in flight")


class RegisterTraffic:
    """Random APB traffic: configuration, reads, readbacks, reports, counter clears and bad accesses."""

    def __init__(self, env, rng, mean_gap, credits):
        self.env = env
        self.rng = rng
        self.mean_gap = mean_gap
        self.credits = credits
        self.running = False
        self.reset_armed = False
        self.hold_config = False
        self.first_cycle = []
        self.bad_records = 0
        self.extra_credits = 0
        self.done = Counter()
        env.bench.cycle_hooks.append(self._tick)
        self.actions = [
            (self._latency, 1),
            (self._window, 3),
            (self._threshold, 3),
            (self._scrub_interval, 2),
            (self._quota, 6),
            (self._read, 20),
            (self._readback, 10),
            (self._readback_burst, 2),
            (self._clear, 4),
            (self._status, 3),
            (self._report, 1),
            (self._bad_write, 2),
            (self._protocol_error, 1),
            (self._extra_credit, 1),
        ]

    def start(self):
        self.running = True
        cocotb.start_soon(self._run())

    def stop(self):
        self.running = False
        self.bad_records = 0

    # a record without a credit goes out on a column whose sender holds none, so it never waits
    def _tick(self):
        env = self.env
        bench = env.bench
        if not self.bad_records or bench.in_reset or bench.origin is None:
            return
        empty = [column for column in range(NUM_COLUMNS) if env.columns.credits[column] == 0 or not bench.ready]
        if empty:
            env.columns.send_without_credit(self.rng.choice(empty), random_payload(self.rng), first=True)
            self.bad_records -= 1

    async def _idle(self, cycles):
        bench = self.env.bench
        target = bench.cycle + cycles
        await bench.wait_until(lambda: bench.cycle >= target or self.reset_armed, cycles + 1, "APB idle")

    async def _run(self):
        bench = self.env.bench
        functions = [action for action, _ in self.actions]
        weights = [weight for _, weight in self.actions]
        while self.running:
            await self._idle(self.rng.randrange(1, 2 * self.mean_gap))
            if self.reset_armed:
                await self._around_reset()
                continue
            if bench.in_reset or not self.running:
                continue
            action = self.rng.choices(functions, weights)[0]
            self.done[action.__name__.lstrip("_")] += 1
            await action()

    # a write set up in the last reset cycle completes in the first cycle after it, and a read in the second
    async def _around_reset(self):
        env = self.env
        bench = env.bench
        await bench.wait_until(lambda: not bench.in_reset or bench.reset_remaining <= 1, 64, "last reset cycle")
        if bench.in_reset and bench.reset_remaining == 1:
            if self.rng.random() < 0.5:
                access = await env.read(self.rng.choice(READABLE), not_before=bench.cycle)
            else:
                access = await env.write(ADDRESS_LATENCY, self.latency_value(), not_before=bench.cycle)
            expected = bench.origin if access.write else bench.origin + 1
            bench.check(access.complete_cycle == expected,
                        f"APB access set up in the last reset cycle completed in cycle {access.complete_cycle}, "
                        f"the first cycle after reset is {bench.origin}")
            self.first_cycle.append(access)
        self.reset_armed = False

    def latency_value(self):
        rng = self.rng
        return rng.choice((4, rng.randint(4, 16), rng.randint(16, 64), rng.randint(64, 200),
                           rng.randint(200, LATENCY_MAX), LATENCY_MAX))

    async def _latency(self):
        if self.hold_config:
            return
        value = self.latency_value()
        if self.rng.random() < 0.1:
            value = self.rng.choice((0, 3, 501, 511, 0x10000 | 100))
        await self.env.write(ADDRESS_LATENCY, value)

    async def _window(self):
        value = self.rng.randint(1, 4) if self.rng.random() < 0.9 else self.rng.choice((0, 5, 7, 0x101))
        await self.env.write(ADDRESS_WINDOW, value)

    async def _threshold(self):
        if self.hold_config:
            return
        value = self.rng.randint(0, 7) if self.rng.random() < 0.9 else self.rng.choice((8, 15, 0x104))
        await self.env.write(ADDRESS_THRESHOLD, value)

    async def _scrub_interval(self):
        value = self.rng.choice((0, 1, self.rng.randint(2, 16), self.rng.randint(0, 255)))
        if self.rng.random() < 0.1:
            value = self.rng.choice((256, 0x1FF, 0x10000))
        await self.env.write(ADDRESS_SCRUB_INTERVAL, value)

    async def _quota(self):
        if self.hold_config:
            return
        rng = self.rng
        value = rng.choice((0, rng.randint(1, RESERVE - 1), RESERVE, rng.randint(RESERVE + 1, 600), QUOTA_MAX,
                            QUOTA_MAX, rng.randint(0, QUOTA_MAX)))
        if rng.random() < 0.05:
            value = rng.choice((QUOTA_MAX + 1, 0x1FFF, 0x10000))
        await self.env.write(quota_address(rng.randrange(NUM_COLUMNS)), value)

    async def _read(self):
        address = self.rng.choice(READABLE) if self.rng.random() < 0.92 else self.rng.choice(UNMAPPED)
        await self.env.read(address)

    def _readback_target(self):
        rng = self.rng
        if rng.random() < 0.85:
            return rng.choice(READABLE)
        return rng.choice((rng.choice(UNMAPPED), rng.choice(READABLE) | rng.randint(1, 3),
                           rng.choice(READABLE) | 1 << rng.randrange(12, 32)))

    async def _readback(self):
        await self.env.write(ADDRESS_READBACK, self._readback_target())

    # half of the bursts meet a service channel without credits, so the reply queue fills
    async def _readback_burst(self):
        if self.rng.random() < 0.5 and not self.credits.held[CHANNEL_SERVICE]:
            cocotb.start_soon(self.credits.stall(CHANNEL_SERVICE, self.rng.randint(64, 400)))
        for _ in range(self.rng.randint(8, 16)):
            if self.reset_armed:
                return
            await self.env.write(ADDRESS_READBACK, self.rng.choice(READABLE))

    async def _clear(self):
        await self.env.write(self.rng.choice(COUNTER_ADDRESSES), self.rng.getrandbits(32))

    async def _status(self):
        await self.env.write(ADDRESS_STATUS, self.rng.getrandbits(8))

    async def _report(self):
        for _ in range(self.rng.randint(1, 3)):
            if self.reset_armed:
                return
            await self.env.write(ADDRESS_REPORT, self.rng.getrandbits(32))

    async def _bad_write(self):
        address = self.rng.choice((ADDRESS_ID,) + UNMAPPED)
        await self.env.write(address, self.rng.getrandbits(32))

    async def _protocol_error(self):
        self.bad_records += 1

    # a return beyond eight may be kept when a word leaves in its cycle or the next, so it goes to a quiet channel
    async def _extra_credit(self):
        env = self.env
        bench = env.bench
        channel = self.rng.choice((CHANNEL_EVENT, CHANNEL_SERVICE))
        link = env.receiver.channels[channel]

        def quiet():
            if bench.in_reset or not bench.ready or env.model is None or self.reset_armed:
                return False
            if link.withheld or link.held != OUTPUT_CREDITS or link.owed or link.forced:
                return False
            if channel == CHANNEL_SERVICE:
                last = env.apb.completed[-1].complete_cycle if env.apb.completed else None
                return not env.model.expected_service() and (last is None or last < bench.cycle - QUIET_CYCLES)
            last = env.triggers.fired[-1].cycle if env.triggers.fired else None
            return (not env.model.outstanding()[0] and not env.events.in_event() and not env.triggers.pending()
                    and (last is None or last < bench.cycle - QUIET_CYCLES))

        deadline = bench.cycle + APB_WAIT_LIMIT
        await bench.wait_until(lambda: quiet() or self.reset_armed or bench.cycle >= deadline, APB_WAIT_LIMIT + 1,
                               "quiet channel")
        if quiet():
            env.receiver.force_pulse(channel)
            self.extra_credits += 1
            await bench.cycles(1)


class Stimulus:
    def __init__(self, env, name, apb_gap=48, longest_withhold=600):
        def stream(part):
            return random.Random(named_seed(f"{name}/{part}"))

        env.apb.wait_limit = APB_WAIT_LIMIT
        self.env = env
        self.rng = stream("test")
        self.triggers = TriggerSpells(env, stream("triggers"))
        self.columns = ColumnSpells(env, stream("columns"), self.triggers)
        self.credits = CreditSpells(env, stream("credits"), longest_withhold)
        self.registers = RegisterTraffic(env, stream("registers"), apb_gap, self.credits)
        self.ready = ReadyCheck(env)

    def start(self):
        self.columns.start()
        self.triggers.start()
        self.credits.start()
        self.registers.start()

    async def wind_down(self):
        env = self.env
        bench = env.bench
        self.registers.stop()
        self.triggers.stop()
        self.columns.stop()
        self.credits.stop()
        await bench.wait_until(lambda: not env.apb.busy(), APB_WAIT_LIMIT + 64, "last APB access")
        await bench.wait_until(env.columns.idle, 64 * BACKLOG_LIMIT * PHASES, "column backlog taken")

        # the last window closes at most one latency later, and a slewing pointer needs as long again
        await env.drain((2 * LATENCY_MAX + 16) * PHASES + 20000)
        excuse_cleared_counts(env)

    async def totals(self):
        env = self.env
        values = {}
        for name, address in (("accepted", ADDRESS_TRIGGERS_ACCEPTED), ("lost", ADDRESS_TRIGGERS_LOST),
                              ("events", ADDRESS_EVENTS_SENT), ("cap drops", ADDRESS_RUN_CAP_DROPS),
                              ("crossings lost", ADDRESS_CROSSINGS_LOST)):
            values[name] = (await env.read(address)).read_data
        values["refused"] = 0
        values["late"] = 0
        for column in range(NUM_COLUMNS):
            values["refused"] += (await env.read(refused_address(column))).read_data
            values["late"] += (await env.read(late_address(column))).read_data
        return values

    def describe(self, values):
        env = self.env
        records = sum(len(event.records) for event in env.events.events)
        truncated = sum(1 for event in env.events.events if event.summary.truncated)
        cut = sum(1 for event in env.events.events if event.summary.crossing_lost)
        report(env, f"{env.bench.cycle} cycles, {self.columns.offered} records offered, {records} record words in "
                    f"{len(env.events.events)} events ({truncated} truncated, {cut} with a lost crossing), "
                    f"counters since the last reset {values}")
        report(env, f"column spells {dict(self.columns.spells)}, trigger spells {dict(self.triggers.spells)}, "
                    f"credits withheld for {self.credits.withheld_cycles} cycles (event, service)")
        report(env, f"APB actions {dict(self.registers.done)}, {self.registers.extra_credits} credits returned "
                    f"beyond eight, {self.ready.waits} readbacks held by PREADY, "
                    f"up to {self.ready.longest} cycles, {len(env.service.words)} service words")


class BankPlants:
    """Double errors that take a bank out of service under heavy admission, with every REFUSED counter read after.

    Plants alternate between the link word at the head of a bank's free list, which the bank's next pop reads,
    and the free-list head register itself.  Only a later STATUS read shows that the bank has left service.
    """

    KINDS = ("link", "free_head")

    def __init__(self, env, flips, rng):
        self.env = env
        self.flips = flips
        self.rng = rng
        self.planted = []

    async def run(self, marks):
        env = self.env
        bench = env.bench
        for number, mark in enumerate(marks):
            await bench.wait_until(lambda: bench.cycle >= mark, max(1, mark - bench.cycle + 1), "plant point")
            deadline = bench.cycle + PLANT_WAIT_LIMIT
            await bench.wait_until(lambda: env.columns.backlog() >= PLANT_BACKLOG or bench.cycle >= deadline,
                                   PLANT_WAIT_LIMIT + 1, "busy admission")
            status = (await env.read(ADDRESS_STATUS)).read_data
            if bench.in_reset or status is None:
                continue
            banks = [bank for bank in range(NUM_BANKS)
                     if not (status | env.ever_quarantined << 4) >> (4 + bank) & 1]
            if not banks:
                continue
            kind = self.KINDS[number % len(self.KINDS)]
            bank = self.rng.choice(banks)
            bench.actions.append(lambda bank=bank, kind=kind: self._plant(bank, kind))

            # the reads are queued as one batch, so that no STATUS read can come between them
            await bench.wait_crossings(2)
            reads = [env.apb.submit(False, refused_address(column)) for column in range(NUM_COLUMNS)]
            await reads[-1].done.wait()

    def _plant(self, bank, kind):
        if kind == "link":
            self._plant_link(bank)
            return
        env = self.env
        memory = f"free_head{bank}"
        handle = memory_handle(env.dut, memory, 0)
        code = code_of(memory)
        if code.decode(int(handle.value))[0] != CLEAN:
            return
        bits = tuple(sorted(self.rng.sample(range(code.width), 2)))
        flip(handle, bits)
        self.planted.append((env.bench.cycle, memory, 0))
        env.upset(memory, 0, bits, upset_source(memory))

    def _plant_link(self, bank):
        env = self.env
        flips = self.flips
        flips.poll()
        memory = f"link{bank}"
        status, head, _ = code_of(f"free_head{bank}").decode(int(memory_handle(env.dut, f"free_head{bank}", 0).value))
        code = code_of(memory)
        if status == DOUBLE or (memory, head) in flips.live:
            return
        clean = flips.read(memory, head)
        if code.decode(clean)[0] != CLEAN:
            return

        # both flips are kept as one word that met two flips, like a random coincidence
        word = Word(memory, head, clean)
        for bit in sorted(self.rng.sample(range(code.width), 2)):
            deposit = Flip("link", memory, head, bit, env.bench.cycle, upset_source(memory))
            deposit.word = word
            word.flips.append(deposit)
            word.value ^= 1 << bit
            flips.flips.append(deposit)
        deposit.coincidence = True
        word.double = True
        flips.live[(memory, head)] = word
        flips.coincidences.append(deposit)
        flips.handle(memory, head).value = word.value
        self.planted.append((env.bench.cycle, memory, head))
        env.upset(memory, head, tuple(item.bit for item in word.flips), upset_source(memory))


def excuse_cleared_counts(env):
    # the model marks a count that a clear met inside its counting window, and either value is then right
    for address, counter in env.model.counters.items():
        if any(pulse[4] and pulse[3] > pulse[2] for pulse in counter.pulses):
            env.expect_unpredictable([address], "a random write cleared it while a count was in flight")


def latency_now(env):
    return env.timeline.latency_in_force(env.crossings_since_reset(env.bench.cycle))


async def stall_to_deadline(env, stimulus):
    """Holds the event channel until dense crossings, each triggered once it closes, reach their slot deadline.

    The first few fill the event buffer, so the later ones are not copied before their deadline.
    """
    # quotas and threshold that admit the dense records, kept until they are triggered
    registers = stimulus.registers
    registers.hold_config = True
    for column in range(NUM_COLUMNS):
        await env.write(quota_address(column), QUOTA_MAX)
    await env.write(ADDRESS_THRESHOLD, 7)

    latency = latency_now(env)
    now = env.crossings_since_reset(env.bench.cycle)
    crossings = SLOT_DEADLINE + DENSE_CROSSINGS // 2 + 24
    report(env, f"event channel held for {crossings} crossings at latency {latency}, dense crossings from {now + 1}")
    stimulus.columns.force_dense(DENSE_CROSSINGS)
    stimulus.triggers.force_gap(DENSE_CROSSINGS + latency)
    stall = cocotb.start_soon(stimulus.credits.stall(CHANNEL_EVENT, crossings * PHASES))
    await env.bench.wait_crossings(DENSE_CROSSINGS + latency)
    registers.hold_config = False
    await stall


def first_setting(name, longest):
    rng = random.Random(named_seed(f"{name}/setting"))
    return {"latency": rng.randint(4, longest), "window": rng.randint(1, 4), "threshold": rng.randint(0, 7)}


async def sweep(dut, name, cycles, stalls):
    env = await started(dut, name, cycles + 60000, **first_setting(name, 120))
    bench = env.bench
    stimulus = Stimulus(env, name)
    stimulus.start()
    end = bench.cycle + cycles

    # stalls at random points between a quarter and three quarters of the run
    marks = sorted(stimulus.rng.randint(cycles // 4, cycles * 3 // 4) for _ in range(stalls))
    for mark in marks:
        first = end - cycles + mark
        await bench.wait_until(lambda: bench.cycle >= first, cycles, "stall point")
        await stall_to_deadline(env, stimulus)
    await bench.wait_until(lambda: bench.cycle >= end, cycles + 1, "end of traffic")
    await stimulus.wind_down()
    if stalls:
        env.expect_unpredictable([ADDRESS_RUN_CAP_DROPS], "a copy cut at its slot deadline leaves open which of its "
                                                          "records passed the cap and which it never reached")
        env.expect_unpredictable([ADDRESS_CROSSINGS_LOST], "an event with two crossings cut empty may have lost either")
    stimulus.describe(await stimulus.totals())
    await env.finish()


@cocotb.test()
async def random_sweep_amber(dut):
    await sweep(dut, "random_sweep_amber", 60000, 0)


@cocotb.test()
async def random_sweep_birch(dut):
    await sweep(dut, "random_sweep_birch", 60000, 1)


@cocotb.test()
async def random_sweep_cedar(dut):
    await sweep(dut, "random_sweep_cedar", 50000, 1)


async def upsets(dut, name, cycles, plants=0, status_crossings=8):
    env = await started(dut, name, cycles + 80000, **first_setting(name, 200))
    bench = env.bench
    scrubbed = variant_has_scrubber()
    cocotb.start_soon(env.poll_status(status_crossings))
    stimulus = Stimulus(env, name)

    # one pointer copy can be outvoted only with triplication
    weights = dict(FLIP_WEIGHTS)
    if not variant_is_triplicated():
        del weights["timebase"]
    memories = [kind for kind in weights if kind != "timebase"]
    flips = RandomFlips(env, random.Random(named_seed(f"{name}/flips")), weights, FLIP_GAP)
    for source in range(UPSET_SOURCES):
        env.expect_unpredictable([ADDRESS_CORRECTED + 4 * source],
                                 "a single flip is counted once for every read of its word until it is rewritten")
    stimulus.start()
    flips.start()
    planter = BankPlants(env, flips, random.Random(named_seed(f"{name}/plants")))
    if plants:
        start = bench.cycle
        marks = sorted(start + planter.rng.randint(cycles // 4, cycles * 3 // 4) for _ in range(plants))
        cocotb.start_soon(planter.run(marks))
    await bench.cycles(cycles)
    flips.stop()
    await stimulus.wind_down()
    for flip in flips.coincidences:
        env.expect_unpredictable([ADDRESS_UNCORRECTABLE + 4 * flip.source],
                                 "two flips met in one word, which counts once for every read of it")
    if flips.coincidences or planter.planted:
        for take in env.takes:
            if take.decision is Decision.EITHER:
                reasons = ", ".join(take.reasons)
                env.expect_unpredictable([refused_address(take.column)],
                                         f"two flips met in one word, so a decision is open ({reasons})")
    if any(reason.startswith("bank") for take in env.takes for reason in take.reasons):
        env.expect_unpredictable([ADDRESS_RUN_CAP_DROPS], "a record taken as its bank left service may have "
                                                          "been refused, so the records past its run cap are open")

    # with the scrubber every single flip left in memory is found and rewritten on idle memories
    if scrubbed:
        await env.write(ADDRESS_SCRUB_INTERVAL, 0)
        await bench.cycles(FINAL_PASS_CYCLES)
    found, residue = flips.scan(memories)
    stimulus.describe(await stimulus.totals())
    report(env, f"{len(flips.flips)} flips {dict(sorted(flips.by_kind().items()))}, {len(flips.coincidences)} met "
                f"another in one word, errors left {found[SINGLE]} single, ever quarantined {env.ever_quarantined:#x}")
    if plants:
        report(env, f"double errors planted (cycle, word, entry) {planter.planted}")
        bench.check(planter.planted, "no double error planted")
    bench.check(not residue, f"{len(residue)} words differ from the flips left in them, first {residue[:3]}")
    if scrubbed:
        bench.check(found[SINGLE] == 0, f"{found[SINGLE]} single errors left after the final scrub passes")
    await env.finish()


@cocotb.test()
async def random_upsets_amber(dut):
    await upsets(dut, "random_upsets_amber", 50000)


@cocotb.test()
async def random_upsets_birch(dut):
    await upsets(dut, "random_upsets_birch", 50000)


# banks leave service between STATUS reads, which come only every 64 crossings
@cocotb.test()
async def random_upsets_dogwood(dut):
    await upsets(dut, "random_upsets_dogwood", 50000, plants=3, status_crossings=64)


class ResetOutputs:
    """Outputs that the other checks leave open while ``rst_n`` is low, from its second cycle on."""

    def __init__(self, env):
        self.env = env
        self.cycles = 0
        env.bench.cycle_hooks.append(self._tick)

    def _tick(self):
        bench = self.env.bench
        dut = self.env.dut
        if not bench.in_reset or bench.reset_age == 0:
            return
        self.cycles += 1
        bench.check(int(dut.crossing.value) == 0, f"crossing {int(dut.crossing.value)} in reset")
        bench.check(int(dut.pslverr.value) == 0, "PSLVERR high in reset")


async def resets(dut, name, cycles, count):
    env = await started(dut, name, cycles + 60000 + count * 4000, **first_setting(name, 60))
    bench = env.bench
    stimulus = Stimulus(env, name)
    outputs = ResetOutputs(env)
    rng = stimulus.rng
    stimulus.start()
    rises = []

    # resets at random cycles, some while an APB access is in flight
    marks = sorted(rng.randint(2000, cycles - 2000) for _ in range(count))
    start = bench.cycle
    for mark in marks:
        await bench.wait_until(lambda: bench.cycle >= start + mark, cycles, "reset point")
        if rng.random() < 0.5:
            await env.check_counters(exact=False)
        if rng.random() < 0.5:
            await bench.wait_until(lambda: env.apb.current is not None, 4000, "APB access in flight")
        length = rng.randint(3, 8)
        phase = bench.phase_of(bench.cycle + 1)
        bench.reset(length)
        stimulus.registers.reset_armed = True
        await bench.wait_until(lambda: bench.in_reset, 4, "reset")
        await bench.wait_until(lambda: not bench.in_reset, length + 4, "reset released")
        origin = bench.origin

        # records, triggers and credits while ready is low are dropped, lost and ignored
        for _ in range(rng.randint(0, 3)):
            env.columns.send_without_credit(rng.randrange(NUM_COLUMNS), random_payload(rng), first=True)
        for offset in sorted(rng.randrange(RELINK_CYCLES) for _ in range(rng.randint(0, 2))):
            env.triggers.fire(cycle=bench.cycle + offset)
        for _ in range(rng.randint(0, 2)):
            env.receiver.force_pulse(rng.choice((CHANNEL_EVENT, CHANNEL_SERVICE)))
        await bench.wait_ready(4000)
        rise = bench.ready_rise - origin
        rises.append((phase, length, rise))
        bench.check(rise >= RELINK_CYCLES, f"ready rose {rise} cycles after reset, the relink sweep takes "
                                           f"{RELINK_CYCLES}")
        await env.write(ADDRESS_WINDOW, rng.randint(1, 4))
        await env.write(ADDRESS_LATENCY, stimulus.registers.latency_value())

    await bench.wait_until(lambda: bench.cycle >= start + cycles, cycles, "end of traffic")
    await stimulus.wind_down()
    stimulus.describe(await stimulus.totals())
    first = [(access.address, access.write, access.error) for access in stimulus.registers.first_cycle]
    report(env, f"resets (phase before, length, cycles to ready) {rises}, accesses in the first cycle {first}, "
                f"outputs checked in {outputs.cycles} reset cycles")
    bench.check(len(rises) == count, f"{len(rises)} of {count} resets done")
    await env.finish()


@cocotb.test()
async def random_reset_amber(dut):
    await resets(dut, "random_reset_amber", 40000, 2)


@cocotb.test()
async def random_reset_birch(dut):
    await resets(dut, "random_reset_birch", 40000, 3)
