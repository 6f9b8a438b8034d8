import math
import random

import cocotb
from cocotb.triggers import FallingEdge

from cluster_env import ClusterEnv
from cluster_stimulus import EventSource
from khb_cluster_model import (
    EVENT_CHANNEL,
    RECORD,
    SERVICE_CHANNEL,
    header_word,
    make_record,
    record_word,
    service_word,
    summary_word,
    word_type,
)

SERVICE_REPORT = 2
NUM_COLUMNS = 16
REGIONS = 2048
NUM_SLOTS = 512

# target figures
STEADY_RATE = 1.0
MIX_RATE = 0.5
HEADER_LATENCY = 8
COMPRESSION = 0.5
SERVICE_WAIT = 64

# compression workload
RECORDS_PER_CROSSING = 4
TRIGGER_INTERVAL = 40
WINDOW = 4
LATENCY = 500
CLUSTER_SIZES = (1, 2, 3, 4)
CLUSTER_WEIGHTS = (0.4, 0.3, 0.2, 0.1)
HIT_COUNTS = (1, 2, 3, 4)
HIT_WEIGHTS = (0.4, 0.3, 0.2, 0.1)


class PortLog:
    def __init__(self, env):
        self.env = env
        self.words = {EVENT_CHANNEL: [], SERVICE_CHANNEL: []}
        cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            if self.env.in_reset or not int(dut.in_valid.value) or not int(dut.in_ready.value):
                continue
            self.words[int(dut.in_channel.value)].append((self.env.cycle, int(dut.in_data.value)))


def target(env, text):
    env.log.info(f"target: {text}")


def poisson(rng, mean):
    limit = math.exp(-mean)
    count = 0
    product = rng.random()
    while product > limit:
        count += 1
        product *= rng.random()
    return count


def workload_crossing(rng, crossing):
    records = []
    mean_size = sum(size * weight for size, weight in zip(CLUSTER_SIZES, CLUSTER_WEIGHTS))
    for _ in range(poisson(rng, RECORDS_PER_CROSSING / mean_size)):
        size = rng.choices(CLUSTER_SIZES, CLUSTER_WEIGHTS)[0]
        column = rng.randrange(NUM_COLUMNS - 1)
        region = rng.randrange(REGIONS - 1)
        block = [(column + dc, region + dr) for dc in (0, 1) for dr in (0, 1)]
        for place_column, place_region in rng.sample(block, size):
            hits = rng.choices(HIT_COUNTS, HIT_WEIGHTS)[0]
            pixels = rng.sample(range(4), hits)
            hit_map = sum(1 << pixel for pixel in pixels)
            tots = [rng.randrange(1, 16) if pixel in pixels else 0 for pixel in range(4)]
            records.append(record_word(make_record(place_region, hit_map, tots, crossing % NUM_SLOTS), place_column))
    return records


def workload_events(rng, crossings):
    stored = [workload_crossing(rng, crossing) for crossing in range(crossings)]
    events = []
    tag = 0
    for trigger in range(crossings - WINDOW):
        if rng.random() >= 1 / TRIGGER_INTERVAL:
            continue
        records = []
        for crossing in range(trigger, trigger + WINDOW):
            # the order within one crossing follows the reader's walk over the banks
            walk = list(stored[crossing])
            rng.shuffle(walk)
            records += walk
        crossing = trigger % NUM_SLOTS
        events.append([header_word(tag, crossing, WINDOW), summary_word(tag, len(records))] + records)
        tag = (tag + 1) % 256
    return events


def event_steady_span(log, skip_words):
    cycles = [cycle for cycle, _ in log.words[EVENT_CHANNEL]][skip_words:]
    span = cycles[-1] - cycles[0] + 1
    return len(cycles), span


async def measure_stream(dut, name, sizes, rate):
    env = ClusterEnv(dut, limit=40000)
    await env.start()
    log = PortLog(env)
    source = EventSource(env.rng)
    for size in sizes:
        env.send_event(source.event(size=size))
    await env.check()

    # the first two events fill the pipeline
    words, span = event_steady_span(log, sum(size + 2 for size in sizes[:2]))
    waits = span - words
    measured = words / span
    target(env, f"throughput, {name}: {measured:.3f} input words per cycle, {words} words in {span} cycles "
                f"after the first two events, {waits} cycles without a word")
    if rate == STEADY_RATE:
        assert waits == 0, f"the sender waited {waits} cycles for a credit in a steady stream of {name}"
    else:
        assert measured >= rate, f"{measured:.3f} input words per cycle for {name}, at least {rate} expected"


@cocotb.test()
async def throughput_1(dut):
    await measure_stream(dut, "events of 1 record", [1] * 150, STEADY_RATE)


@cocotb.test()
async def throughput_8(dut):
    await measure_stream(dut, "events of 8 records", [8] * 60, STEADY_RATE)


@cocotb.test()
async def throughput_32(dut):
    await measure_stream(dut, "events of 32 records", [32] * 24, STEADY_RATE)


@cocotb.test()
async def throughput_64(dut):
    await measure_stream(dut, "events of 64 records", [64] * 14, STEADY_RATE)


@cocotb.test()
async def throughput_mix_64_1(dut):
    await measure_stream(dut, "alternating events of 64 and 1 records", [64, 1] * 12, MIX_RATE)


@cocotb.test()
async def header_latency(dut):
    env = ClusterEnv(dut, limit=40000)
    await env.start()
    log = PortLog(env)
    source = EventSource(env.rng)
    worst = {}
    for size in (0, 1, 2, 5, 8, 17, 33, 63, 64, 65) * 2:
        words = source.event(size=size)
        first_out = len(env.receiver.words[EVENT_CHANNEL])
        first_in = len(log.words[EVENT_CHANNEL])
        env.send_event(words)
        await env.wait_sent()
        await env.until(lambda: len(env.receiver.words[EVENT_CHANNEL]) > first_out, 400, f"header of {size}")
        await env.until(lambda: env.cycle - env.last_output > 16, 1000, f"event of {size} sent")

        # counted from the last announced record, or the summary of an empty event
        last_in = log.words[EVENT_CHANNEL][first_in + len(words) - 1][0]
        header_out = env.receiver.word_cycles[EVENT_CHANNEL][first_out]
        latency = header_out - last_in
        worst[size] = max(worst.get(size, latency), latency)
    await env.check()
    figures = ", ".join(f"{size}: {latency}" for size, latency in sorted(worst.items()))
    target(env, f"header latency, cycles from the last announced record to the header by records per event: {figures}")
    late = {size: latency for size, latency in worst.items() if latency > HEADER_LATENCY}
    assert not late, f"headers later than {HEADER_LATENCY} cycles: {late}"


@cocotb.test()
async def compression(dut):
    env = ClusterEnv(dut, limit=60000)
    await env.start()
    rng = random.Random(40004)
    events = workload_events(rng, 4000)
    for words in events:
        env.send_event(words)
    await env.check()

    records_in = sum(len(words) - 2 for words in events)
    payload_out = sum(word_type(word) == RECORD for word in env.receiver.words[EVENT_CHANNEL])
    ratio = payload_out / records_in
    target(env, f"compression: {payload_out} payload words out for {records_in} record words in, ratio {ratio:.3f}, "
                f"{len(events)} events of the loss traffic (latency {LATENCY}, window {WINDOW})")
    assert ratio <= COMPRESSION, f"payload words out are {ratio:.3f} of the record words in"


@cocotb.test()
async def service_wait(dut):
    env = ClusterEnv(dut, limit=60000)
    await env.start()
    log = PortLog(env)
    source = EventSource(env.rng)

    # events of 0 and 1 records leave as many words as they bring and keep the event channel full
    for _ in range(900):
        env.send_event(source.event(size=env.rng.choice((0, 1, 1))))
    service = []
    for burst in range(6):
        await env.cycles(300)
        words = [service_word(SERVICE_REPORT, 0x040 + 4 * (index % 12), burst << 8 | index) for index in range(25)]
        env.send_service(words)
        service += words
    await env.check()

    sent = [cycle for cycle, _ in log.words[SERVICE_CHANNEL]]
    seen = env.receiver.word_cycles[SERVICE_CHANNEL]
    assert len(sent) == len(seen) == len(service), f"{len(sent)} service words in, {len(seen)} out"
    waits = [out_cycle - in_cycle for in_cycle, out_cycle in zip(sent, seen)]
    event_cycles = env.receiver.word_cycles[EVENT_CHANNEL]
    start, end = sent[0], seen[-1]
    busy = sum(start <= cycle <= end for cycle in event_cycles + seen) / (end - start + 1)
    target(env, f"service wait: at most {max(waits)} cycles, mean {sum(waits) / len(waits):.1f}, over {len(waits)} "
                f"service words in report passes of 25, output link busy in {busy:.1%} of those cycles")
    assert max(waits) <= SERVICE_WAIT, f"a service word waited {max(waits)} cycles"
