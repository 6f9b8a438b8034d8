import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CLOCK_NS = 4
PHASES = 8
SLOTS = 512
SETTLE_PHASE = 5
LATENCY_MIN = 4
LATENCY_MAX = 500


class Pointers:
    """Phase and pointers as the specification states them."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.phase = 0
        self.write = 0
        self.trigger = SLOTS - 1
        self.expiry = SLOTS - 1

    def edge(self, latency, advance):
        if advance:
            self.expiry = (self.expiry + 1) % SLOTS
        if self.phase == PHASES - 1:
            distance = (self.write - self.trigger) % SLOTS
            if distance == latency:
                self.trigger = (self.trigger + 1) % SLOTS
            elif distance > latency:
                self.trigger = (self.trigger + 2) % SLOTS
            self.write = (self.write + 1) % SLOTS
        self.phase = (self.phase + 1) % PHASES


async def start(dut, latency):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    dut.rst_n.value = 0
    dut.latency_next.value = latency
    dut.expiry_advance.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def observed(dut):
    return (
        int(dut.phase.value),
        int(dut.write_ptr.value),
        int(dut.trigger_ptr.value),
        int(dut.expiry_ptr.value),
    )


async def run(dut, rng, crossings, pick_latency, check):
    """Drives a latency per crossing and release requests that never pass the trigger pointer."""
    latency = int(dut.latency_next.value)
    for _ in range(crossings * PHASES):
        phase, write, trigger, expiry = observed(dut)
        if phase == 0:
            latency = pick_latency(latency)
        behind = (trigger - expiry) % SLOTS
        advance = behind != 0 and rng.random() < 0.3
        dut.latency_next.value = latency
        dut.expiry_advance.value = int(advance)
        await RisingEdge(dut.clk)
        await ReadOnly()
        check(latency, advance)
        await FallingEdge(dut.clk)


@cocotb.test()
async def pointer_rules(dut):
    rng = random.Random(20267)
    await start(dut, 100)
    model = Pointers()
    assert observed(dut) == (0, 0, SLOTS - 1, SLOTS - 1), f"first cycle after reset {observed(dut)}"

    def pick(latency):
        # a new legal latency now and then, the limits included
        if rng.random() < 0.02:
            return rng.choice([LATENCY_MIN, LATENCY_MAX, rng.randint(LATENCY_MIN, LATENCY_MAX)])
        return latency

    def check(latency, advance):
        model.edge(latency, advance)
        expected = (model.phase, model.write, model.trigger, model.expiry)
        assert observed(dut) == expected, f"phase and pointers {observed(dut)}, expected {expected}"
        phase = model.phase
        assert int(dut.boundary.value) == (phase == 0), f"boundary in phase {phase}"
        assert int(dut.settle.value) == (phase == SETTLE_PHASE), f"settle in phase {phase}"
        assert int(dut.pointer_disagree.value) == 0, "copies disagree without an upset"

    # past two wraps of the crossing counter
    await run(dut, rng, 1400, pick, check)


@cocotb.test()
async def latency_out_of_range(dut):
    rng = random.Random(20268)
    await start(dut, 0)
    await FallingEdge(dut.clk)
    state = {"write": 0, "trigger": SLOTS - 1, "running": False}
    illegal = list(range(LATENCY_MIN)) + list(range(LATENCY_MAX + 1, SLOTS))

    def pick(latency):
        # mostly values the register never accepts, now and then a legal one
        if rng.random() < 0.05:
            return rng.choice(illegal) if rng.random() < 0.8 else rng.randint(LATENCY_MIN, LATENCY_MAX)
        return latency

    def check(latency, advance):
        _, write, trigger, expiry = observed(dut)
        write_step = (write - state["write"]) % SLOTS
        trigger_step = (trigger - state["trigger"]) % SLOTS
        assert write_step in (0, 1), f"write pointer stepped by {write_step}"
        assert trigger_step in (0, 1, 2), f"trigger pointer stepped by {trigger_step} with latency {latency}"
        state["write"], state["trigger"] = write, trigger

        # once the trigger pointer trails by the minimum, the distance stays within the latency limits
        distance = (write - trigger) % SLOTS
        if distance >= LATENCY_MIN:
            state["running"] = True
        if state["running"]:
            assert LATENCY_MIN <= distance <= LATENCY_MAX, f"write {write} and trigger {trigger} with latency {latency}"
        assert (write - expiry) % SLOTS >= distance, f"expiry {expiry} passed trigger {trigger}"

    await run(dut, rng, 2000, pick, check)
    assert state["running"], "the trigger pointer never started"
