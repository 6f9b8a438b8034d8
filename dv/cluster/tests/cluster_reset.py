import cocotb
from cluster_env import ClusterEnv
from cluster_stimulus import EventSource, event_stream, service_stream
from khb_cluster_model import COUNTERS, EVENT_CHANNEL, SERVICE_CHANNEL, STATUS_ADDRESS, STATUS_COMPRESSED


@cocotb.test()
async def reset_mid_traffic(dut):
    env = ClusterEnv(dut, limit=60000)
    await env.start()
    source = EventSource(env.rng)

    # free, slowed and starved output when the reset comes
    for policy in ("free", "random", "starved"):
        for channel in (EVENT_CHANNEL, SERVICE_CHANNEL):
            env.set_policy(channel, policy, 0.3)
        env.send_event(event_stream(source, (30, 64, 65, 0, 12, 100, 7)))
        env.send_service(service_stream(0, 20))
        await env.cycles(env.rng.randint(60, 400))
        reset = cocotb.start_soon(env.reset(cycles=env.rng.randint(2, 6), ready_delay=env.rng.randint(0, 20)))
        await env.cycles(1)
        first = await env.transfer(False, STATUS_ADDRESS)
        await reset
        assert first.cycle == env.reset_end
        assert (first.data, first.slverr) == (STATUS_COMPRESSED, False), f"STATUS {first.data:#x} after reset"
        assert await env.read(COUNTERS["EVENTS"]) == (0, False)
        for channel in (EVENT_CHANNEL, SERVICE_CHANNEL):
            env.set_policy(channel, "free")
        env.send_event(event_stream(source, (3, 64, 0, 66)))
        env.send_service(service_stream(50, 3))
        await env.check()
