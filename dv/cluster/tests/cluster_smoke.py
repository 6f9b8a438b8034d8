import cocotb
from cluster_env import ClusterEnv
from cluster_stimulus import EventSource, hit
from khb_cluster_model import service_word


@cocotb.test()
async def smoke(dut):
    env = ClusterEnv(dut, limit=20000)
    await env.start()
    source = EventSource(env.rng)

    # one cluster of three, a lone record and an empty event
    env.send_event(source.event(build=lambda crossing, window: [
        hit(4, 200, crossing), hit(5, 201, crossing, 0b0110, (0, 7, 8, 0)), hit(3, 199, crossing, 0b1000),
        hit(12, 7, crossing + 1),
    ]))
    env.send_event(source.event(size=0))
    env.send_service([service_word(1, 0x040, 0x1234), service_word(2, 0x0A0, 7)])
    for size in (5, 17, 40):
        env.send_event(source.event(size=size))
    env.send_service([service_word(1, 0x008, 1)])
    result = await env.check()
    assert len(result.events) == 5
    assert result.registers.counters["CLUSTERS"] > 0
