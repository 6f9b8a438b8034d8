import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

CLOCK_NS = 4
COUNTER_MAX = 65535
ID_VALUE = 0x4B484201
LATENCY_RESET = 100
ADDRESS_ID = 0x000
ADDRESS_UNMAPPED = 0x008
ADDRESS_LATENCY = 0x010
ADDRESS_WINDOW = 0x014
ADDRESS_READBACK = 0x020
ADDRESS_PROTOCOL_ERRORS = 0x100
ADDRESS_CREDIT_ERRORS = 0x118
ADDRESS_CORRECTED = 0x140
ADDRESS_UNCORRECTABLE = 0x180
UPSET_EVENT_BUFFER = 9
UPSET_TRIGGER_QUEUE = 10
UPSET_STATE = 11
# two words each of the usage counters and the shared count, and the head, tail and count registers of four banks
STATE_REGISTERS = 2 * (16 + 1) + 4 * 3
# a run descriptor and an event buffer word, and 32 trigger-queue entries with their bindings
BUFFER_READS = 2
QUEUE_WORDS = 2 * 32


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    dut.rst_n.value = 0
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = 0
    dut.pwdata.value = 0
    dut.phase.value = 0
    dut.protocol_errors.value = 0
    dut.credit_error.value = 0
    dut.buffer_corrected.value = 0
    dut.buffer_uncorrectable.value = 0
    dut.queue_corrected.value = 0
    dut.queue_uncorrectable.value = 0
    dut.state_corrected.value = 0
    dut.state_uncorrectable.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def access(dut, write, address, data=0):
    await FallingEdge(dut.clk)
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = int(write)
    dut.paddr.value = address
    dut.pwdata.value = data
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    for waits in range(100):
        await ReadOnly()
        if int(dut.pready.value):
            result = int(dut.prdata.value), int(dut.pslverr.value)
            break
        await FallingEdge(dut.clk)
    else:
        raise AssertionError(f"no pready for address {address:#x}")

    # the reply queue is always ready here, so only a read waits
    expected_waits = 0 if write else 1
    assert waits == expected_waits, f"{waits} wait cycles on an access to {address:#x}, expected {expected_waits}"
    await FallingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    return result


async def read(dut, address):
    value, error = await access(dut, False, address)
    assert not error, f"PSLVERR on a read of {address:#x}"
    return value


async def pulse(dut, signal, value, cycles):
    await FallingEdge(dut.clk)
    signal.value = value
    await ClockCycles(dut.clk, cycles, rising=False)
    signal.value = 0


@cocotb.test()
async def counter_saturates(dut):
    await start(dut)
    await pulse(dut, dut.protocol_errors, 1, 1000)
    count = await read(dut, ADDRESS_PROTOCOL_ERRORS)
    assert count == 1000, f"PROTOCOL_ERRORS {count} after 1000 pulses"

    # past the top of the counter
    await pulse(dut, dut.protocol_errors, 1, COUNTER_MAX)
    count = await read(dut, ADDRESS_PROTOCOL_ERRORS)
    assert count == COUNTER_MAX, f"PROTOCOL_ERRORS {count} after {COUNTER_MAX + 1000} pulses"
    await pulse(dut, dut.protocol_errors, 1, 10)
    count = await read(dut, ADDRESS_PROTOCOL_ERRORS)
    assert count == COUNTER_MAX, f"PROTOCOL_ERRORS {count} did not hold at the top"

    # any write clears
    _, error = await access(dut, True, ADDRESS_PROTOCOL_ERRORS, 0x1234)
    assert not error, "PSLVERR on a counter write"
    count = await read(dut, ADDRESS_PROTOCOL_ERRORS)
    assert count == 0, f"PROTOCOL_ERRORS {count} after a clearing write"


@cocotb.test()
async def protocol_errors_of_all_columns(dut):
    await start(dut)

    # sixteen columns breaking the protocol in every cycle
    await pulse(dut, dut.protocol_errors, 16, 4000)
    count = await read(dut, ADDRESS_PROTOCOL_ERRORS)
    assert count == 64000, f"PROTOCOL_ERRORS {count} after 4000 cycles of 16"
    await pulse(dut, dut.protocol_errors, 16, 95)
    count = await read(dut, ADDRESS_PROTOCOL_ERRORS)
    assert count == 65520, f"PROTOCOL_ERRORS {count} after 4095 cycles of 16"

    # an add that reaches the top exactly, then adds past it
    await pulse(dut, dut.protocol_errors, 15, 1)
    count = await read(dut, ADDRESS_PROTOCOL_ERRORS)
    assert count == COUNTER_MAX, f"PROTOCOL_ERRORS {count} after 65535 violations"
    await pulse(dut, dut.protocol_errors, 16, 10)
    count = await read(dut, ADDRESS_PROTOCOL_ERRORS)
    assert count == COUNTER_MAX, f"PROTOCOL_ERRORS {count} did not hold at the top"

    # any write clears
    _, error = await access(dut, True, ADDRESS_PROTOCOL_ERRORS, 0)
    assert not error, "PSLVERR on a counter write"
    await pulse(dut, dut.protocol_errors, 7, 3)
    count = await read(dut, ADDRESS_PROTOCOL_ERRORS)
    assert count == 21, f"PROTOCOL_ERRORS {count} after a clear and 3 cycles of 7"


@cocotb.test()
async def credit_errors_of_both_channels(dut):
    await start(dut)

    # one excess credit on each channel in the same cycle counts two
    await pulse(dut, dut.credit_error, 3, 100)
    count = await read(dut, ADDRESS_CREDIT_ERRORS)
    assert count == 200, f"CREDIT_ERRORS {count} after 100 cycles with an excess credit on both channels"
    await pulse(dut, dut.credit_error, 1, 7)
    count = await read(dut, ADDRESS_CREDIT_ERRORS)
    assert count == 207, f"CREDIT_ERRORS {count} after 7 more on one channel"

    # 65,534 and then two at once saturates
    await pulse(dut, dut.credit_error, 2, (COUNTER_MAX - 1 - 207))
    count = await read(dut, ADDRESS_CREDIT_ERRORS)
    assert count == COUNTER_MAX - 1, f"CREDIT_ERRORS {count} one below the top"
    await pulse(dut, dut.credit_error, 3, 1)
    count = await read(dut, ADDRESS_CREDIT_ERRORS)
    assert count == COUNTER_MAX, f"CREDIT_ERRORS {count} after two counts at one below the top"


async def read_upset_counters(dut, source):
    corrected = await read(dut, ADDRESS_CORRECTED + 4 * source)
    uncorrectable = await read(dut, ADDRESS_UNCORRECTABLE + 4 * source)
    return corrected, uncorrectable


@cocotb.test()
async def state_codewords_of_one_cycle(dut):
    await start(dut)

    # every state codeword found in a cycle counts on its own
    await pulse(dut, dut.state_uncorrectable, 3, 1)
    counts = await read_upset_counters(dut, UPSET_STATE)
    assert counts == (0, 3), f"CORRECTED[11], UNCORRECTABLE[11] {counts} after three words in one cycle"
    await pulse(dut, dut.state_corrected, STATE_REGISTERS, 5)
    counts = await read_upset_counters(dut, UPSET_STATE)
    expected = (5 * STATE_REGISTERS, 3)
    assert counts == expected, f"CORRECTED[11], UNCORRECTABLE[11] {counts}, expected {expected}"

    # the counts of the other sources stay put
    for source in range(UPSET_STATE):
        counts = await read_upset_counters(dut, source)
        assert counts == (0, 0), f"CORRECTED[{source}], UNCORRECTABLE[{source}] {counts} moved"

    # all codewords in every cycle up to and past the top
    cycles = (65535 - 3) // STATE_REGISTERS
    await pulse(dut, dut.state_uncorrectable, STATE_REGISTERS, cycles)
    count = await read(dut, ADDRESS_UNCORRECTABLE + 4 * UPSET_STATE)
    expected = 3 + cycles * STATE_REGISTERS
    assert count == expected, f"UNCORRECTABLE[11] {count}, expected {expected}"
    await pulse(dut, dut.state_uncorrectable, STATE_REGISTERS, 1)
    count = await read(dut, ADDRESS_UNCORRECTABLE + 4 * UPSET_STATE)
    assert count == COUNTER_MAX, f"UNCORRECTABLE[11] {count} after an add past the top"

    # any write clears
    _, error = await access(dut, True, ADDRESS_UNCORRECTABLE + 4 * UPSET_STATE, 0)
    assert not error, "PSLVERR on a counter write"
    await pulse(dut, dut.state_uncorrectable, 2, 4)
    count = await read(dut, ADDRESS_UNCORRECTABLE + 4 * UPSET_STATE)
    assert count == 8, f"UNCORRECTABLE[11] {count} after a clear and 4 cycles of 2"


@cocotb.test()
async def buffer_and_queue_words_of_one_cycle(dut):
    await start(dut)

    # every word found in a cycle counts on its own
    await pulse(dut, dut.buffer_corrected, BUFFER_READS, 3)
    await pulse(dut, dut.buffer_uncorrectable, BUFFER_READS, 2)
    await pulse(dut, dut.buffer_uncorrectable, 1, 1)
    counts = await read_upset_counters(dut, UPSET_EVENT_BUFFER)
    expected = (3 * BUFFER_READS, 2 * BUFFER_READS + 1)
    assert counts == expected, f"CORRECTED[9], UNCORRECTABLE[9] {counts}, expected {expected}"
    await pulse(dut, dut.queue_corrected, QUEUE_WORDS, 4)
    await pulse(dut, dut.queue_uncorrectable, 1, 3)
    counts = await read_upset_counters(dut, UPSET_TRIGGER_QUEUE)
    expected = (4 * QUEUE_WORDS, 3)
    assert counts == expected, f"CORRECTED[10], UNCORRECTABLE[10] {counts}, expected {expected}"

    # the counts of the other sources stay put
    for source in range(UPSET_STATE + 1):
        if source not in (UPSET_EVENT_BUFFER, UPSET_TRIGGER_QUEUE):
            counts = await read_upset_counters(dut, source)
            assert counts == (0, 0), f"CORRECTED[{source}], UNCORRECTABLE[{source}] {counts} moved"

    # every queue word in every cycle up to and past the top
    cycles = (65535 - 4 * QUEUE_WORDS) // QUEUE_WORDS
    await pulse(dut, dut.queue_corrected, QUEUE_WORDS, cycles)
    count = await read(dut, ADDRESS_CORRECTED + 4 * UPSET_TRIGGER_QUEUE)
    expected = (4 + cycles) * QUEUE_WORDS
    assert count == expected, f"CORRECTED[10] {count}, expected {expected}"
    await pulse(dut, dut.queue_corrected, QUEUE_WORDS, 1)
    count = await read(dut, ADDRESS_CORRECTED + 4 * UPSET_TRIGGER_QUEUE)
    assert count == COUNTER_MAX, f"CORRECTED[10] {count} after an add past the top"


class SteppedMaster:
    """APB master driven one cycle at a time, for transfers without idle cycles between them"""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0

    async def step(self, **drive):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        for name, value in drive.items():
            getattr(self.dut, name).value = value
        await ReadOnly()
        return int(self.dut.pready.value), int(self.dut.pslverr.value)

    async def transfer(self, write, address, data=0):
        await self.step(psel=1, penable=0, pwrite=int(write), paddr=address, pwdata=data)
        pready, error = await self.step(penable=1)
        first = self.cycle
        reply = int(self.dut.reply_valid.value)
        waits = 0
        while not pready:
            assert not error, f"PSLVERR while PREADY is low on an access to {address:#x}"
            waits += 1
            assert waits < 4, f"no pready for address {address:#x}"
            pready, error = await self.step()
        value = None if write else int(self.dut.prdata.value)
        return {"first": first, "waits": waits, "value": value, "error": error, "reply": reply}


@cocotb.test()
async def back_to_back_reads(dut):
    await start(dut)
    master = SteppedMaster(dut)

    # reads with one wait state each and a setup cycle straight after every completion
    for address, expected, error in ((ADDRESS_ID, ID_VALUE, 0), (ADDRESS_LATENCY, LATENCY_RESET, 0),
                                     (ADDRESS_UNMAPPED, None, 1), (ADDRESS_WINDOW, 1, 0)):
        result = await master.transfer(False, address)
        assert result["waits"] == 1, f"{result['waits']} wait cycles on a read of {address:#x}"
        assert result["error"] == error, f"PSLVERR {result['error']} on a read of {address:#x}"
        if expected is not None:
            assert result["value"] == expected, f"read of {address:#x} gave {result['value']:#x}"

    # writes still complete in their first access cycle, and a read right after sees the shadow
    result = await master.transfer(True, ADDRESS_LATENCY, 200)
    assert (result["waits"], result["error"]) == (0, 0), f"LATENCY write {result}"
    result = await master.transfer(True, ADDRESS_LATENCY, 501)
    assert (result["waits"], result["error"]) == (0, 1), f"out-of-range LATENCY write {result}"
    result = await master.transfer(True, ADDRESS_READBACK, ADDRESS_LATENCY)
    assert (result["waits"], result["error"], result["reply"]) == (0, 0, 1), f"READBACK write {result}"
    result = await master.transfer(False, ADDRESS_LATENCY)
    assert result["value"] == 200, f"LATENCY read {result['value']} after a write of 200"

    # a counter counting through the wait cycle reads as its value in the first access cycle
    await master.step(psel=0, penable=0, protocol_errors=1)
    counting_from = master.cycle
    for _ in range(3):
        result = await master.transfer(False, ADDRESS_PROTOCOL_ERRORS)
        expected = result["first"] - counting_from
        assert result["value"] == expected, f"PROTOCOL_ERRORS {result['value']}, expected {expected}"
    await master.step(psel=0, penable=0, protocol_errors=0)


@cocotb.test()
async def read_meets_reset(dut):
    await start(dut)
    master = SteppedMaster(dut)
    result = await master.transfer(True, ADDRESS_LATENCY, 300)
    assert result["error"] == 0, "PSLVERR on a LATENCY write"

    # reset in the wait cycle, held for one more cycle with the request held
    await master.step(psel=1, penable=0, pwrite=0, paddr=ADDRESS_LATENCY)
    for cycle in range(2):
        pready, error = await master.step(penable=1, rst_n=0)
        assert (pready, error) == (0, 0), f"PREADY {pready}, PSLVERR {error} in reset cycle {cycle}"

    # the first cycle after reset is the first access cycle of the read
    pready, error = await master.step(rst_n=1)
    assert (pready, error) == (0, 0), f"PREADY {pready}, PSLVERR {error} in the first cycle after reset"
    pready, error = await master.step()
    assert (pready, error) == (1, 0), f"PREADY {pready}, PSLVERR {error} in the second cycle after reset"
    value = int(dut.prdata.value)
    assert value == LATENCY_RESET, f"LATENCY {value} after reset"

    # reset in the cycle that would complete the read
    await master.step(penable=0)
    pready, _ = await master.step(penable=1)
    assert pready == 0, "PREADY high in the first access cycle of a read"
    pready, error = await master.step(rst_n=0)
    assert (pready, error) == (0, 0), f"PREADY {pready}, PSLVERR {error} in reset"
    await master.step(psel=0, penable=0, rst_n=1)
    value = await read(dut, ADDRESS_ID)
    assert value == ID_VALUE, f"ID {value:#x} after the reset"
