import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

CLOCK_NS = 4
NUM_COLUMNS = 16
RECORD_W = 40


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    dut.rst_n.value = 0
    dut.ready.value = 0
    dut.column_valid.value = 0
    dut.column_record.value = 0
    dut.record_ready.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def count_pulses(dut, send_cycles, columns, drain_cycles):
    """Sends a record on every chosen column in every cycle while ready is low, sums the protocol error counts."""
    rng = random.Random(20265)
    pulses = 0
    mask = sum(1 << column for column in columns)
    for cycle in range(send_cycles + drain_cycles):
        await FallingEdge(dut.clk)
        sending = cycle < send_cycles
        dut.column_valid.value = mask if sending else 0
        dut.column_record.value = rng.getrandbits(NUM_COLUMNS * RECORD_W) if sending else 0
        await ReadOnly()
        pulses += int(dut.protocol_errors.value)
        assert int(dut.column_credit.value) == 0, "credit returned while ready is low"
        assert int(dut.record_valid.value) == 0, "record passed on while ready is low"
    await FallingEdge(dut.clk)
    dut.column_valid.value = 0
    return pulses


@cocotb.test()
async def protocol_errors_counted(dut):
    await start(dut)

    # one column, then all columns for a few cycles
    pulses = await count_pulses(dut, 20, [5], 40)
    assert pulses == 20, f"{pulses} protocol errors for 20 records sent while ready is low"
    pulses = await count_pulses(dut, 6, range(NUM_COLUMNS), 200)
    assert pulses == 6 * NUM_COLUMNS, f"{pulses} protocol errors for {6 * NUM_COLUMNS} records sent while ready is low"


@cocotb.test()
async def protocol_error_flood(dut):
    await start(dut)
    # every column breaks the protocol in every cycle for 40 cycles
    sent = 40 * NUM_COLUMNS
    pulses = await count_pulses(dut, 40, range(NUM_COLUMNS), sent + 100)
    assert pulses == sent, f"{pulses} protocol errors for {sent} records sent while ready is low"
