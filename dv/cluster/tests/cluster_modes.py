import cocotb
from cluster_env import ClusterEnv
from cluster_stimulus import EventSource, event_stream, service_stream
from khb_cluster_model import (
    CONTROL_ADDRESS,
    EVENT_CHANNEL,
    SERVICE_CHANNEL,
    STATUS_ADDRESS,
    STATUS_COMPRESSED,
    STATUS_PENDING,
    STATUS_READY,
    STATUS_STARTED,
)

SIZES = (0, 1, 2, 10, 40, 63, 64, 65, 100)


@cocotb.test()
async def bypass_switch(dut):
    env = ClusterEnv(dut, limit=80000)
    await env.start()
    source = EventSource(env.rng)

    # each change lands between back-to-back events, with the output free or slowed
    for round_number, mode in enumerate((0, 1, 0, 1, 0, 1)):
        policy = "free" if round_number < 2 else "random"
        for channel in (EVENT_CHANNEL, SERVICE_CHANNEL):
            env.set_policy(channel, policy, 0.4)
        words = event_stream(source, [env.rng.choice(SIZES) for _ in range(10)])
        env.send_event(words)
        env.send_service(service_stream(round_number * 10, 4))
        switch_at = env.rng.randint(len(words) // 4, 3 * len(words) // 4)
        await env.until(lambda: len(env.sender.queues[EVENT_CHANNEL]) <= len(words) - switch_at, 20000, "half sent")
        assert not await env.write(CONTROL_ADDRESS, mode)
        await env.wait_sent()
        for channel in (EVENT_CHANNEL, SERVICE_CHANNEL):
            env.set_policy(channel, "free")
        result = await env.check()
        modes = [event.compressed for event in result.events[-10:]]
        assert modes[-1] == bool(mode), f"round {round_number}: last event not in the new mode"
        assert modes == sorted(modes, reverse=not mode), f"round {round_number}: modes {modes}"


@cocotb.test()
async def mode_change_pending(dut):
    env = ClusterEnv(dut, limit=40000)
    await env.start()
    source = EventSource(env.rng)
    base = STATUS_READY | STATUS_STARTED

    # at rest the request waits for the next header
    assert not await env.write(CONTROL_ADDRESS, 0)
    assert await env.read(STATUS_ADDRESS) == (base | STATUS_COMPRESSED | STATUS_PENDING, False)
    env.send_event(event_stream(source, (5, 70)))
    result = await env.check()
    assert not any(event.compressed for event in result.events)
    assert await env.read(STATUS_ADDRESS) == (base, False)
    assert not await env.write(CONTROL_ADDRESS, 1)
    env.send_event(event_stream(source, (5,)))
    await env.check()

    # with both contexts held behind a starved output the change stays pending
    env.set_policy(EVENT_CHANNEL, "starved")
    rest = await env.feed_until_stalled(EVENT_CHANNEL, event_stream(source, (64, 64, 64, 64, 30)))
    assert not await env.write(CONTROL_ADDRESS, 0)
    await env.cycles(100)
    assert await env.read(STATUS_ADDRESS) == (base | STATUS_COMPRESSED | STATUS_PENDING, False)
    env.send_event(rest)
    env.set_policy(EVENT_CHANNEL, "free")
    result = await env.check()
    assert not result.events[-1].compressed
    assert await env.read(STATUS_ADDRESS) == (base, False)
