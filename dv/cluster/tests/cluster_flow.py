import cocotb
from cluster_env import ClusterEnv
from cluster_stimulus import EventSource, event_stream, service_stream
from khb_cluster_model import (
    EVENT_CHANNEL,
    SERVICE_CHANNEL,
    STATUS_ADDRESS,
    STATUS_COMPRESSED,
    STATUS_CREDIT,
    STATUS_OVERFLOW,
    STATUS_READY,
    STATUS_STARTED,
    header_word,
    service_word,
)

CHANNELS = (EVENT_CHANNEL, SERVICE_CHANNEL)


def grant_cycles(env, channel, since):
    return [cycle for cycle, pulse_channel, _ in env.sender.pulses if pulse_channel == channel and cycle >= since]


def assert_credit_start(env):
    rise = env.sender.rise_cycle
    for channel in CHANNELS:
        seen = grant_cycles(env, channel, rise)[:8]
        assert seen == list(range(rise + 1, rise + 9)), f"channel {channel} credits in cycles {seen}, in_ready rose in {rise}"


@cocotb.test()
async def ready_late(dut):
    env = ClusterEnv(dut, limit=20000)
    await env.start(in_ready=False)
    await env.cycles(200)
    assert not env.sender.pulses, f"credits while in_ready is low: {env.sender.pulses[:4]}"
    assert await env.read(STATUS_ADDRESS) == (STATUS_READY | STATUS_COMPRESSED, False)

    env.set_in_ready(True)
    await env.cycles(20)
    assert_credit_start(env)
    assert await env.read(STATUS_ADDRESS) == (STATUS_READY | STATUS_COMPRESSED | STATUS_STARTED, False)
    source = EventSource(env.rng)
    env.send_event(event_stream(source, (5, 64, 0, 12)))
    env.send_service(service_stream(0, 4))
    await env.check()


@cocotb.test()
async def ready_fall_idle(dut):
    env = ClusterEnv(dut, limit=20000)
    await env.start()
    source = EventSource(env.rng)
    env.send_event(event_stream(source, (10, 40)))
    await env.check()

    # the open event is cut by the fall, with every word already taken
    words = source.event(size=30)
    env.send_event(words[:20])
    await env.wait_sent()
    await env.until(lambda: env.sender.credits[EVENT_CHANNEL] == 8, 500, "event credits back")
    env.set_in_ready(False)
    await env.cycles(1)
    fall = env.cycle
    await env.cycles(30)
    late = [pulse for pulse in env.sender.pulses if pulse[0] > fall]
    assert not late, f"credits while in_ready is low: {late[:4]}"
    env.set_in_ready(True)
    await env.cycles(12)
    assert_credit_start(env)
    env.send_event(event_stream(source, (3, 0, 70)))
    result = await env.check()
    assert result.registers.counters["FORMAT_ERRORS"] == 0
    assert result.registers.counters["EMPTY_FIELDS"] == 30 - 18


@cocotb.test()
async def ready_fall_mid_traffic(dut):
    env = ClusterEnv(dut, limit=30000)
    await env.start()
    source = EventSource(env.rng)

    # in_ready falls with words in both input buffers
    for round_number in range(3):
        env.set_policy(EVENT_CHANNEL, "starved")
        env.set_policy(SERVICE_CHANNEL, "starved")
        env.send_event(event_stream(source, (40, 64, 20, 70, 5, 30)))
        env.send_service(service_stream(round_number * 100, 30))
        await env.until(
            lambda: min(env.sender.zero_credit_cycles) >= 20 + round_number * 10, 5000, "input stalled"
        )
        env.set_in_ready(False)
        await env.cycles(1)
        env.flush_input()
        await env.cycles(6)
        env.set_policy(EVENT_CHANNEL, "free")
        env.set_policy(SERVICE_CHANNEL, "free")
        env.set_in_ready(True)
        env.send_event(event_stream(source, (8, 0, 65)))
        env.send_service(service_stream(round_number * 100 + 50, 3))
        await env.check()


@cocotb.test()
async def word_without_credit_at_rise(dut):
    env = ClusterEnv(dut, limit=20000)
    await env.start(in_ready=False)
    source = EventSource(env.rng)

    # a header and a service word sent in the cycle in_ready rises
    env.send_without_credit(EVENT_CHANNEL, header_word(0xEE, 100, 4), hold=0)
    await env.cycles(3)
    env.set_in_ready(True)
    await env.cycles(12)
    assert_credit_start(env)
    env.send_event(event_stream(source, (6, 2)))
    await env.check()
    env.set_in_ready(False)
    await env.cycles(3)
    env.send_without_credit(SERVICE_CHANNEL, service_word(2, 0xABC, 0xDEAD), hold=0)
    env.set_in_ready(True)
    await env.cycles(12)
    env.send_event(event_stream(source, (6, 2)))
    env.send_service(service_stream(7, 2))
    result = await env.check()
    assert result.registers.counters["OVERFLOW_ERRORS"] == 2
    assert result.registers.status() & STATUS_OVERFLOW


@cocotb.test()
async def word_without_credit_buffer_full(dut):
    env = ClusterEnv(dut, limit=40000)
    await env.start()
    source = EventSource(env.rng)

    # event buffer full behind a starved output, then a header with no credit
    env.set_policy(EVENT_CHANNEL, "starved")
    rest = await env.feed_until_stalled(EVENT_CHANNEL, event_stream(source, (50, 64, 30, 64, 64, 64, 64)))
    env.send_without_credit(EVENT_CHANNEL, header_word(0xEE, 300, 4), hold=24)
    await env.until(lambda: not env.sender.queues[EVENT_CHANNEL], 100, "word without credit sent")
    env.send_event(rest)
    env.set_policy(EVENT_CHANNEL, "free")
    await env.check()

    # the same on the service channel
    env.set_policy(SERVICE_CHANNEL, "starved")
    rest = await env.feed_until_stalled(SERVICE_CHANNEL, service_stream(0, 80))
    env.send_without_credit(SERVICE_CHANNEL, service_word(1, 0xFFC, 0xBAD), hold=24)
    await env.until(lambda: not env.sender.queues[SERVICE_CHANNEL], 100, "word without credit sent")
    env.send_service(rest)
    env.set_policy(SERVICE_CHANNEL, "free")
    result = await env.check()
    assert result.registers.counters["OVERFLOW_ERRORS"] == 2


@cocotb.test()
async def event_channel_starved(dut):
    env = ClusterEnv(dut, limit=30000)
    await env.start()
    source = EventSource(env.rng)
    env.send_event(event_stream(source, (10, 20)))
    await env.cycles(10)

    # service words keep passing while event credits are held back
    env.set_policy(EVENT_CHANNEL, "starved")
    env.send_event(event_stream(source, (64, 64, 100, 3, 0, 64)))
    env.send_service(service_stream(0, 40))
    await env.until(lambda: len(env.receiver.words[SERVICE_CHANNEL]) == 40, 3000, "service words")
    held = len(env.receiver.words[EVENT_CHANNEL])
    await env.cycles(300)
    assert len(env.receiver.words[EVENT_CHANNEL]) == held
    env.set_policy(EVENT_CHANNEL, "free")
    await env.check()


@cocotb.test()
async def service_channel_starved(dut):
    env = ClusterEnv(dut, limit=30000)

    # events keep flowing while service credits are held back from reset on
    env.set_policy(SERVICE_CHANNEL, "starved")
    await env.start()
    source = EventSource(env.rng)
    env.send_service(service_stream(0, 30))
    env.send_event(event_stream(source, (64, 1, 64, 1, 100, 0, 30, 64)))
    await env.until(lambda: not env.sender.queues[EVENT_CHANNEL], 5000, "event words sent")
    expected = len(env.expected().event_words)
    await env.until(lambda: len(env.receiver.words[EVENT_CHANNEL]) == expected, 3000, "event words")
    assert not env.receiver.words[SERVICE_CHANNEL]
    env.set_policy(SERVICE_CHANNEL, "free")
    await env.check()


@cocotb.test()
async def service_while_event_starved(dut):
    env = ClusterEnv(dut, limit=30000)

    # the input event buffer is full, yet service words pass in and out
    env.set_policy(EVENT_CHANNEL, "starved")
    await env.start()
    source = EventSource(env.rng)
    rest = await env.feed_until_stalled(EVENT_CHANNEL, event_stream(source, (64, 64, 64, 64, 64, 64, 10)), stall=50)
    sent = env.cycle
    env.send_service(service_stream(0, 24))
    await env.until(lambda: len(env.receiver.words[SERVICE_CHANNEL]) == 24, 400, "service words")
    assert not env.receiver.words[EVENT_CHANNEL]
    env.log.info(f"24 service words passed in {env.cycle - sent} cycles with the event input stalled")
    env.send_event(rest)
    env.set_policy(EVENT_CHANNEL, "free")
    await env.check()


@cocotb.test()
async def credits_past_eight(dut):
    env = ClusterEnv(dut, limit=20000)
    await env.start()
    source = EventSource(env.rng)
    await env.cycles(30)

    # one return past 8 on each channel at rest
    env.return_extra_credit(EVENT_CHANNEL)
    await env.cycles(4)
    env.return_extra_credit(SERVICE_CHANNEL)
    await env.cycles(4)
    result = await env.check()
    assert result.registers.counters["CREDIT_ERRORS"] == 2
    assert result.registers.status() & STATUS_CREDIT

    # returns every cycle while words pass, some kept with a word of their channel
    assert not await env.write(STATUS_ADDRESS, STATUS_CREDIT)
    env.send_event(event_stream(source, (20, 64, 3)))
    env.send_service(service_stream(0, 12))
    for _ in range(120):
        env.return_extra_credit(EVENT_CHANNEL)
        env.return_extra_credit(SERVICE_CHANNEL)
        await env.cycles(1)
    result = await env.check()
    assert result.registers.counters["CREDIT_ERRORS"] > 2


@cocotb.test()
async def random_credit_return(dut):
    env = ClusterEnv(dut, limit=60000)
    await env.start()
    source = EventSource(env.rng)
    for probability in (0.3, 0.05, 0.8):
        for channel in CHANNELS:
            env.set_policy(channel, "random", probability)
        sizes = [env.rng.choice((0, 1, 2, 8, 30, 63, 64, 65, 90)) for _ in range(12)]
        env.send_event(event_stream(source, sizes))
        env.send_service(service_stream(int(probability * 100), 20))
        await env.wait_sent(limit=40000)
        for channel in CHANNELS:
            env.set_policy(channel, "free")
        await env.check()
