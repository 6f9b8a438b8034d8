import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly
from cocotb_tools.runner import get_results, get_runner

REPOSITORY = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPOSITORY / "dv" / "coverage"))

import coverage_build  # noqa: E402

CLOCK_NS = 4
SEED = 20262
EVENT = 0
SERVICE = 1
CHANNELS = (EVENT, SERVICE)
CREDITS = 8
SERVICE_SHARE = 8
TOTAL_CYCLES = 16000
SOURCE_DEPTH = 16


class LinkModel:
    """Credit counters and channel choice of the output link."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.credit = [0, 0]
        self.event_run = 0

    def step(self, ready, offered, returned):
        eligible = [ready and offered[channel] and self.credit[channel] > 0 for channel in CHANNELS]
        if eligible[EVENT] and eligible[SERVICE]:
            # event first, but never eight event words in a row while service waits
            take = SERVICE if self.event_run == SERVICE_SHARE - 1 else EVENT
            self.event_run = self.event_run + 1 if take == EVENT else 0
        else:
            self.event_run = 0
            take = EVENT if eligible[EVENT] else SERVICE if eligible[SERVICE] else None

        # one credit_error bit per channel, bit 0 event
        dropped = 0
        for channel in CHANNELS:
            # credits returned before ready rises are ignored
            total = self.credit[channel] - int(take == channel) + int(ready and returned[channel])
            if total > CREDITS:
                total = CREDITS
                dropped |= 1 << channel
            self.credit[channel] = total
        return take, dropped


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.model = LinkModel()
        self.queue = [deque(), deque()]
        self.offered = [False, False]
        self.buffer = [deque(), deque()]
        self.owed = [0, 0]
        self.expected_out = None
        self.in_reset = True
        self.cycle = 0
        self.sent = [0, 0]
        self.errors = 0
        self.check_receiver = True
        self.fresh = True

        # traffic settings
        self.ready = False
        self.feed = [0.0, 0.0]
        self.offer = [1.0, 1.0]
        self.drain = [1.0, 1.0]
        self.stray = 0.0

    def receiver_reset(self):
        for channel in CHANNELS:
            self.buffer[channel].clear()
            self.owed[channel] = 0

    def set_ready(self, ready):
        # the receiver grants its whole buffer at the first rise after a reset
        if ready and self.fresh:
            for channel in CHANNELS:
                self.owed[channel] = CREDITS - len(self.buffer[channel])
            self.fresh = False
        self.ready = ready

    async def reset(self, cycles):
        self.in_reset = True
        for channel in CHANNELS:
            self.queue[channel].clear()
            self.offered[channel] = False
        self.receiver_reset()
        self.set_ready(False)
        self.fresh = True
        for _ in range(cycles):
            await self.step()
        self.in_reset = False

    async def step(self):
        dut = self.dut
        rng = self.rng
        self.cycle += 1
        assert self.cycle < TOTAL_CYCLES, "cycle watchdog"
        await FallingEdge(dut.clk)

        # sources: a word once offered stays offered until taken
        for channel in CHANNELS:
            room = len(self.queue[channel]) < SOURCE_DEPTH
            if not self.in_reset and room and rng.random() < self.feed[channel]:
                self.queue[channel].append(rng.getrandbits(64))
            if not self.queue[channel] or self.in_reset:
                self.offered[channel] = False
            elif not self.offered[channel]:
                self.offered[channel] = rng.random() < self.offer[channel]

        # receiver: drain buffers and return credits
        returned = [False, False]
        for channel in CHANNELS:
            if self.buffer[channel] and rng.random() < self.drain[channel]:
                self.buffer[channel].popleft()
                self.owed[channel] += 1
            if self.owed[channel] > 0 and self.ready:
                returned[channel] = True
                self.owed[channel] -= 1
            elif not self.in_reset and rng.random() < self.stray:
                returned[channel] = True

        dut.rst_n.value = 0 if self.in_reset else 1
        dut.ready.value = int(self.ready)
        dut.event_valid.value = int(self.offered[EVENT])
        dut.event_data.value = self.queue[EVENT][0] if self.offered[EVENT] else 0
        dut.service_valid.value = int(self.offered[SERVICE])
        dut.service_data.value = self.queue[SERVICE][0] if self.offered[SERVICE] else 0
        dut.out_credit_event.value = int(returned[EVENT])
        dut.out_credit_service.value = int(returned[SERVICE])
        await ReadOnly()

        # link word of the previous cycle
        out_valid = int(dut.out_valid.value)
        if self.in_reset:
            pass
        elif self.expected_out is None:
            assert out_valid == 0, f"cycle {self.cycle}: word on the link without a take"
        else:
            channel, word = self.expected_out
            assert out_valid == 1, f"cycle {self.cycle}: taken word missing on the link"
            assert int(dut.out_channel.value) == channel, f"cycle {self.cycle}: wrong channel"
            assert int(dut.out_data.value) == word, f"cycle {self.cycle}: wrong data"
            self.buffer[channel].append(word)
            if self.check_receiver:
                assert len(self.buffer[channel]) <= CREDITS, f"cycle {self.cycle}: receiver overflow"
        self.expected_out = None

        if self.in_reset:
            self.model.reset()
            return

        take, dropped = self.model.step(self.ready, self.offered, returned)
        seen_take = (int(dut.event_ready.value), int(dut.service_ready.value))
        expected_take = (int(take == EVENT), int(take == SERVICE))
        assert seen_take == expected_take, f"cycle {self.cycle}: take {seen_take}, model {expected_take}"
        assert int(dut.credit_error.value) == dropped, f"cycle {self.cycle}: credit_error"
        self.errors += bin(dropped).count("1")

        if take is not None:
            word = self.queue[take].popleft()
            self.offered[take] = False
            self.expected_out = (take, word)
            self.sent[take] += 1

    async def run(self, cycles):
        start = list(self.sent)
        for _ in range(cycles):
            await self.step()
        return [self.sent[channel] - start[channel] for channel in CHANNELS]


@cocotb.test(timeout_time=TOTAL_CYCLES * CLOCK_NS, timeout_unit="ns")
async def credits_and_share(dut):
    Clock(dut.clk, CLOCK_NS, unit="ns").start()
    bench = Bench(dut, random.Random(SEED))
    await bench.reset(4)

    # nothing leaves before ready, and stray credits are ignored
    bench.feed = [0.5, 0.5]
    bench.stray = 0.5
    sent = await bench.run(40)
    assert sent == [0, 0] and bench.errors == 0
    bench.stray = 0.0

    # mixed traffic with a slow receiver
    bench.set_ready(True)
    bench.feed = [0.5, 0.3]
    bench.offer = [0.7, 0.7]
    bench.drain = [0.6, 0.6]
    sent = await bench.run(2500)
    assert sent[EVENT] > 0 and sent[SERVICE] > 0

    # both backlogged: exactly one service word in eight
    bench.feed = [1.0, 1.0]
    bench.offer = [1.0, 1.0]
    bench.drain = [1.0, 1.0]
    await bench.run(100)
    sent = await bench.run(800)
    assert sent[SERVICE] == 800 // SERVICE_SHARE, f"service words {sent[SERVICE]}"
    assert sent[EVENT] == 800 - sent[SERVICE], f"event words {sent[EVENT]}"

    # one channel alone sends every cycle
    bench.feed = [1.0, 0.0]
    await bench.run(200)
    sent = await bench.run(400)
    assert sent == [400, 0], f"event alone {sent}"
    bench.feed = [0.0, 1.0]
    await bench.run(200)
    sent = await bench.run(400)
    assert sent == [0, 400], f"service alone {sent}"

    # ready low in mid-traffic
    bench.feed = [0.8, 0.8]
    bench.set_ready(False)
    sent = await bench.run(50)
    assert sent == [0, 0]
    bench.set_ready(True)
    await bench.run(300)

    # returns beyond eight are dropped and flagged
    bench.feed = [0.0, 0.0]
    await bench.run(100)
    assert bench.model.credit == [CREDITS, CREDITS]
    errors = bench.errors
    bench.stray = 1.0
    await bench.run(6)
    bench.stray = 0.0
    assert bench.errors == errors + 12

    # slow receiver at the credit limit
    bench.feed = [0.9, 0.9]
    bench.drain = [0.3, 0.5]
    sent = await bench.run(1500)
    assert sent[EVENT] > 0 and sent[SERVICE] > 0

    # stray returns at random, the receiver buffer is no longer tracked exactly
    bench.check_receiver = False
    bench.feed = [0.6, 0.6]
    bench.drain = [0.7, 0.7]
    bench.stray = 0.05
    errors = bench.errors
    await bench.run(2000)
    assert bench.errors > errors
    bench.stray = 0.0

    # reset in mid-traffic, credits start again from zero
    bench.check_receiver = True
    bench.feed = [0.7, 0.7]
    await bench.run(50)
    await bench.reset(2)
    bench.feed = [0.5, 0.5]
    sent = await bench.run(20)
    assert sent == [0, 0]
    bench.set_ready(True)
    bench.drain = [0.8, 0.8]
    sent = await bench.run(2000)
    assert sent[EVENT] > 0 and sent[SERVICE] > 0


def test_khb_output():
    build_dir = coverage_build.build_root() / "unit_output"
    sources = [
        REPOSITORY / "rtl/common/khb_pkg.sv",
        REPOSITORY / "rtl/interfaces/khb_stream_if.sv",
        REPOSITORY / "rtl/output/khb_output.sv",
        REPOSITORY / "rtl/checkers/khb_output_checker.sv",
        Path(__file__).resolve().parent / "khb_output_harness.sv",
    ]
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="khb_output_harness",
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal"]
        + coverage_build.BUILD_ARGS,
        build_dir=build_dir,
    )
    results = runner.test(
        hdl_toplevel="khb_output_harness",
        test_module="test_khb_output",
        test_dir=build_dir,
        build_dir=build_dir,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"]
        + coverage_build.plusargs("unit-output"),
    )
    tests, failed = get_results(results)
    assert tests == 1 and failed == 0
