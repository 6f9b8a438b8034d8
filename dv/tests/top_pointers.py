import random

import cocotb

from bench import named_seed
from env import COUNTER_SETTLE_CYCLES, variant_is_triplicated
from model.khb_model import COUNTER_LAG, UPSET_TRIGGER_QUEUE, as_cycle
from scenario import ADDRESS_CORRECTED, ADDRESS_POINTER_DISAGREEMENTS, ADDRESS_WINDOW, report, started
from traffic import Traffic, TriggerTraffic, uniform_rates
from upsets import pointer_copy
from words import PHASES

COPIES = 3
POINTERS = (("phase", 3), ("write_ptr", 9), ("trigger_ptr", 9), ("expiry_ptr", 9))
QUEUE_DEPTH = 32
BINDING_W = 9
# an entry whose binding changed this recently is taken to hold a queued trigger
RECENT_CYCLES = 6 * PHASES
ADDRESS_QUEUE_CORRECTED = ADDRESS_CORRECTED + 4 * UPSET_TRIGGER_QUEUE


def majority(values):
    return max(set(values), key=values.count)


class CopyDeposits:
    def __init__(self, env, name):
        self.env = env
        self.bench = env.bench
        self.random = random.Random(named_seed(f"{name}/deposits"))
        self.pointers = [(pointer, [pointer_copy(env.dut, pointer, copy) for copy in range(COPIES)], size)
                         for pointer, size in POINTERS]
        queue = env.dut.u_matcher.u_trigger_queue
        self.bindings = [[queue.g_entry[entry].u_binding.copy[copy] for copy in range(COPIES)]
                         for entry in range(QUEUE_DEPTH)]
        self.binding_seen = [None] * QUEUE_DEPTH
        self.binding_changed = [None] * QUEUE_DEPTH
        self.kind = None
        self.turn = 0
        self.next_cycle = 0
        self.phase = None
        self.checks = []
        self.deposits = {"pointer": [], "binding": []}
        self.live_guesses = 0
        self.bench.cycle_hooks.append(self._tick)

    def start(self, kind):
        self.kind = kind
        self._plan(self.bench.cycle + 1)

    def stop(self):
        self.kind = None

    def _plan(self, earliest):
        # mostly the cycle before the pointers move, or the cycle after
        if self.random.random() < 0.1:
            self.next_cycle = earliest + 1
            self.phase = None
            return
        self.next_cycle = earliest + self.random.randrange(3, 40)
        draw = self.random.random()
        self.phase = PHASES - 1 if draw < 0.4 else 0 if draw < 0.6 else self.random.randrange(PHASES)

    def _tick(self):
        bench = self.bench
        if bench.in_reset:
            return
        self._check()
        if bench.phase == 3:
            self._watch_bindings()
        if self.kind is None or bench.cycle + 1 < self.next_cycle:
            return
        if self.phase is not None and bench.phase_of(bench.cycle + 1) != self.phase:
            return
        kind = self.kind
        bench.actions.append(lambda: self._deposit(kind))
        self._plan(bench.cycle + 1)

    # deposit visible in its own cycle, every copy equal again after the next edge
    def _check(self):
        bench = self.bench
        for label, handles, copy, wrong in self.checks:
            seen = int(handles[copy].value)
            bench.check(seen == wrong, f"{label} copy {copy} reads {seen} after a deposit of {wrong}")
            bench.actions.append(lambda label=label, handles=handles, copy=copy: self._rewritten(label, handles, copy))
        self.checks = []

    def _rewritten(self, label, handles, copy):
        values = [int(handle.value) for handle in handles]
        self.bench.check(len(set(values)) == 1, f"{label} copies {values} one edge after a deposit in copy {copy}")

    def _watch_bindings(self):
        for entry, handles in enumerate(self.bindings):
            value = majority([int(handle.value) for handle in handles])
            if self.binding_seen[entry] is not None and value != self.binding_seen[entry]:
                self.binding_changed[entry] = self.bench.cycle
            self.binding_seen[entry] = value

    def _wrong_value(self, right, size, others):
        mask = (1 << size) - 1
        draw = self.random.randrange(6)
        if draw == 0:
            value = right + self.random.choice((1, -1))
        elif draw == 1:
            value = right ^ (1 << self.random.randrange(size))
        elif draw == 2:
            value = right ^ (1 << (size - 1))
        elif draw == 3:
            value = ~right
        elif draw == 4 and others:
            value = self.random.choice(others)
        else:
            value = self.random.randrange(mask + 1)
        value &= mask
        if value == right:
            value = (right + self.random.randrange(1, mask + 1)) & mask
        return value

    def _deposit(self, kind):
        bench = self.bench
        env = self.env
        copy = self.turn % COPIES
        if kind == "pointer":
            label, handles, size = self.pointers[(self.turn // COPIES) % len(self.pointers)]
            others = [majority([int(handle.value) for handle in other])
                      for name, other, other_size in self.pointers if other_size == size and name != label]
        else:
            entry = self._binding_entry()
            label, handles, size, others = f"binding {entry}", self.bindings[entry], BINDING_W, []
        self.turn += 1

        values = [int(handle.value) for handle in handles]
        bench.check(len(set(values)) == 1, f"{label} copies {values} before a deposit")
        right = values[copy]
        wrong = self._wrong_value(right, size, others)
        handles[copy].value = wrong
        self.checks.append((label, handles, copy, wrong))
        self.deposits[kind].append((bench.cycle, label, copy, right, wrong))

        # a pointer copy counts once as a disagreement, a binding copy once in the trigger queue's corrections
        if kind == "pointer":
            flipped = [bit for bit in range(size) if (right ^ wrong) >> bit & 1]
            env.upset("timebase", copy, flipped, None)
        else:
            env.post(bench.cycle, self._binding_counts)

    def _binding_counts(self, time):
        model = self.env.model
        cycle = as_cycle(time)
        model.counters[ADDRESS_QUEUE_CORRECTED].add(cycle, cycle + COUNTER_LAG, 1, 1)

    def _binding_entry(self):
        cycle = self.bench.cycle
        recent = [entry for entry, changed in enumerate(self.binding_changed)
                  if changed is not None and cycle - changed < RECENT_CYCLES]
        if recent and self.random.random() < 0.75:
            self.live_guesses += 1
            return self.random.choice(recent)
        return self.random.randrange(QUEUE_DEPTH)

    def disagreement_cycles(self, kind):
        return len({cycle for cycle, *_ in self.deposits[kind]})

    def phases(self, kind):
        counts = [0] * PHASES
        for cycle, *_ in self.deposits[kind]:
            counts[self.bench.phase_of(cycle)] += 1
        return counts


async def counter(env, address=ADDRESS_POINTER_DISAGREEMENTS):
    await env.bench.cycles(COUNTER_SETTLE_CYCLES)
    return (await env.read(address)).read_data


@cocotb.test()
async def pointer_copies(dut):
    env = await started(dut, "pointer_copies", 5600 * PHASES, latency=500, window=2)
    bench = env.bench
    bench.check(variant_is_triplicated(), "pointer copies need the triplicated build")
    deposits = CopyDeposits(env, "pointer_copies")
    traffic = Traffic(env, uniform_rates(4.0))
    triggers = TriggerTraffic(env, 1 / 40)
    traffic.start()
    base = await counter(env)
    queue_base = await counter(env, ADDRESS_QUEUE_CORRECTED)

    # pointer copies under the loss traffic, through the trigger pointer's start at latency 500
    deposits.start("pointer")
    await bench.wait_until(lambda: env.timeline.trigger_pointer(env.crossings_since_reset(bench.cycle)) >= 0,
                           510 * PHASES, "trigger pointer running")
    triggers.start()
    await bench.wait_crossings(1300)
    deposits.stop()
    counted = await counter(env) - base
    pointer_stage = deposits.disagreement_cycles("pointer")
    bench.check(counted == pointer_stage, f"POINTER_DISAGREEMENTS counted {counted} for {pointer_stage} cycles "
                                          f"with one pointer copy upset")

    # binding copies with dense overlapping windows, so that most deposits meet a queued trigger
    await env.write(ADDRESS_WINDOW, 4)
    triggers.probability = 1 / 3
    await bench.wait_crossings(2)
    deposits.start("binding")
    await bench.wait_crossings(800)
    deposits.stop()
    binding_counted = await counter(env) - base - counted
    queue_counted = await counter(env, ADDRESS_QUEUE_CORRECTED) - queue_base
    bindings = deposits.disagreement_cycles("binding")
    bench.check(binding_counted == 0, f"POINTER_DISAGREEMENTS counted {binding_counted} for "
                                      f"{bindings} cycles with one binding copy upset")
    bench.check(queue_counted == bindings, f"CORRECTED[{UPSET_TRIGGER_QUEUE}] counted {queue_counted} for "
                                           f"{bindings} cycles with one binding copy upset")

    # pointer copies again with window 3, then while the buffered crossings run out
    await env.write(ADDRESS_WINDOW, 3)
    triggers.probability = 1 / 8
    deposits.start("pointer")
    await bench.wait_crossings(600)
    traffic.stop()
    await bench.wait_crossings(510)
    deposits.stop()
    triggers.stop()
    await env.drain(12000)

    pointer_total = deposits.disagreement_cycles("pointer")
    late_counted = await counter(env) - base - counted - binding_counted
    bench.check(late_counted == pointer_total - pointer_stage,
                f"POINTER_DISAGREEMENTS counted {late_counted} for {pointer_total - pointer_stage} cycles with one "
                f"pointer copy upset")

    expected_events = env.model.expected_events()
    records = sum(len(event.records) for event in env.events.events)
    report(env, f"{sum(traffic.offered)} records, {len(env.events.events)} events with {records} record words; "
                f"{pointer_total} pointer deposits (by phase {deposits.phases('pointer')}) counted "
                f"{counted + late_counted}; {bindings} binding deposits ({deposits.live_guesses} into recently "
                f"written entries) counted {binding_counted} as pointer disagreements "
                f"and {queue_counted} as corrected trigger queue errors")
    bench.check(len(env.events.events) == len(expected_events),
                f"{len(env.events.events)} events, model {len(expected_events)}")
    bench.check(records > 0 and pointer_total > 0 and bindings > 0, "nothing was deposited or delivered")
    await env.finish()
