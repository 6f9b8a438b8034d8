import cocotb

from model import Decision
from scenario import (
    ADDRESS_CROSSINGS_LOST,
    ADDRESS_EVENTS_SENT,
    ADDRESS_ID,
    ADDRESS_LATENCY,
    ADDRESS_TRIGGERS_ACCEPTED,
    ADDRESS_TRIGGERS_LOST,
    ADDRESS_UNCORRECTABLE,
    ADDRESS_WINDOW,
    quota_address,
    refused_address,
    report,
    started,
)
from traffic import Traffic, TriggerTraffic, random_payload, uniform_rates
from upsets import DOUBLE, Upsets, code_of, memory_handle
from words import CHANNEL_EVENT, NUM_COLUMNS, NUM_SLOTS, PHASES

EVENT_LATENCY_TARGET = 48
UPSET_LINK3 = 7


async def wait_pointer_running(env, latency):
    bench = env.bench
    await bench.wait_until(lambda: env.timeline.trigger_pointer(env.crossings_since_reset(bench.cycle)) >= 0,
                           (latency + 8) * PHASES, "trigger pointer running")


def keep_backlogged(env, columns, depth=6):
    def hook():
        if env.bench.ready and not env.bench.in_reset:
            for column in columns:
                while env.columns.backlog(column) < depth:
                    env.columns.send(column, random_payload(env.random))

    return hook


def dense_records(env, first, count, per_crossing=5):
    def hook():
        bench = env.bench
        if bench.phase_of(bench.cycle + 1) != 0:
            return
        current = env.crossings_since_reset(bench.cycle + 1)
        if current < first:
            return
        for _ in range(per_crossing):
            crossing = env.random.randrange(first, min(first + count, current + 1))
            env.columns.send(env.random.randrange(NUM_COLUMNS), random_payload(env.random),
                             stamp=crossing % NUM_SLOTS)

    return hook


@cocotb.test()
async def trigger_bursts(dut):
    env = await started(dut, "trigger_bursts", 60000, latency=500, window=4)
    bench = env.bench
    traffic = Traffic(env, uniform_rates(4.0))
    traffic.start()
    await wait_pointer_running(env, 500)

    # back-to-back triggers, one per crossing
    results = []
    for burst in (2, 6, 32):
        first = len(env.latencies)
        start = env.crossings_since_reset(bench.cycle) + 1
        for offset in range(burst):
            env.triggers.fire(phase=env.random.randrange(PHASES), cycle=env.crossing_cycle(start + offset))
        await bench.wait_until(lambda: len(env.latencies) >= first + burst, (burst + 120) * 8 * PHASES,
                               f"events of the burst of {burst}")
        measured = env.latencies[first:]
        raw = max(value for _, value, _ in measured)
        own = max(value for _, _, value in measured)
        results.append((burst, raw, own))
        report(env, f"burst of {burst}: header latency max {raw} cycles, {own} cycles after the link freed")

    traffic.stop()
    await env.drain(8000)
    for burst, _, own in results:
        bench.check(own <= EVENT_LATENCY_TARGET, f"burst of {burst}: header {own} cycles after the link freed")
    await env.finish()


@cocotb.test()
async def all_columns_saturated(dut):
    env = await started(dut, "all_columns_saturated", 90000, latency=500, window=1)
    bench = env.bench
    saturated = 200
    triggers = TriggerTraffic(env, 1 / 10)
    hook = keep_backlogged(env, range(NUM_COLUMNS))
    bench.cycle_hooks.append(hook)
    await bench.wait_crossings(4)
    first_take = len(env.takes)
    await bench.wait_crossings(saturated)
    taken = len(env.takes) - first_take
    bench.cycle_hooks.remove(hook)

    await wait_pointer_running(env, 500)
    triggers.start()
    await bench.wait_crossings(saturated + 10)
    triggers.stop()
    await env.drain(10000)
    rate = taken / saturated
    raw, own = env.latency_summary()
    report(env, f"admitted {rate:.2f} records per crossing with every column backlogged, header latency max {raw}")
    bench.check(rate >= 4.75, f"admission rate {rate:.2f} per crossing below the isolation load of 4.75")
    bench.check(own <= EVENT_LATENCY_TARGET, f"header latency {own} cycles")
    await env.finish()


@cocotb.test()
async def credits_withheld(dut):
    env = await started(dut, "credits_withheld", 120000, latency=500, window=1)
    bench = env.bench
    traffic = Traffic(env, uniform_rates(0.5))
    traffic.start()

    # the first crossings to be triggered get dense, so that their copies overflow the event buffer
    dense = env.crossings_since_reset(bench.cycle) + 2
    hook = dense_records(env, dense, 40)
    bench.cycle_hooks.append(hook)
    await bench.wait_crossings(240)
    bench.cycle_hooks.remove(hook)
    await wait_pointer_running(env, 500)
    await bench.wait_until(lambda: env.timeline.trigger_pointer(env.crossings_since_reset(bench.cycle)) >= dense,
                           600 * PHASES, "dense crossings closing")

    # a trigger every crossing while the receiver returns no event credit
    env.receiver.withhold(CHANNEL_EVENT)
    triggers = TriggerTraffic(env, 1.0)
    triggers.start()
    await bench.wait_crossings(600)
    triggers.stop()
    env.receiver.withhold(CHANNEL_EVENT, False)

    traffic.stop()
    await env.drain(40000)
    accepted = (await env.read(ADDRESS_TRIGGERS_ACCEPTED)).read_data
    lost = (await env.read(ADDRESS_TRIGGERS_LOST)).read_data
    sent = (await env.read(ADDRESS_EVENTS_SENT)).read_data
    crossings_lost = (await env.read(ADDRESS_CROSSINGS_LOST)).read_data
    report(env, f"triggers accepted {accepted} lost {lost}, events {len(env.events.events)}, "
                f"crossings lost {crossings_lost}")
    bench.check(len(env.events.events) == accepted == sent, f"{len(env.events.events)} events for {accepted} triggers")
    # copies that outlive their slots are held, so every event carries all of its admitted records
    marked = sum(1 for event in env.events.events if event.summary.crossing_lost)
    bench.check(marked == 0 and crossings_lost == 0, f"{marked} events with a lost crossing, CROSSINGS_LOST "
                                                     f"{crossings_lost}")
    await env.finish()


@cocotb.test()
async def trigger_queue_full(dut):
    env = await started(dut, "trigger_queue_full", 40000, latency=20, window=1)
    bench = env.bench
    traffic = Traffic(env, uniform_rates(2.0))
    await bench.wait_crossings(24)

    # empty events of two words, so the eight credits already returned let four finish before the queue fills
    env.receiver.withhold(CHANNEL_EVENT)
    triggers = TriggerTraffic(env, 1.0)
    triggers.start()
    await bench.wait_crossings(60)
    traffic.start()
    await bench.wait_crossings(40)
    triggers.stop()
    env.receiver.withhold(CHANNEL_EVENT, False)
    traffic.stop()
    await env.drain(20000)

    accepted = (await env.read(ADDRESS_TRIGGERS_ACCEPTED)).read_data
    lost = (await env.read(ADDRESS_TRIGGERS_LOST)).read_data
    report(env, f"triggers accepted {accepted} lost {lost}, events {len(env.events.events)}")
    bench.check(len(env.events.events) == accepted, f"{len(env.events.events)} events for {accepted} triggers")
    await env.finish()


@cocotb.test()
async def quota_change_pool_full(dut):
    env = await started(dut, "quota_change_pool_full", 80000, latency=500, window=1, threshold=7)
    bench = env.bench
    upsets = Upsets(env)
    cocotb.start_soon(env.poll_status(4))

    # take bank 3 out of service so that the pool can fill
    upsets.double_in_data("link3", 100, low=4)
    env.expect_unpredictable([ADDRESS_UNCORRECTABLE + 4 * UPSET_LINK3],
                             "every read or pop of the bad link word counts until the bank is out of service")
    traffic = Traffic(env, [0.0] * NUM_COLUMNS)
    for column, count in ((0, 2), (1, 2), (2, 1), (3, 1)):
        traffic.every_crossing(column, count)
    traffic.start()
    triggers = TriggerTraffic(env, 1 / 40)
    await bench.wait_until(lambda: env.quarantined & 0x8, 400 * PHASES, "bank 3 quarantined")
    await wait_pointer_running(env, 500)
    triggers.start()

    # the pool is full once the hot columns are refused
    refused_before = 0
    for _ in range(40):
        refused_before = (await env.read(refused_address(0))).read_data
        if refused_before >= 20:
            break
        await bench.wait_crossings(8)

    # quota below the usage of a hot column, then a quiet column asks for its reserve
    await env.write(quota_address(0), 40)
    await bench.wait_crossings(20)
    for _ in range(48):
        env.columns.send(9, random_payload(env.random))
    await bench.wait_crossings(20)
    await env.write(quota_address(0), 4096)
    await env.write(quota_address(1), 0)
    await bench.wait_crossings(20)

    traffic.stop()
    triggers.stop()
    await env.drain(20000)
    refused_after = (await env.read(refused_address(0))).read_data
    refused_quiet = (await env.read(refused_address(9))).read_data
    report(env, f"hot column refusals {refused_before} before and {refused_after} after the quota change")
    bench.check(refused_before >= 20, "pool never filled")
    bench.check(refused_quiet == 0, f"column 9 refused {refused_quiet} records inside its reserve")
    found = (await env.read(ADDRESS_UNCORRECTABLE + 4 * UPSET_LINK3)).read_data
    bench.check(found >= 1, "the bad link word of bank 3 was never counted uncorrectable")
    await env.finish()


@cocotb.test()
async def release_meets_admission(dut):
    env = await started(dut, "release_meets_admission", 60000, latency=12, window=2, threshold=4)
    bench = env.bench

    # column 0 hovers at its reserve, so its releases meet its admissions
    traffic = Traffic(env, [0.0] + [0.05] * (NUM_COLUMNS - 1))
    traffic.every_crossing(0, 5)
    traffic.start()
    triggers = TriggerTraffic(env, 1 / 5)
    triggers.start()
    await bench.wait_crossings(600)
    traffic.stop()
    triggers.stop()
    await env.drain(6000)
    await bench.wait_crossings(16)

    # a single column then fills the pool, exactly 64 + 1536 records fit at threshold 4
    await env.write(ADDRESS_LATENCY, 500)
    await env.write(ADDRESS_WINDOW, 1)
    await bench.wait_crossings(2)
    taken_before = env.columns.taken_count[5]
    refused_before = (await env.read(refused_address(5))).read_data
    flood = Traffic(env, [0.0] * NUM_COLUMNS)
    flood.every_crossing(5, 6)
    flood.start()
    await bench.wait_crossings(300)
    flood.stop()
    await bench.wait_until(env.columns.idle, 400, "flood taken")

    # the last decisions reach the counter a few cycles after their credits
    await bench.cycles(16)
    taken = env.columns.taken_count[5] - taken_before
    refused = (await env.read(refused_address(5))).read_data - refused_before
    report(env, f"column 5 took {taken} records in the flood, refused {refused}")
    bench.check(taken - refused == 1600, f"column 5 admitted {taken - refused}, expected 1600")
    await env.finish()


# admitted records of columns 0 to 3 filling a pool of 2,048 one after the other at threshold 7, from
# held < free x 8 with held the records above the reserve
RESERVE = 64
FILL_ORDER = ((0, RESERVE + 1821), (1, RESERVE + 202), (2, RESERVE + 23), (3, RESERVE + 2))
FILL_EXTRA = 3
POOL_THREE_BANKS = 2048
QUOTA_LOWERED = 1000
OFF_COLUMN = 5
QUIET_COLUMN = 4
EARLY_COLUMN = 6


def shared_stored(env):
    status, value, _ = code_of("shared").decode(int(memory_handle(env.dut, "shared", 0).value))
    return status, value


async def decided(env, sends, what):
    """Sends ``count`` records on each column of ``sends`` and returns the model's admitted count per column."""
    bench = env.bench
    first = len(env.takes)
    for column, count in sends:
        for _ in range(count):
            env.columns.send(column, random_payload(env.random))
    total = sum(count for _, count in sends)
    await bench.wait_until(env.columns.idle, (total // 2 + 64) * PHASES, f"{what} taken")
    await bench.cycles(16)
    for column, _ in sends:
        await env.read(refused_address(column))
    takes = env.takes[first:]
    open_takes = [take for take in takes if take.decision not in (Decision.ADMIT, Decision.REFUSE)]
    bench.check(not open_takes, f"{what}: {len(open_takes)} decisions not exact, first {open_takes[:1]}")
    return {column: sum(1 for take in takes if take.column == column and take.decision is Decision.ADMIT)
            for column, _ in sends}


@cocotb.test()
async def quota_change_exactly_full(dut):
    env = await started(dut, "quota_change_exactly_full", 60000, latency=500, window=1, threshold=7,
                        quotas={OFF_COLUMN: 0})
    bench = env.bench
    upsets = Upsets(env)
    cocotb.start_soon(env.poll_status(1))

    # bank 3 leaves service when it pops its third entry, after its first append
    env.expect_unpredictable([ADDRESS_UNCORRECTABLE + 4 * UPSET_LINK3],
                             "every read or pop of the bad link word counts until the bank is out of service")
    await bench.wait_crossings(2)
    upsets.double_in_data("link3", 2, low=4)
    await bench.cycles(2)
    for _ in range(8):
        env.columns.send(EARLY_COLUMN, random_payload(env.random))
    await bench.wait_until(lambda: env.quarantined & 0x8, 64 * PHASES, "bank 3 quarantined")
    await bench.wait_until(env.columns.idle, 16 * PHASES, "early records taken")
    await bench.wait_crossings(2)

    # each column in turn takes what the threshold leaves it, and column 3 takes the last entries
    for column, expected in FILL_ORDER:
        admitted = (await decided(env, [(column, expected + FILL_EXTRA)], f"fill of column {column}"))[column]
        refused = (await env.read(refused_address(column))).read_data
        report(env, f"column {column}: model admits {admitted}, REFUSED {refused}")
        bench.check(admitted == expected, f"column {column}: the model admits {admitted}, expected {expected}")
        bench.check(refused == FILL_EXTRA, f"column {column}: REFUSED {refused}, expected {FILL_EXTRA}")

    # the model takes its inputs in time order, so its count is taken through the queue of inputs
    status, shared = shared_stored(env)
    sums = []
    env.post(bench.cycle, lambda time: sums.append(env.model.shared_count(time)))
    await env.read(ADDRESS_ID)
    modelled = sums[0]
    report(env, f"shared count {shared} with bank 3 out, model {modelled.low}..{modelled.high}")
    bench.check(status != DOUBLE and shared == POOL_THREE_BANKS, f"shared count {shared}, the pool is not full")
    bench.check(modelled.low == modelled.high == POOL_THREE_BANKS, f"model shared count {modelled}")

    # a column that is off, then both quotas change while the pool is full
    off = await decided(env, [(OFF_COLUMN, 2)], "records of the column that is off")
    bench.check(off[OFF_COLUMN] == 0, f"column {OFF_COLUMN} admitted {off[OFF_COLUMN]} records with quota 0")
    await env.write(quota_address(0), QUOTA_LOWERED)
    await env.write(quota_address(OFF_COLUMN), 4096)
    await bench.wait_crossings(2)
    status, shared = shared_stored(env)
    bench.check(shared == POOL_THREE_BANKS, f"shared count {shared} when the quotas came into force")

    # the lowered quota refuses, the raised one gets its reserve and then meets the full pool
    after = await decided(env, [(0, 3), (OFF_COLUMN, RESERVE + 2), (QUIET_COLUMN, 2), (3, 2)],
                          "records after the quota change")
    report(env, f"after the quota change the model admits {after}")
    bench.check(after == {0: 0, OFF_COLUMN: RESERVE, QUIET_COLUMN: 2, 3: 0}, f"admitted after the change {after}")
    await env.drain(4000)
    await env.finish()
