import random
from collections import Counter
from dataclasses import dataclass

import cocotb

from bench import named_seed
from model import Decision
from scenario import (
    ADDRESS_CROSSINGS_LOST,
    ADDRESS_LATENCY,
    ADDRESS_RUN_CAP_DROPS,
    ADDRESS_TRIGGERS_ACCEPTED,
    ADDRESS_TRIGGERS_LOST,
    ADDRESS_WINDOW,
    report,
    started,
    trigger_crossing,
)
from traffic import Traffic, TriggerTraffic, poisson, random_payload, uniform_rates
from words import CHANNEL_EVENT, NUM_COLUMNS, NUM_SLOTS, PHASES

DENSE_RECORDS_PER_COLUMN = 8
OPEN_COLUMNS = (0, 5, 10, 15)
CLUSTER_RECORDS = 4
CLUSTER_PERIOD = 10
SLEW_START = 520
SLEW_CROSSINGS = 128
STRESS_CROSSINGS = 1200
STRESS_LATENCY_LOW = 480
STRESS_LATENCY_HIGH = 500
STRESS_RATE = 1.5
STRESS_TRIGGER_PROBABILITY = 1 / 16
STRESS_DENSE_LOW = 64
STRESS_DENSE_HIGH = 200
STRESS_DENSE_GAP = (40, 80)
STRESS_WINDOW_CHANGE = 1 / 100
QUOTA_COLUMNS = (0, 4, 8, 12)
POISSON_RATE = 9 / 16
SLEW_END_LATENCY = 4
WALK_PERIOD = 40
WALK_RECORDS = 128
WALK_CROSSINGS = 20
ADMISSION_PHASES = (7, 0, 1, 2, 3, 4)
CATCH_UP_PHASE = 2
CATCH_UP_LATENCY = 20
CATCH_UP_CROSSINGS = 300
BACKLOG_CROSSINGS = 2
ONE_BANK_LATENCY = 480
ONE_BANK_RECORDS = 128
ONE_BANK_BATCH = 4
ONE_BANK_PHASES = (1, 2, 3, 4)
WRITTEN_TARGET_AFTER_READY = (10, 30)
WRITTEN_TRIGGER_DELAY = (1, 6)
STALL_LATENCY = 500
STALL_COLUMNS = (1, 3, 6, 7, 9, 11, 12, 14)
STALL_RECORDS_PER_COLUMN = 12
STALL_GAP = 16
STALL_FIRST_DENSE = 3
STALL_CROSSINGS = 100
STALL_AFTER = 40


@dataclass
class CrossingCopy:
    tag: int
    crossing: int
    admitted: int
    delivered: int
    cap: int
    missing: int
    summary_lag: int
    truncated: int
    unexpected_truncation: int
    crossing_lost: bool


# The receiver returns every event credit at once, and an event word sent with the last credit in hand fails.
# Mismatches are collected instead of ending the run, so that the result line gives the whole shortfall.
def flowing(env):
    env.output_flows = True
    env.stop_on_mismatch = False


def collecting(env):
    env.stop_on_mismatch = False


def crossing_copies(env):
    bench = env.bench
    expected_events = [entry for entry in env.model.expected_events() if entry.settled]
    bench.check(len(expected_events) == len(env.events.events),
                f"{len(env.events.events)} events seen, the model expects {len(expected_events)}")
    copies = []
    for event, expected in zip(env.events.events, expected_events):
        bench.check(event.tag == expected.tag, f"event of tag {event.tag} where the model expects {expected.tag}")
        summary = event.summary
        summary_crossing = env.crossings_since_reset(event.summary_cycle)
        event_copies = []
        allowed = expected.truncated_may
        for index, crossing in enumerate(expected.crossings):
            delivered = Counter((word.column, word.record) for word, _ in event.records
                                if word.record % NUM_SLOTS == crossing % NUM_SLOTS)
            admitted = Counter(expected.records[index])
            missing = admitted - delivered
            copy = CrossingCopy(
                tag=event.tag,
                crossing=crossing,
                admitted=sum(admitted.values()),
                delivered=sum(delivered.values()),
                cap=expected.cap[index].low,
                missing=sum(missing.values()),
                summary_lag=summary_crossing - crossing,
                truncated=summary.truncated,
                unexpected_truncation=0,
                crossing_lost=summary.crossing_lost,
            )
            # records left out by the run cap flag their columns
            if not is_cut(copy):
                for column, _ in missing:
                    allowed |= 1 << column
            event_copies.append(copy)
        for copy in event_copies:
            copy.unexpected_truncation = summary.truncated & ~allowed
        copies += event_copies
    return copies


def describe(copy):
    return (f"crossing {copy.crossing % NUM_SLOTS} (tag {copy.tag}) with {copy.delivered} of {copy.admitted} "
            f"admitted records, summary at write - crossing = {copy.summary_lag}, truncated {copy.truncated:#06x}"
            f"{', crossing_lost' if copy.crossing_lost else ''}")


def is_cut(copy):
    return copy.missing > max(0, copy.admitted - copy.cap) or copy.crossing_lost


def copy_problems(copies):
    problems = []
    cut = [copy for copy in copies if is_cut(copy)]
    if cut:
        problems.append(f"{len({copy.crossing for copy in cut})} of {len({copy.crossing for copy in copies})} "
                        f"crossings cut, first {describe(cut[0])}")
    lost = [copy for copy in copies if copy.crossing_lost]
    if lost:
        problems.append(f"crossing_lost set in {len({copy.tag for copy in lost})} events")
    flagged = {copy.tag: copy.unexpected_truncation for copy in copies if copy.unexpected_truncation}
    if flagged:
        tag, bits = next(iter(flagged.items()))
        problems.append(f"{len(flagged)} events with truncation bits the model does not allow, first tag {tag} "
                        f"with {bits:#06x}")
    return problems


async def lost_counters(env):
    cap_drops = (await env.read(ADDRESS_RUN_CAP_DROPS)).read_data
    crossings_lost = (await env.read(ADDRESS_CROSSINGS_LOST)).read_data
    return cap_drops, crossings_lost


def counter_problems(cap_drops, crossings_lost):
    return [f"{name} {value}" for name, value in (("RUN_CAP_DROPS", cap_drops), ("CROSSINGS_LOST", crossings_lost))
            if value]


def single_event_problems(copies, tag, records):
    problems = []
    if [copy.tag for copy in copies] != [tag]:
        problems.append(f"events of tags {[copy.tag for copy in copies]}, expected one of tag {tag}")
    for copy in copies:
        if copy.delivered != records or copy.truncated:
            problems.append(f"{copy.delivered} of {records} records delivered, truncated {copy.truncated:#06x}")
    return problems


async def conclude(env, copies, problems):
    for copy in copies:
        if is_cut(copy):
            report(env, describe(copy))
    env.bench.check(not problems, "; ".join(problems))
    await env.finish()


async def dense_crossing(dut, latency):
    name = f"dense_crossing_latency_{latency}"
    env = await started(dut, name, (latency + 200) * PHASES + 8000, latency=latency, window=1, setup=flowing)
    bench = env.bench

    # eight records stamped T on every column, the first of each in phase 1 of T
    target = env.crossings_since_reset(bench.cycle) + 1
    await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= target, 4 * PHASES, "target crossing")
    for column in range(NUM_COLUMNS):
        for index in range(DENSE_RECORDS_PER_COLUMN):
            env.columns.send(column, random_payload(env.random), stamp=target % NUM_SLOTS,
                             phase=1 if index == 0 else None)
    await bench.wait_until(env.columns.idle, 60 * PHASES, "records of the dense crossing taken")
    taken = env.takes[-1].time.crossing - target if env.takes else None

    await trigger_crossing(env, target, phase=2)
    await env.drain(6000)

    sent = NUM_COLUMNS * DENSE_RECORDS_PER_COLUMN
    admitted = sum(1 for take in env.takes if take.decision == Decision.ADMIT)
    copies = crossing_copies(env)
    cap_drops, crossings_lost = await lost_counters(env)
    problems = [] if admitted == sent else [f"the model admits {admitted} of {sent} records"]
    problems += copy_problems(copies) + counter_problems(cap_drops, crossings_lost)
    if len(copies) != 1:
        problems.append(f"{len(copies)} crossings in the events, expected 1")
    for copy in copies:
        report(env, f"{sent} records taken within {taken} crossings, {describe(copy)}, cap drops {cap_drops}, "
                    f"crossings lost {crossings_lost}")
    await conclude(env, copies, problems)


@cocotb.test()
async def dense_crossing_latency_500(dut):
    await dense_crossing(dut, 500)


@cocotb.test()
async def dense_crossing_latency_496(dut):
    await dense_crossing(dut, 496)


@cocotb.test()
async def dense_crossing_latency_492(dut):
    await dense_crossing(dut, 492)


# 128 records of one crossing 10 to 30 crossings after ready, triggered 1 to 6 cycles after the trigger pointer
# reaches it
async def dense_crossing_as_written(dut, latency):
    name = f"dense_crossing_as_written_{latency}"
    env = await started(dut, name, (latency + 260) * PHASES + 8000, latency=latency, window=1, setup=flowing)
    bench = env.bench
    rng = env.random

    target = env.crossings_since_reset(bench.cycle) + rng.randint(*WRITTEN_TARGET_AFTER_READY)
    await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= target, 32 * PHASES, "target crossing")
    for column in range(NUM_COLUMNS):
        for index in range(DENSE_RECORDS_PER_COLUMN):
            env.columns.send(column, random_payload(rng), stamp=target % NUM_SLOTS, phase=1 if index == 0 else None)
    await bench.wait_until(env.columns.idle, 60 * PHASES, "records of the dense crossing taken")

    delay = rng.randint(*WRITTEN_TRIGGER_DELAY)
    tag = await trigger_crossing(env, target, phase=delay)
    await env.drain(6000)

    sent = NUM_COLUMNS * DENSE_RECORDS_PER_COLUMN
    admitted = sum(1 for take in env.takes if take.decision == Decision.ADMIT)
    copies = crossing_copies(env)
    cap_drops, crossings_lost = await lost_counters(env)
    problems = [] if admitted == sent else [f"the model admits {admitted} of {sent} records"]
    problems += copy_problems(copies) + counter_problems(cap_drops, crossings_lost)
    problems += single_event_problems(copies, tag, sent)
    for copy in copies:
        report(env, f"crossing {target % NUM_SLOTS} at {target - env.crossings_since_reset(bench.ready_rise)} "
                    f"crossings after ready, trigger {delay} cycles after the trigger pointer reached it, "
                    f"{describe(copy)}, cap drops {cap_drops}, crossings lost {crossings_lost}")
    await conclude(env, copies, problems)


@cocotb.test()
async def dense_crossing_as_written_500(dut):
    await dense_crossing_as_written(dut, 500)


@cocotb.test()
async def dense_crossing_as_written_496(dut):
    await dense_crossing_as_written(dut, 496)


@cocotb.test()
async def dense_crossing_as_written_492(dut):
    await dense_crossing_as_written(dut, 492)


class Feeder:
    def __init__(self, env):
        self.env = env
        self.enabled = False
        env.bench.cycle_hooks.append(self._tick)

    def start(self):
        self.enabled = True

    def stop(self):
        self.enabled = False

    def _tick(self):
        pass


# Every column sees a cluster of hits in one crossing every CLUSTER_PERIOD crossings. That is slightly more than
# the 6/16 of a record per crossing that round robin takes from it, so no column runs dry, and the open columns
# leave 16 admitted records in every cluster crossing.
class Clusters(Feeder):
    def _tick(self):
        env = self.env
        bench = env.bench
        if not self.enabled or bench.in_reset or not bench.ready or bench.phase_of(bench.cycle + 1) != 0:
            return
        crossing = env.crossings_since_reset(bench.cycle + 1)
        if crossing % CLUSTER_PERIOD:
            return
        for column in range(NUM_COLUMNS):
            for _ in range(CLUSTER_RECORDS):
                env.columns.send(column, random_payload(env.random), stamp=crossing % NUM_SLOTS)


# every column keeps two records waiting, each stamped with the crossing in which it is sent
class Backlog(Feeder):
    def _tick(self):
        env = self.env
        if not self.enabled or env.bench.in_reset or not env.bench.ready:
            return
        for column in range(NUM_COLUMNS):
            if env.columns.backlog(column) < 2:
                env.columns.send(column, random_payload(env.random))


async def latency_drop(dut, name, source):
    closed = {column: 0 for column in range(NUM_COLUMNS) if column not in OPEN_COLUMNS}
    env = await started(dut, name, (SLEW_START + SLEW_CROSSINGS + 400) * PHASES + 8000,
                        latency=500, window=2, quotas=closed, setup=flowing)
    bench = env.bench
    ready_crossing = env.crossings_since_reset(bench.cycle)

    # every column backlogged, so admission takes a record for an open crossing in every admission phase
    backlog = source(env)
    backlog.start()
    triggers = TriggerTraffic(env, 1.0, phases=[2])
    await bench.wait_until(lambda: env.timeline.trigger_pointer(env.crossings_since_reset(bench.cycle)) >= 0,
                           510 * PHASES, "trigger pointer running")
    triggers.start()

    # from latency 500 to 4 the trigger pointer closes two crossings per crossing
    await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= ready_crossing + SLEW_START,
                           SLEW_START * PHASES, "start of the slew")
    await env.write(ADDRESS_LATENCY, 4)
    slew_from = env.crossings_since_reset(bench.cycle)
    await bench.wait_crossings(SLEW_CROSSINGS)

    # a trigger that finds the queue full is lost with the flag and count that the model expects, so only
    # the events of accepted triggers are checked for their records
    triggers.stop()
    backlog.stop()
    await env.drain(12000)

    copies = crossing_copies(env)
    cap_drops, crossings_lost = await lost_counters(env)
    accepted = (await env.read(ADDRESS_TRIGGERS_ACCEPTED)).read_data
    lost = (await env.read(ADDRESS_TRIGGERS_LOST)).read_data
    problems = copy_problems(copies) + counter_problems(cap_drops, crossings_lost)
    slew_copies = [copy for copy in copies if env.timeline.reached(copy.crossing) >= slew_from]
    cut = sorted({copy.crossing for copy in slew_copies if is_cut(copy)})
    report(env, f"{len(env.events.events)} events for {accepted} triggers accepted and {lost} lost, "
                f"{len({copy.crossing for copy in slew_copies})} crossings closed in the slew, {len(cut)} of them "
                f"cut, cap drops {cap_drops}, crossings lost {crossings_lost}")
    await conclude(env, copies, problems)


@cocotb.test()
async def latency_drop_under_load(dut):
    await latency_drop(dut, "latency_drop_under_load", Clusters)


@cocotb.test()
async def latency_drop_single_records(dut):
    await latency_drop(dut, "latency_drop_single_records", Backlog)


async def trigger_when_closed(env, crossing):
    bench = env.bench
    await bench.wait_until(lambda: env.timeline.trigger_pointer(env.crossings_since_reset(bench.cycle + 1))
                           >= crossing, 600 * PHASES, f"trigger pointer at crossing {crossing}")
    env.triggers.fire(phase=env.random.randrange(PHASES), cycle=bench.cycle + 1)


def send_dense(env, crossing, count):
    for _ in range(count):
        env.columns.send(env.random.randrange(NUM_COLUMNS), random_payload(env.random), stamp=crossing % NUM_SLOTS)


@cocotb.test()
async def deadline_stress(dut):
    plan = random.Random(named_seed("deadline_stress plan"))
    latencies = sorted(plan.sample(range(STRESS_LATENCY_LOW, STRESS_LATENCY_HIGH + 1), 3), reverse=True)
    env = await started(dut, "deadline_stress", (STRESS_CROSSINGS + 700) * PHASES + 12000,
                        latency=latencies[0], window=plan.randint(1, 4), setup=flowing)
    bench = env.bench
    rng = env.random
    first = env.crossings_since_reset(bench.cycle)
    traffic = Traffic(env, uniform_rates(STRESS_RATE))
    triggers = TriggerTraffic(env, STRESS_TRIGGER_PROBABILITY)
    traffic.start()
    triggers.start()

    # dense crossings at random gaps, about half of them triggered once they close, and two latency decreases
    # in the second half of the run
    dense = []
    decreases = {first + STRESS_CROSSINGS * (step + 1) // (len(latencies) + 1): latency
                 for step, latency in enumerate(latencies) if step}
    crossing = first
    next_dense = first + rng.randint(*STRESS_DENSE_GAP)
    while crossing < first + STRESS_CROSSINGS:
        await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) > crossing, 2 * PHASES,
                               f"crossing {crossing + 1}")
        crossing = env.crossings_since_reset(bench.cycle)
        if crossing >= next_dense:
            count = rng.randint(STRESS_DENSE_LOW, STRESS_DENSE_HIGH)
            send_dense(env, crossing, count)
            dense.append((crossing, count))
            if rng.random() < 0.5:
                cocotb.start_soon(trigger_when_closed(env, crossing))
            next_dense = crossing + rng.randint(*STRESS_DENSE_GAP)
        if crossing in decreases:
            await env.write(ADDRESS_LATENCY, decreases[crossing])
        if rng.random() < STRESS_WINDOW_CHANGE:
            await env.write(ADDRESS_WINDOW, rng.randint(1, 4))

    # random triggers go on until the last crossing with records has closed
    traffic.stop()
    await bench.wait_until(env.columns.idle, 200 * PHASES, "dense records taken")
    await bench.wait_until(lambda: env.timeline.trigger_pointer(env.crossings_since_reset(bench.cycle)) > crossing,
                           (max(latencies) + 8) * PHASES, "last crossing closed")
    triggers.stop()
    await env.drain(20000)

    copies = crossing_copies(env)
    # dense crossings meet the run caps of windows 2 to 4, and every record past a cap must be counted
    cap_drops, crossings_lost = await lost_counters(env)
    problems = copy_problems(copies) + counter_problems(0, crossings_lost)
    expected_drops = env.counter(ADDRESS_RUN_CAP_DROPS)
    if cap_drops not in expected_drops:
        problems.append(f"RUN_CAP_DROPS {cap_drops}, the model expects {expected_drops.low} to {expected_drops.high}")
    dense_crossings = {crossing for crossing, _ in dense}
    dense_copies = [copy for copy in copies if copy.crossing in dense_crossings]
    report(env, f"latency {' then '.join(str(latency) for latency in latencies)}, {len(dense)} dense crossings of "
                f"{min(count for _, count in dense)} to {max(count for _, count in dense)} records, "
                f"{len({copy.crossing for copy in dense_copies})} of them in events, {len(env.events.events)} events, "
                f"{len({copy.crossing for copy in copies if is_cut(copy)})} crossings cut, cap drops {cap_drops}, "
                f"crossings lost {crossings_lost}")
    await conclude(env, copies, problems)


# Poisson records made in phase 0 and stamped with that crossing, queued behind the column's earlier records
class PoissonRecords(Feeder):
    def __init__(self, env, rng):
        super().__init__(env)
        self.rng = rng

    def _tick(self):
        env = self.env
        bench = env.bench
        if not self.enabled or bench.in_reset or not bench.ready or bench.phase_of(bench.cycle + 1) != 0:
            return
        crossing = env.crossings_since_reset(bench.cycle + 1)
        for column in range(NUM_COLUMNS):
            for _ in range(poisson(self.rng, POISSON_RATE)):
                env.columns.send(column, random_payload(self.rng), stamp=crossing % NUM_SLOTS)


def trigger_pointer_running(env):
    bench = env.bench
    return env.timeline.trigger_pointer(env.crossings_since_reset(bench.cycle)) >= 0


def slew_ended(env):
    crossing = env.crossings_since_reset(env.bench.cycle)
    return crossing - env.timeline.trigger_pointer(crossing) <= SLEW_END_LATENCY


@cocotb.test()
async def latency_drop_poisson(dut):
    name = "latency_drop_poisson"
    closed = {column: 0 for column in range(NUM_COLUMNS) if column not in QUOTA_COLUMNS}
    env = await started(dut, name, (SLEW_START + 1400) * PHASES + 12000, latency=500, window=2, quotas=closed,
                        setup=flowing)
    bench = env.bench
    ready_crossing = env.crossings_since_reset(bench.cycle)

    # about nine records offered per crossing against six taken, so every column falls further behind
    records = PoissonRecords(env, random.Random(named_seed(f"{name} records cedar")))
    records.start()
    triggers = TriggerTraffic(env, 1.0, phases=[2])
    await bench.wait_until(lambda: trigger_pointer_running(env), 510 * PHASES, "trigger pointer running")
    triggers.start()

    # the trigger pointer closes two crossings per crossing until it is four behind
    await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= ready_crossing + SLEW_START,
                           SLEW_START * PHASES, "start of the slew")
    await env.write(ADDRESS_LATENCY, SLEW_END_LATENCY)
    slew_from = env.crossings_since_reset(bench.cycle)
    await bench.wait_until(lambda: slew_ended(env), 520 * PHASES, "end of the slew")
    slew_to = env.crossings_since_reset(bench.cycle)

    triggers.stop()
    records.stop()
    await env.drain(NUM_COLUMNS * 200 * PHASES)

    copies = crossing_copies(env)
    cap_drops, crossings_lost = await lost_counters(env)
    problems = copy_problems(copies) + counter_problems(cap_drops, crossings_lost)
    slew_copies = [copy for copy in copies if env.timeline.reached(copy.crossing) >= slew_from]
    cut = sorted({copy.crossing for copy in slew_copies if is_cut(copy)})
    lags = [take.time.crossing - take.crossing for take in env.takes if take.decision == Decision.ADMIT]
    report(env, f"{len(lags)} records admitted up to {max(lags)} crossings after their stamp, "
                f"{len(env.events.events)} events, {len({copy.crossing for copy in copies})} crossings in them, "
                f"{len({copy.crossing for copy in slew_copies})} closed in the slew of {slew_to - slew_from} "
                f"crossings, {len(cut)} of them cut, cap drops {cap_drops}, crossings lost {crossings_lost}")
    await conclude(env, copies, problems)


# the columns without a quota keep one record of the current crossing waiting, so admission never idles
class Refused(Feeder):
    def _tick(self):
        env = self.env
        if not self.enabled or env.bench.in_reset or not env.bench.ready:
            return
        for column in QUOTA_COLUMNS:
            if env.columns.backlog(column) < 1:
                env.columns.send(column, random_payload(env.random))


async def start_when(env, triggers):
    bench = env.bench
    await bench.wait_until(lambda: trigger_pointer_running(env), 510 * PHASES, "trigger pointer running")
    triggers.start()


def send_walk(env, crossing, columns):
    first = set()
    for _ in range(WALK_RECORDS):
        column = env.random.choice(columns)
        env.columns.send(column, random_payload(env.random), stamp=crossing % NUM_SLOTS,
                         phase=None if column in first else 1)
        first.add(column)


@cocotb.test()
async def dense_walks_latency_480(dut):
    name = "dense_walks_latency_480"
    latency = 480
    quotas = {column: 0 for column in QUOTA_COLUMNS}
    env = await started(dut, name, (WALK_CROSSINGS * WALK_PERIOD + latency + 400) * PHASES + 12000,
                        latency=latency, window=1, quotas=quotas, setup=flowing)
    bench = env.bench
    refused = Refused(env)
    refused.start()
    triggers = TriggerTraffic(env, 1.0, phases=[2])
    cocotb.start_soon(start_when(env, triggers))

    # 128 records of one crossing from the other twelve columns every WALK_PERIOD crossings
    walk_columns = [column for column in range(NUM_COLUMNS) if column not in QUOTA_COLUMNS]
    first = env.crossings_since_reset(bench.cycle) + 1
    walks = [first + WALK_PERIOD * index for index in range(WALK_CROSSINGS)]
    for target in walks:
        await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= target, (WALK_PERIOD + 1) * PHASES,
                               f"crossing {target}")
        send_walk(env, target, walk_columns)

    # triggers go on until the last walk has closed
    await bench.wait_until(lambda: env.timeline.trigger_pointer(env.crossings_since_reset(bench.cycle)) > walks[-1],
                           (latency + 8) * PHASES, "last walk closed")
    triggers.stop()
    refused.stop()
    await env.drain(12000)

    sent = WALK_RECORDS * len(walks)
    admitted = sum(1 for take in env.takes if take.decision == Decision.ADMIT)
    copies = crossing_copies(env)
    cap_drops, crossings_lost = await lost_counters(env)
    problems = [] if admitted == sent else [f"the model admits {admitted} of {sent} records"]
    problems += copy_problems(copies) + counter_problems(cap_drops, crossings_lost)
    walk_copies = [copy for copy in copies if copy.crossing in walks]
    cut = sorted({copy.crossing for copy in copies if is_cut(copy)})
    accepted = (await env.read(ADDRESS_TRIGGERS_ACCEPTED)).read_data
    lost = (await env.read(ADDRESS_TRIGGERS_LOST)).read_data
    report(env, f"{len(env.events.events)} events for {accepted} triggers accepted and {lost} lost, "
                f"{len({copy.crossing for copy in copies})} crossings in them, "
                f"{len({copy.crossing for copy in walk_copies})} of the {len(walks)} walks of {WALK_RECORDS} "
                f"records, {len(cut)} crossings cut, cap drops {cap_drops}, crossings lost {crossings_lost}")

    # a trigger that finds the queue full is lost as the model expects, so only the walks in events are checked
    if not walk_copies:
        problems.append("no walk in the events")
    await conclude(env, copies, problems)


@cocotb.test()
async def catch_up_only_when_behind(dut):
    name = "catch_up_only_when_behind"
    env = await started(dut, name, (CATCH_UP_CROSSINGS + 200) * PHASES + 12000, latency=CATCH_UP_LATENCY,
                        window=1, setup=flowing)
    bench = env.bench

    # every column backlogged with records of the current crossing, and one trigger in phase 7 of every crossing
    backlog = Backlog(env)
    backlog.start()
    triggers = TriggerTraffic(env, 1.0, phases=[PHASES - 1])
    triggers.start()
    first = env.crossings_since_reset(bench.cycle) + BACKLOG_CROSSINGS
    last = first + CATCH_UP_CROSSINGS - 1
    await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) > last,
                           (CATCH_UP_CROSSINGS + BACKLOG_CROSSINGS + 1) * PHASES, "end of the measured span")
    triggers.stop()
    backlog.stop()
    await env.drain(12000)

    # the reader never falls two crossings behind, so no phase 2 is a catch-up cycle
    taken = {take.time for take in env.takes if first <= take.time.crossing <= last}
    late = sum(1 for take in env.takes if first <= take.time.crossing <= last and take.decision == Decision.LATE)
    empty = [(crossing, phase) for crossing in range(first, last + 1) for phase in ADMISSION_PHASES
             if (crossing, phase) not in taken]
    empty_catch_up = sum(1 for _, phase in empty if phase == CATCH_UP_PHASE)

    copies = crossing_copies(env)
    cap_drops, crossings_lost = await lost_counters(env)
    accepted = (await env.read(ADDRESS_TRIGGERS_ACCEPTED)).read_data
    lost = (await env.read(ADDRESS_TRIGGERS_LOST)).read_data
    problems = []
    if empty:
        crossing, phase = empty[0]
        problems.append(f"{len(empty)} admission phases without a take, first phase {phase} of crossing "
                        f"{crossing % NUM_SLOTS}")
    if late:
        problems.append(f"{late} late records in the measured span")
    problems += copy_problems(copies) + counter_problems(cap_drops, crossings_lost)
    phases = CATCH_UP_CROSSINGS * len(ADMISSION_PHASES)
    span = range(env.crossing_cycle(first), env.crossing_cycle(last + 1))
    busy = sum(1 for cycle in env.receiver.event.word_cycles if cycle in span) / len(span)
    lag = max((copy.summary_lag for copy in copies), default=0)
    report(env, f"{CATCH_UP_CROSSINGS} crossings measured, {len(empty)} of {phases} admission phases and "
                f"{empty_catch_up} of {CATCH_UP_CROSSINGS} phase-2 cycles without a take, "
                f"{len(env.events.events)} events for {accepted} triggers accepted and {lost} lost, event words in "
                f"{busy:.1%} of the cycles, summary at most {lag} crossings after its crossing, cap drops {cap_drops}, "
                f"crossings lost {crossings_lost}")
    if not copies:
        problems.append("no crossing in the events")
    await conclude(env, copies, problems)


# Four takes a crossing, one per bank, bring the bank pointer back to the same bank for the first take of every
# crossing. The columns move on by four every crossing, so round robin takes the lowest of them first, and that
# record carries the stamp of the dense crossing. The rest of the first batch is stamped a crossing earlier, so
# that no record of the dense crossing goes to another bank.
def send_batch(env, index, dense):
    low = (ONE_BANK_BATCH * index) % NUM_COLUMNS
    for column in range(low, low + ONE_BANK_BATCH):
        stamp = None
        if column == low:
            stamp = dense % NUM_SLOTS
        elif index == 0:
            stamp = (dense - 1) % NUM_SLOTS
        env.columns.send(column, random_payload(env.random), stamp=stamp, phase=0)


def batch_problems(env, dense):
    problems = []
    for index in range(ONE_BANK_RECORDS):
        crossing = dense + index
        low = (ONE_BANK_BATCH * index) % NUM_COLUMNS
        expected = list(zip(range(low, low + ONE_BANK_BATCH), ONE_BANK_PHASES))
        takes = [take for take in env.takes if take.time.crossing == crossing]
        seen = [(take.column, take.time.phase) for take in takes]
        if seen != expected:
            problems.append(f"crossing {crossing % NUM_SLOTS} took columns and phases {seen}, expected {expected}")
        elif takes[0].crossing != dense:
            problems.append(f"the first take of crossing {crossing % NUM_SLOTS} is not for crossing "
                            f"{dense % NUM_SLOTS}")
    return problems


@cocotb.test()
async def one_bank_crossing_latency_480(dut):
    name = "one_bank_crossing_latency_480"
    latency = ONE_BANK_LATENCY
    env = await started(dut, name, (ONE_BANK_RECORDS + latency + 200) * PHASES + 12000, latency=latency, window=1,
                        setup=flowing)
    bench = env.bench

    # one record of column 15 first, so that round robin starts the first batch at column 0
    lead = env.crossings_since_reset(bench.cycle) + 2
    dense = lead + 1
    await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= lead, 3 * PHASES, "lead crossing")
    env.columns.send(NUM_COLUMNS - 1, random_payload(env.random), phase=0)

    # one record of the dense crossing first in each of 128 crossings
    for index in range(ONE_BANK_RECORDS):
        await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= dense + index, 2 * PHASES,
                               f"crossing {dense + index}")
        send_batch(env, index, dense)
    await bench.wait_until(env.columns.idle, 4 * PHASES, "last batch taken")

    # one trigger for the dense crossing, whose walk stays in one bank
    tag = await trigger_crossing(env, dense, phase=2)
    await env.drain(12000)

    admitted = sum(1 for take in env.takes if take.crossing == dense and take.decision == Decision.ADMIT)
    copies = crossing_copies(env)
    cap_drops, crossings_lost = await lost_counters(env)
    problems = batch_problems(env, dense)
    if admitted != ONE_BANK_RECORDS:
        problems.append(f"the model admits {admitted} of {ONE_BANK_RECORDS} records of crossing {dense % NUM_SLOTS}")
    problems += copy_problems(copies) + counter_problems(cap_drops, crossings_lost)
    if [copy.tag for copy in copies] != [tag]:
        problems.append(f"events of tags {[copy.tag for copy in copies]}, expected one of tag {tag}")
    for copy in copies:
        report(env, f"{admitted} records of one crossing, each the first take of its crossing, "
                    f"{describe(copy)}, {'cut' if is_cut(copy) else 'not cut'}, cap drops {cap_drops}, "
                    f"crossings lost {crossings_lost}")
    await conclude(env, copies, problems)


# Crossing A gets one record of column 0 in its phase 0, and each of the next 127 crossings A + k gets one record
# of each of columns 4k to 4k + 3 in its phase 0, the first stamped A and the others A + k. Four takes a crossing
# bring the bank pointer back to the bank of the first take, so A lists one record in one bank and 127 in the next.
@cocotb.test()
async def one_bank_crossing_as_written(dut):
    name = "one_bank_crossing_as_written"
    latency = ONE_BANK_LATENCY
    env = await started(dut, name, (ONE_BANK_RECORDS + latency + 200) * PHASES + 12000, latency=latency, window=1,
                        setup=flowing)
    bench = env.bench
    rng = env.random

    dense = env.crossings_since_reset(bench.cycle) + 2
    await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= dense, 3 * PHASES, "crossing A")
    env.columns.send(0, random_payload(rng), stamp=dense % NUM_SLOTS, phase=0)
    for index in range(1, ONE_BANK_RECORDS):
        await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= dense + index, 2 * PHASES,
                               f"crossing A + {index}")
        low = (ONE_BANK_BATCH * index) % NUM_COLUMNS
        for column in range(low, low + ONE_BANK_BATCH):
            stamp = dense if column == low else dense + index
            env.columns.send(column, random_payload(rng), stamp=stamp % NUM_SLOTS, phase=0)
    await bench.wait_until(env.columns.idle, 4 * PHASES, "last records taken")

    delay = rng.randint(*WRITTEN_TRIGGER_DELAY)
    tag = await trigger_crossing(env, dense, phase=delay)
    await env.drain(12000)

    sent = 1 + (ONE_BANK_RECORDS - 1) * ONE_BANK_BATCH
    admitted = sum(1 for take in env.takes if take.decision == Decision.ADMIT)
    copies = crossing_copies(env)
    cap_drops, crossings_lost = await lost_counters(env)
    problems = [] if admitted == sent else [f"the model admits {admitted} of {sent} records"]
    problems += copy_problems(copies) + counter_problems(cap_drops, crossings_lost)
    problems += single_event_problems(copies, tag, ONE_BANK_RECORDS)
    for copy in copies:
        report(env, f"{admitted} of {sent} records admitted, trigger {delay} cycles after the trigger pointer "
                    f"reached crossing A, {describe(copy)}, cap drops {cap_drops}, crossings lost {crossings_lost}")
    await conclude(env, copies, problems)


# A dense crossing of eight columns every STALL_GAP crossings, each triggered once it closes. The receiver returns
# no event credit from the trigger of the third dense crossing on for STALL_CROSSINGS crossings, which fills the
# event buffer and takes several copies past their slot deadlines, where they are held with their entries.
class DenseCrossings(Feeder):
    def __init__(self, env):
        super().__init__(env)
        self.crossings = []

    def _tick(self):
        env = self.env
        bench = env.bench
        if not self.enabled or bench.in_reset or not bench.ready or bench.phase_of(bench.cycle + 1) != 0:
            return
        crossing = env.crossings_since_reset(bench.cycle + 1)
        if self.crossings and crossing < self.crossings[-1] + STALL_GAP:
            return
        self.crossings.append(crossing)
        for column in STALL_COLUMNS:
            for _ in range(STALL_RECORDS_PER_COLUMN):
                env.columns.send(column, random_payload(env.random), stamp=crossing % NUM_SLOTS)
        cocotb.start_soon(trigger_when_closed(env, crossing))


@cocotb.test()
async def event_stall_across_deadlines(dut):
    name = "event_stall_across_deadlines"
    env = await started(dut, name, (STALL_LATENCY + STALL_FIRST_DENSE * STALL_GAP + STALL_CROSSINGS + STALL_AFTER
                                     + 400) * PHASES + 20000, latency=STALL_LATENCY, window=1,
                        setup=collecting)
    bench = env.bench
    dense = DenseCrossings(env)
    dense.start()

    # stall the event channel from the trigger of the third dense crossing on
    await bench.wait_until(lambda: len(dense.crossings) > STALL_FIRST_DENSE, (STALL_FIRST_DENSE + 2) * STALL_GAP
                           * PHASES, "third dense crossing")
    third = dense.crossings[STALL_FIRST_DENSE - 1]
    await bench.wait_until(lambda: env.timeline.trigger_pointer(env.crossings_since_reset(bench.cycle)) >= third,
                           (STALL_LATENCY + 8) * PHASES, "trigger pointer at the third dense crossing")
    env.receiver.withhold(CHANNEL_EVENT)
    stalled = env.crossings_since_reset(bench.cycle)
    await bench.wait_crossings(STALL_CROSSINGS)
    env.receiver.withhold(CHANNEL_EVENT, False)
    await bench.wait_crossings(STALL_AFTER)
    dense.stop()
    await bench.wait_until(env.columns.idle, 30 * PHASES, "dense records taken")
    await bench.wait_until(lambda: env.timeline.trigger_pointer(env.crossings_since_reset(bench.cycle))
                           > dense.crossings[-1], (STALL_LATENCY + 8) * PHASES, "last dense crossing closed")
    await env.drain(20000)

    copies = crossing_copies(env)
    cap_drops, crossings_lost = await lost_counters(env)
    accepted = (await env.read(ADDRESS_TRIGGERS_ACCEPTED)).read_data
    lost = (await env.read(ADDRESS_TRIGGERS_LOST)).read_data
    refused = [take.time.crossing for take in env.takes if take.decision == Decision.REFUSE]
    refused_before = sum(1 for crossing in refused if crossing < stalled)
    admitted = sum(1 for take in env.takes if take.decision == Decision.ADMIT)
    past_deadline = [copy for copy in copies if copy.summary_lag >= NUM_SLOTS - 4]
    problems = copy_problems(copies) + counter_problems(cap_drops, crossings_lost)
    if not env.model.hold_spans:
        problems.append("no covered crossing was released at its slot deadline before its summary, so none was held")
    if len(copies) != len(dense.crossings):
        problems.append(f"{len(copies)} dense crossings in the events, {len(dense.crossings)} sent")
    report(env, f"event channel stalled from crossing {stalled} for {STALL_CROSSINGS} crossings, "
                f"{len(dense.crossings)} dense crossings, {len(env.events.events)} events for {accepted} triggers "
                f"accepted and {lost} lost, {len(past_deadline)} summaries after the slot deadline, "
                f"{len(env.model.hold_spans)} releases that may be holds, {admitted} records admitted and "
                f"{len(refused)} refused, {refused_before} of them before the stall, cap drops {cap_drops}, "
                f"crossings lost {crossings_lost}")
    await conclude(env, copies, problems)


# The copy of a dense crossing T at latency 500 outlives its slot deadline, so T is held while the write pointer
# comes round to its slot again. One record is stamped with each of the crossings T + 509 to T + 516, and the
# slot of T + 512 takes its record while the lists of T wait for their return.
@cocotb.test()
async def slot_reused_while_held(dut):
    name = "slot_reused_while_held"
    latency = 500
    env = await started(dut, name, (latency + 300) * PHASES + 8000, latency=latency, window=1, setup=flowing)
    bench = env.bench
    rng = env.random

    target = env.crossings_since_reset(bench.cycle) + 2
    await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= target, 3 * PHASES, "target crossing")
    for column in range(NUM_COLUMNS):
        for index in range(DENSE_RECORDS_PER_COLUMN):
            env.columns.send(column, random_payload(rng), stamp=target % NUM_SLOTS, phase=1 if index == 0 else None)
    await bench.wait_until(env.columns.idle, 60 * PHASES, "records of the dense crossing taken")
    tag = await trigger_crossing(env, target, phase=2)

    later = range(target + NUM_SLOTS - 3, target + NUM_SLOTS + 5)
    for crossing in later:
        await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= crossing, 20 * PHASES,
                               f"crossing {crossing}")
        env.columns.send(crossing % NUM_COLUMNS, random_payload(rng), phase=0)
    await env.drain(6000)

    sent = NUM_COLUMNS * DENSE_RECORDS_PER_COLUMN + len(later)
    admitted = sum(1 for take in env.takes if take.decision == Decision.ADMIT)
    copies = crossing_copies(env)
    cap_drops, crossings_lost = await lost_counters(env)
    problems = [] if admitted == sent else [f"the model admits {admitted} of {sent} records"]
    problems += copy_problems(copies) + counter_problems(cap_drops, crossings_lost)
    problems += single_event_problems(copies, tag, NUM_COLUMNS * DENSE_RECORDS_PER_COLUMN)
    for copy in copies:
        report(env, f"{describe(copy)}, records stamped with crossings {later.start % NUM_SLOTS} to "
                    f"{(later.stop - 1) % NUM_SLOTS} sent meanwhile, cap drops {cap_drops}, "
                    f"crossings lost {crossings_lost}")
    await conclude(env, copies, problems)
