import cocotb
from cluster_env import ClusterEnv
from cluster_stimulus import COLUMNS, REGIONS, EventSource, clustered_hits, event_words, hit, random_hit
from khb_cluster_model import CONTEXT_RECORDS, EVENT_CHANNEL, service_word


def corner_hits(rng, crossing, column, region, center=True):
    records = []
    for column_step in (-1, 0, 1):
        for region_step in (-1, 0, 1):
            if not center and column_step == region_step == 0:
                continue
            near_column = column + column_step
            near_region = region + region_step
            if 0 <= near_column < COLUMNS and 0 <= near_region < REGIONS:
                records.append(random_hit(rng, near_column, near_region, crossing))
    rng.shuffle(records)
    return records


@cocotb.test()
async def array_edges(dut):
    env = ClusterEnv(dut, limit=40000)
    await env.start()
    rng = env.rng
    source = EventSource(rng, start=505)
    corners = [(0, 0), (15, 2047), (0, 2047), (15, 0), (0, 1000), (15, 1000), (7, 0), (7, 2047)]

    # full windows around seeds on the edges, seed first and seed last
    for column, region in corners:
        def seed_first(crossing, window, column=column, region=region):
            return [random_hit(rng, column, region, crossing)] + corner_hits(rng, crossing, column, region, False)

        def seed_last(crossing, window, column=column, region=region):
            return corner_hits(rng, crossing, column, region, False) + [random_hit(rng, column, region, crossing)]

        env.send_event(source.event(build=seed_first))
        env.send_event(source.event(build=seed_last, window=rng.randint(1, 4)))

    # opposite edges never join
    def no_wrap(crossing, window):
        pairs = [((0, 5), (15, 5)), ((15, 5), (0, 6)), ((3, 0), (3, 2047)), ((4, 2047), (5, 0)), ((0, 0), (15, 2047))]
        return [hit(column, region, crossing) for pair in pairs for column, region in pair]

    env.send_event(source.event(build=no_wrap))

    # every corner at once, with stamps wrapping past 511
    for number in range(4):
        crossing = 509 + number
        records = []
        for column, region in corners:
            records += corner_hits(rng, (crossing + rng.randrange(4)) % 512, column, region)
        rng.shuffle(records)
        env.send_event(event_words(200 + number, crossing, 4, records[:CONTEXT_RECORDS]))
    result = await env.check()
    assert result.registers.counters["RAW_FIELDS"] == 0


@cocotb.test()
async def duplicate_positions(dut):
    env = ClusterEnv(dut, limit=40000)
    await env.start()
    rng = env.rng
    source = EventSource(rng)

    # the same record twice, a seed position filled twice, a member position filled in every seed
    def repeats(crossing, window):
        same = hit(6, 600, crossing)
        return [same, same, hit(6, 601, crossing), hit(6, 601, crossing), hit(6, 601, crossing), hit(6, 602, crossing)]

    env.send_event(source.event(build=repeats))

    # dense events on a 3 x 3 area, so most positions are taken several times
    for size in (9, 20, 40, 64):
        def dense(crossing, window, size=size):
            return [random_hit(rng, 8 + rng.randint(-1, 1), 300 + rng.randint(-1, 1), crossing) for _ in range(size)]

        env.send_event(source.event(build=dense))

    # a single position only
    env.send_event(source.event(build=lambda crossing, window: [hit(0, 0, crossing, 0b1111)] * 64))
    result = await env.check()
    assert result.registers.counters["CLUSTERS"] >= 64 + 2


@cocotb.test()
async def mixed_stamps(dut):
    env = ClusterEnv(dut, limit=40000)
    await env.start()
    rng = env.rng
    source = EventSource(rng, start=500)

    # one area, every offset of the window and stamps beyond it
    for window in (1, 2, 3, 4):
        for size in (8, 30, 64):
            def mixed(crossing, window, size=size):
                records = []
                for _ in range(size):
                    offset = rng.randrange(window) if rng.random() < 0.8 else rng.randrange(window, 512)
                    records.append(random_hit(rng, 3 + rng.randint(-1, 1), 2046 + rng.randint(0, 1), crossing + offset))
                return records

            env.send_event(source.event(build=mixed, window=window))
    result = await env.check()
    assert result.registers.counters["RAW_FIELDS"] > 0


@cocotb.test()
async def event_sizes(dut):
    env = ClusterEnv(dut, limit=60000)
    await env.start()
    source = EventSource(env.rng)
    sizes = [0, 1, 64, 65, 0, 2, 63, 66, 100, 127, 128, 129, 1, 192, 200, 255, 256, 64, 256, 0]
    for number, size in enumerate(sizes):
        env.send_event(source.event(size=size))
        if number % 4 == 0:
            env.send_service([service_word(1, number, size)])
    result = await env.check()
    assert result.registers.counters["OVERFLOW_RECORDS"] == sum(max(0, size - CONTEXT_RECORDS) for size in sizes)
    assert result.registers.counters["EVENTS"] == len(sizes)


async def raw_at_every_position(dut, outside_window):
    env = ClusterEnv(dut, limit=120000)
    await env.start()
    rng = env.rng
    source = EventSource(rng)
    events = 0

    # a slowed output keeps the previous event on the link while the next one arrives
    for size in (1, 64, 65):
        env.set_policy(EVENT_CHANNEL, "random", 0.7)
        for position in range(size):
            def build(crossing, window, size=size, position=position):
                records = clustered_hits(rng, size, crossing, window)
                column = rng.randrange(COLUMNS)
                region = rng.randrange(REGIONS)
                if outside_window:
                    stamp = crossing + window + rng.randrange(512 - window)
                    records[position] = random_hit(rng, column, region, stamp)
                else:
                    records[position] = random_hit(rng, column, region, crossing, uncorrectable=True)
                return records

            env.send_event(source.event(build=build))
            events += 1
        await env.wait_sent(limit=60000)
        env.set_policy(EVENT_CHANNEL, "free")
        result = await env.check()
    assert result.registers.counters["RAW_FIELDS"] == events


@cocotb.test()
async def raw_flag_positions(dut):
    await raw_at_every_position(dut, outside_window=False)


@cocotb.test()
async def raw_stamp_positions(dut):
    await raw_at_every_position(dut, outside_window=True)


@cocotb.test()
async def empty_events(dut):
    env = ClusterEnv(dut, limit=30000)
    await env.start()
    source = EventSource(env.rng)

    # back to back, between full events, and last in the run
    for _ in range(12):
        env.send_event(source.event(size=0))
    await env.check()
    for size in (64, 0, 0, 70, 0, 1, 0, 0, 0, 33, 0):
        env.send_event(source.event(size=size))
    for _ in range(6):
        env.send_event(source.event(size=0))
    result = await env.check()
    empty = sum(1 for event in result.events if event.announced == 0)
    assert empty == 12 + 7 + 6
    assert result.registers.counters["EMPTY_FIELDS"] == 0


@cocotb.test()
async def overflow_behind_context(dut):
    env = ClusterEnv(dut, limit=40000)
    await env.start()
    rng = env.rng
    source = EventSource(rng)

    # flagged records among the overflow, and a small event right behind each long one
    sizes = (66, 67, 80, 129)
    for size in sizes:
        def build(crossing, window, size=size):
            records = clustered_hits(rng, size, crossing, window)
            for index in (CONTEXT_RECORDS, size - 1):
                records[index] = hit(rng.randrange(COLUMNS), rng.randrange(REGIONS), crossing, uncorrectable=True)
            return records

        env.send_event(source.event(build=build))
        env.send_event(source.event(size=3))
    result = await env.check()
    assert result.registers.counters["OVERFLOW_RECORDS"] == sum(size - CONTEXT_RECORDS for size in sizes)
    assert result.registers.counters["RAW_FIELDS"] == 2 * len(sizes)
