import cocotb

from scenario import (
    ADDRESS_CROSSINGS_LOST,
    ADDRESS_LATENCY,
    ADDRESS_RUN_CAP_DROPS,
    ADDRESS_TRIGGERS_ACCEPTED,
    ADDRESS_TRIGGERS_LOST,
    report,
    started,
    trigger_crossing,
)
from traffic import Traffic, random_drain, random_payload, uniform_rates
from words import CHANNEL_EVENT, NUM_COLUMNS, NUM_SLOTS, PHASES

EVENT_LATENCY_TARGET = 48


def fill_crossing(env, crossing, per_column):
    for column in range(NUM_COLUMNS):
        for _ in range(per_column):
            env.columns.send(column, random_payload(env.random), stamp=crossing % NUM_SLOTS)


@cocotb.test()
async def busy_crossing_before_slot(dut):
    env = await started(dut, "busy_crossing_before_slot", 60000, latency=500, window=1)
    bench = env.bench
    random_drain(env, CHANNEL_EVENT, 0.7)

    # 640 records of one crossing, more than can be copied in the crossings left before its slot returns
    target = env.crossings_since_reset(bench.cycle) + 1
    await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= target, 4 * PHASES, "target crossing")
    fill_crossing(env, target, 40)
    env.expect_unpredictable([ADDRESS_RUN_CAP_DROPS],
                             "the slot deadline can end the copy before it reaches the cap, and the records past "
                             "the cap that were never reached may or may not count as cap drops")
    await bench.wait_until(env.columns.idle, 200 * PHASES, "records of the busy crossing taken")
    await trigger_crossing(env, target, phase=0)
    await env.drain(8000)

    event = env.events.events[-1]
    cap_drops = (await env.read(ADDRESS_RUN_CAP_DROPS)).read_data
    lost = (await env.read(ADDRESS_CROSSINGS_LOST)).read_data
    report(env, f"{len(event.records)} of 640 records delivered, truncated {event.summary.truncated:#06x}, "
                f"cap drops {cap_drops}, crossings lost {lost}")
    bench.check(len(event.records) <= 256, f"{len(event.records)} records past the run cap")
    bench.check(event.summary.truncated != 0, "no truncation bit for a crossing that could not be copied")
    await env.finish()


@cocotb.test()
async def trigger_after_512(dut):
    env = await started(dut, "trigger_after_512", 30000, latency=20, window=1,
                        setup=lambda env: env.receiver.withhold(CHANNEL_EVENT))
    bench = env.bench

    # two triggers on the same slot number, the first still queued when the second arrives
    first = env.crossings_since_reset(bench.cycle) + 2
    for crossing in (first, first + NUM_SLOTS):
        await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= crossing, 600 * PHASES,
                               f"crossing {crossing}")
        for column in (1, 7, 12):
            env.columns.send(column, random_payload(env.random))
        await trigger_crossing(env, crossing, phase=5)
    await bench.wait_crossings(30)
    env.receiver.withhold(CHANNEL_EVENT, False)
    await env.drain(4000)

    crossings = [event.header.crossing for event in env.events.events]
    counts = [len(event.records) for event in env.events.events]
    report(env, f"events of crossings {crossings} with {counts} records")
    bench.check(len(env.events.events) == 2, f"{len(env.events.events)} events, expected 2")
    await env.finish()


@cocotb.test()
async def latency_raise_holds_trigger(dut):
    env = await started(dut, "latency_raise_holds_trigger", 40000, latency=10, window=4)
    bench = env.bench
    traffic = Traffic(env, uniform_rates(3.0))
    traffic.start()
    await bench.wait_crossings(16)

    # trigger on the crossing at the pointer, then hold the pointer for 190 crossings
    env.triggers.fire(phase=1, cycle=bench.cycle)
    await bench.wait_until(lambda: env.triggers.pending() == 0, 16, "trigger sent")
    await env.write(ADDRESS_LATENCY, 200)
    await bench.wait_crossings(4)

    # triggers while the pointer holds find their crossing taken
    for _ in range(6):
        env.triggers.fire(phase=env.random.randrange(PHASES))
        await bench.wait_crossings(10)
    await bench.wait_crossings(150)
    for _ in range(4):
        env.triggers.fire(phase=env.random.randrange(PHASES))
        await bench.wait_crossings(3)

    traffic.stop()
    await env.drain(8000)
    accepted = (await env.read(ADDRESS_TRIGGERS_ACCEPTED)).read_data
    lost = (await env.read(ADDRESS_TRIGGERS_LOST)).read_data
    report(env, f"triggers accepted {accepted}, lost {lost}, events {len(env.events.events)}")
    bench.check(accepted == len(env.events.events), f"{len(env.events.events)} events for {accepted} triggers")
    await env.finish()


@cocotb.test()
async def descriptors_long_stall(dut):
    env = await started(dut, "descriptors_long_stall", 60000, latency=20, window=4)
    bench = env.bench
    traffic = Traffic(env, uniform_rates(5.0))
    traffic.start()
    await bench.wait_crossings(24)

    # windows of 4 end to end, so the queued triggers cover 128 crossings, while the event channel stalls
    env.receiver.withhold(CHANNEL_EVENT)
    start = env.crossings_since_reset(bench.cycle) + 1
    for index in range(40):
        env.triggers.fire(phase=env.random.randrange(PHASES), cycle=env.crossing_cycle(start + 4 * index))
    await bench.wait_crossings(600)
    env.receiver.withhold(CHANNEL_EVENT, False)
    traffic.stop()
    await env.drain(30000)

    accepted = (await env.read(ADDRESS_TRIGGERS_ACCEPTED)).read_data
    lost = (await env.read(ADDRESS_CROSSINGS_LOST)).read_data
    flagged = sum(1 for event in env.events.events if event.summary.crossing_lost or event.summary.truncated)
    report(env, f"{len(env.events.events)} events for {accepted} triggers, crossings lost {lost}, "
                f"{flagged} events truncated or with a lost crossing")
    bench.check(len(env.events.events) == accepted, f"{len(env.events.events)} events for {accepted} triggers")
    # 32 windows of 4 crossings hold more records than the event buffer, so copies are held past their deadlines
    marked = sum(1 for event in env.events.events if event.summary.crossing_lost)
    bench.check(marked == 0 and lost == 0, f"{marked} events with a lost crossing, CROSSINGS_LOST {lost}")
    await env.finish()


@cocotb.test()
async def dense_crossing_header(dut):
    env = await started(dut, "dense_crossing_header", 30000, latency=60, window=1)
    bench = env.bench

    # 208 records in one crossing, header must still leave within the target
    target = env.crossings_since_reset(bench.cycle) + 1
    await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= target, 4 * PHASES, "target crossing")
    fill_crossing(env, target, 13)
    await bench.wait_until(env.columns.idle, 60 * PHASES, "records of the dense crossing taken")
    await trigger_crossing(env, target, phase=0)
    await env.drain(4000)

    event = env.events.events[-1]
    raw, own = env.latency_summary()
    report(env, f"{len(event.records)} records, header latency {raw} cycles")
    bench.check(len(event.records) == 208, f"{len(event.records)} records delivered, 208 sent")
    bench.check(raw <= EVENT_LATENCY_TARGET, f"header latency {raw} cycles")
    await env.finish()
