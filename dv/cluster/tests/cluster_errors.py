import cocotb
from cluster_env import ClusterEnv
from cluster_stimulus import EventSource, clustered_hits, event_words, hit
from khb_cluster_model import (
    CONTROL_ADDRESS,
    EVENT_CHANNEL,
    SERVICE_CHANNEL,
    STATUS_ADDRESS,
    STATUS_FORMAT,
    header_word,
    service_word,
    summary_word,
)


async def started(dut):
    env = ClusterEnv(dut, limit=30000)
    await env.start()
    return env, EventSource(env.rng)


async def expect_format_errors(env, count):
    result = await env.check()
    assert result.registers.counters["FORMAT_ERRORS"] == count
    data, _ = await env.read(STATUS_ADDRESS)
    assert data & STATUS_FORMAT, "STATUS format bit not set"
    return result


@cocotb.test()
async def record_without_event(dut):
    env, source = await started(dut)
    env.send_words([hit(1, 1, 3)])
    env.send_event(source.event(size=10))
    env.send_words([hit(2, 2, 4), hit(3, 3, 5)])
    env.send_event(source.event(size=3))
    await expect_format_errors(env, 3)


@cocotb.test()
async def record_before_summary(dut):
    env, source = await started(dut)
    words = source.event(size=6)
    env.send_event(words[:1] + words[2:4] + words[1:2] + words[4:])
    env.send_event(source.event(size=2))
    result = await expect_format_errors(env, 3)
    assert len(result.events[0].records) == 4 and result.events[0].cut


@cocotb.test()
async def record_past_count(dut):
    env, source = await started(dut)
    env.send_event(source.event(size=7, count=3))
    env.send_event(source.event(size=66, count=64))
    env.send_event(source.event(size=1))
    await expect_format_errors(env, 4 + 2)


@cocotb.test()
async def header_cuts_event(dut):
    env, source = await started(dut)
    for mode in (1, 0):
        assert not await env.write(CONTROL_ADDRESS, mode)
        env.send_event(source.event(size=4, count=10))
        env.send_event(source.event(size=0, count=1))
        env.send_event(source.event(size=30, count=64))
        env.send_event(source.event(size=5))
        result = await env.check()
    assert result.registers.counters["FORMAT_ERRORS"] == 6
    assert result.registers.counters["EMPTY_FIELDS"] == 6 + 1 + 34


@cocotb.test()
async def header_cuts_long_event(dut):
    env, source = await started(dut)

    # the context leaves with its 64th record, so the cut reaches only the overflow records
    for arrived in (64, 80):
        words = source.event(size=arrived, count=100)
        env.send_event(words[: 2 + 64])
        await env.wait_sent()
        await env.cycles(150)
        env.send_event(words[2 + 64 :])
        await env.wait_sent()
        await env.cycles(50)
        env.send_event(source.event(size=3))
        result = await env.check()
        cut = result.events[-2]
        assert cut.cut and cut.words[1] >> 49 & 1 == 0, "summary of a context sent before the cut has its error bit"
    assert result.registers.counters["FORMAT_ERRORS"] == 2
    assert result.registers.counters["EMPTY_FIELDS"] == 36 + 20


@cocotb.test()
async def header_cuts_before_summary(dut):
    env, source = await started(dut)
    for mode in (1, 0):
        assert not await env.write(CONTROL_ADDRESS, mode)
        env.send_event(source.event(size=3)[:1])
        env.send_event(source.event(size=3)[:1])
        env.send_event(source.event(size=3))
        result = await env.check()
    formed = result.events[0].words[1]
    assert formed == 2 << 62 | (result.events[0].header >> 54 & 0xFF) << 54 | 1 << 50 | 1 << 49
    assert result.registers.counters["FORMAT_ERRORS"] == 4


@cocotb.test()
async def summary_without_header(dut):
    env, source = await started(dut)
    env.send_words([summary_word(9, 2)])
    env.send_event(source.event(size=2))
    env.send_words([summary_word(10, 0)])
    env.send_event(source.event(size=0))
    env.send_words([summary_word(11, 1)])
    await expect_format_errors(env, 3)


@cocotb.test()
async def second_summary(dut):
    env, source = await started(dut)
    words = source.event(size=4)
    env.send_event(words[:2] + [summary_word(77, 1)] + words[2:])
    words = source.event(size=0)
    env.send_event(words + words[1:])
    env.send_event(source.event(size=5))
    result = await expect_format_errors(env, 2)
    assert len(result.events[0].records) == 4


@cocotb.test()
async def service_word_on_event_channel(dut):
    env, source = await started(dut)
    words = source.event(size=20)
    env.send_event(words[:5] + [service_word(1, 0x40, 1)] + words[5:] + [service_word(2, 0x44, 2)])
    env.send_event(source.event(size=1))
    result = await expect_format_errors(env, 2)
    assert result.service_words == []


@cocotb.test()
async def event_word_on_service_channel(dut):
    env, source = await started(dut)
    env.send_service([service_word(1, 0x04, 5)])
    env.send_words([header_word(1, 2, 3), summary_word(1, 0), hit(0, 0, 0), service_word(1, 0x08, 6)], SERVICE_CHANNEL)
    crossing = 40
    env.send_event(event_words(3, crossing, 2, clustered_hits(env.rng, 12, crossing, 2)))
    result = await expect_format_errors(env, 3)
    assert result.service_words == [service_word(1, 0x04, 5), service_word(1, 0x08, 6)]


@cocotb.test()
async def cut_event_frees_context(dut):
    env, source = await started(dut)

    # a header cuts an event before and after its first records, and more events than contexts follow
    for arrived in (0, 5):
        env.send_event(source.event(size=arrived, count=12))
        for size in (4, 0, 9):
            env.send_event(source.event(size=size))
    await expect_format_errors(env, 2)

    # the fall of in_ready cuts an event whose words were all taken
    words = source.event(size=3, count=10)
    env.send_event(words)
    await env.wait_sent()
    await env.until(lambda: not env.sender.uncertain(EVENT_CHANNEL), 500, "event words popped")
    env.set_in_ready(False)
    await env.cycles(8)
    env.set_in_ready(True)
    await env.cycles(12)
    for size in (6, 0, 2):
        env.send_event(source.event(size=size))
    result = await env.check()
    assert result.registers.counters["FORMAT_ERRORS"] == 2
    assert result.registers.counters["EMPTY_FIELDS"] == 12 + 7 + 7
