import cocotb
from cluster_env import ClusterEnv
from cluster_stimulus import EventSource, hit
from khb_cluster_model import (
    CONTROL_ADDRESS,
    COUNTERS,
    ID_ADDRESS,
    ID_VALUE,
    STATUS_ADDRESS,
    STATUS_COMPRESSED,
    STATUS_FORMAT,
    STATUS_OVERFLOW,
    STATUS_PENDING,
    STATUS_READY,
    STATUS_STARTED,
    service_word,
)

UNMAPPED = (0x00C, 0x010, 0x03C, 0x070, 0x100, 0xFFC)


@cocotb.test()
async def register_access(dut):
    env = ClusterEnv(dut, limit=20000)
    await env.start()

    # values after reset
    assert await env.read(ID_ADDRESS) == (ID_VALUE, False)
    assert await env.read(STATUS_ADDRESS) == (STATUS_READY | STATUS_STARTED | STATUS_COMPRESSED, False)
    assert await env.read(CONTROL_ADDRESS) == (1, False)
    for address in COUNTERS.values():
        assert await env.read(address) == (0, False), f"counter {address:03x} not zero after reset"

    # errors change nothing
    for address in UNMAPPED:
        _, slverr = await env.read(address)
        assert slverr, f"read of unmapped {address:03x} without pslverr"
        assert await env.write(address, 0xFFFFFFFF), f"write of unmapped {address:03x} without pslverr"
    assert await env.write(ID_ADDRESS, 0)
    for value in (0x2, 0x3, 0x80000001, 0xFFFFFFFF):
        assert await env.write(CONTROL_ADDRESS, value), f"CONTROL write of {value:x} without pslverr"
    assert await env.read(ID_ADDRESS) == (ID_VALUE, False)
    assert await env.read(CONTROL_ADDRESS) == (1, False)

    # a mode request waits for a header
    assert not await env.write(CONTROL_ADDRESS, 0)
    assert await env.read(CONTROL_ADDRESS) == (0, False)
    expected = STATUS_READY | STATUS_STARTED | STATUS_COMPRESSED | STATUS_PENDING
    assert await env.read(STATUS_ADDRESS) == (expected, False)
    assert not await env.write(CONTROL_ADDRESS, 1)
    assert await env.read(STATUS_ADDRESS) == (STATUS_READY | STATUS_STARTED | STATUS_COMPRESSED, False)

    # every counter moves, then each is cleared by a write
    source = EventSource(env.rng)
    env.send_words([hit(1, 1, 0)])
    env.send_event(source.event(size=70))
    env.send_event(source.event(build=lambda crossing, window: [hit(2, 2, crossing + 9, uncorrectable=True)], count=3))
    env.send_event(source.event(size=5))
    env.send_service([service_word(1, 0x004, 1)])
    await env.check()
    env.send_without_credit(1, service_word(1, 0x008, 2), hold=0)
    env.set_in_ready(False)
    await env.cycles(4)
    env.set_in_ready(True)
    result = await env.check()
    counters = result.registers.counters
    for name in ("EVENTS", "RECORDS_IN", "CLUSTERS", "RAW_FIELDS", "OVERFLOW_RECORDS", "EMPTY_FIELDS"):
        assert counters[name] > 0, f"{name} did not move"
    assert counters["FORMAT_ERRORS"] == 2
    assert counters["OVERFLOW_ERRORS"] == 1
    for number, address in enumerate(COUNTERS.values()):
        assert not await env.write(address, (0, 0xFFFFFFFF, 0x1234)[number % 3])
    await env.check()

    # sticky bits clear one at a time
    assert not await env.write(STATUS_ADDRESS, STATUS_FORMAT)
    data, _ = await env.read(STATUS_ADDRESS)
    assert data & (STATUS_FORMAT | STATUS_OVERFLOW) == STATUS_OVERFLOW
    assert not await env.write(STATUS_ADDRESS, STATUS_OVERFLOW)
    await env.check()


@cocotb.test()
async def apb_after_reset(dut):
    env = ClusterEnv(dut, limit=20000)

    # the first transfer waits in its access phase through reset
    start = cocotb.start_soon(env.start(reset_cycles=8))
    await env.cycles(2)
    first = await env.transfer(False, ID_ADDRESS)
    await start
    assert first.cycle == env.reset_end, f"ID read completed in cycle {first.cycle}, reset ended in {env.reset_end}"
    assert (first.data, first.slverr) == (ID_VALUE, False)

    # traffic, then a reset with a write as the first access after it
    source = EventSource(env.rng)
    for size in (3, 64, 0, 20):
        env.send_event(source.event(size=size))
    await env.cycles(30)
    reset = cocotb.start_soon(env.reset(cycles=5))
    await env.cycles(2)
    write = await env.transfer(True, CONTROL_ADDRESS, 0)
    await reset
    assert write.cycle == env.reset_end and not write.slverr
    assert await env.read(CONTROL_ADDRESS) == (0, False)
    for size in (3, 64, 0, 20):
        env.send_event(source.event(size=size))
    result = await env.check()
    assert not any(event.compressed for event in result.events)

    # a counter read as the first access sees the reset value
    reset = cocotb.start_soon(env.reset(cycles=3))
    await env.cycles(1)
    read = await env.transfer(False, COUNTERS["EVENTS"])
    await reset
    assert (read.cycle, read.data, read.slverr) == (env.reset_end, 0, False)
    env.send_event(source.event(size=10))
    result = await env.check()
    assert result.events[0].compressed
