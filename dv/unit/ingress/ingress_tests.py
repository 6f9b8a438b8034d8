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


@cocotb.test()
async def credit_grant_after_reset(dut):
    await start(dut)
    rng = random.Random(20265)
    all_columns = (1 << NUM_COLUMNS) - 1
    dut.ready.value = 1

    # four grant cycles follow the first cycle with ready high
    credits = []
    for _ in range(6):
        await ReadOnly()
        credits.append(int(dut.column_credit.value))
        await FallingEdge(dut.clk)
    expected = [0, all_columns, all_columns, all_columns, all_columns, 0]
    assert credits == expected, f"column_credit {[hex(value) for value in credits]} after ready rose"

    # a fifth record on one column has no credit left
    column = 7
    sent = []
    errors = 0
    for _ in range(5):
        sent.append(rng.getrandbits(RECORD_W))
        dut.column_valid.value = 1 << column
        dut.column_record.value = sent[-1] << (column * RECORD_W)
        await ReadOnly()
        errors += int(dut.protocol_errors.value)
        await FallingEdge(dut.clk)
    dut.column_valid.value = 0
    await ReadOnly()
    errors += int(dut.protocol_errors.value)
    assert errors == 1, f"{errors} protocol errors for one record sent without a credit"

    # the four credited records leave in order, each returning its credit
    await FallingEdge(dut.clk)
    dut.record_ready.value = 1
    taken = []
    returned = 0
    for _ in range(8):
        await ReadOnly()
        if int(dut.record_valid.value):
            taken.append(int(dut.record_data.value))
        credit = int(dut.column_credit.value)
        assert credit & ~(1 << column) == 0, f"column_credit {credit:#x} for a column that sent nothing"
        returned += credit >> column & 1
        assert int(dut.protocol_errors.value) == 0, "protocol error without a violation"
        await FallingEdge(dut.clk)
    assert taken == [column << RECORD_W | record for record in sent[:4]], "records of column 7 lost or reordered"
    assert returned == 4, f"{returned} credits returned for 4 records taken"
