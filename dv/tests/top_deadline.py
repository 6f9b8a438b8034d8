from collections import Counter
from dataclasses import dataclass

import cocotb

from model import Decision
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
from traffic import TriggerTraffic, random_payload
from words import NUM_COLUMNS, NUM_SLOTS, PHASES

DENSE_RECORDS_PER_COLUMN = 8
OPEN_COLUMNS = (0, 5, 10, 15)
CLUSTER_RECORDS = 4
CLUSTER_PERIOD = 10
SLEW_START = 520
SLEW_CROSSINGS = 128


@dataclass
class CrossingCopy:
    tag: int
    crossing: int
    admitted: int
    delivered: int
    missing: int
    summary_lag: int
    truncated: int
    unexpected_truncation: int
    crossing_lost: bool


# The receiver returns every event credit at once, so the model allows no copy to be cut at the slot deadline.
# Mismatches are collected instead of ending the run, so that the result line gives the whole shortfall.
def flowing(env):
    env.output_flows = True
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
        for index, crossing in enumerate(expected.crossings):
            delivered = Counter((word.column, word.record) for word, _ in event.records
                                if word.record % NUM_SLOTS == crossing % NUM_SLOTS)
            admitted = Counter(expected.records[index])
            copies.append(CrossingCopy(
                tag=event.tag,
                crossing=crossing,
                admitted=sum(admitted.values()),
                delivered=sum(delivered.values()),
                missing=sum((admitted - delivered).values()),
                summary_lag=summary_crossing - crossing,
                truncated=summary.truncated,
                unexpected_truncation=summary.truncated & ~expected.truncated_may,
                crossing_lost=summary.crossing_lost,
            ))
    return copies


def describe(copy):
    return (f"crossing {copy.crossing % NUM_SLOTS} (tag {copy.tag}) with {copy.delivered} of {copy.admitted} "
            f"admitted records, summary at write - crossing = {copy.summary_lag}, truncated {copy.truncated:#06x}"
            f"{', crossing_lost' if copy.crossing_lost else ''}")


def is_cut(copy):
    return copy.missing > 0 or copy.crossing_lost


def copy_problems(copies):
    problems = []
    cut = [copy for copy in copies if is_cut(copy)]
    if cut:
        problems.append(f"{len({copy.crossing for copy in cut})} of {len({copy.crossing for copy in copies})} "
                        f"crossings cut with the output flowing, first {describe(cut[0])}")
    flagged = {copy.tag: copy.unexpected_truncation for copy in copies if copy.unexpected_truncation}
    if flagged:
        tag, bits = next(iter(flagged.items()))
        problems.append(f"{len(flagged)} events with truncation bits the model does not allow, first tag {tag} "
                        f"with {bits:#06x}")
    return problems


async def lost_counters(env):
    cap_drops = (await env.read(ADDRESS_RUN_CAP_DROPS)).read_data
    crossings_lost = (await env.read(ADDRESS_CROSSINGS_LOST)).read_data
    problems = []
    if cap_drops:
        problems.append(f"RUN_CAP_DROPS {cap_drops}")
    if crossings_lost:
        problems.append(f"CROSSINGS_LOST {crossings_lost}")
    return cap_drops, crossings_lost, problems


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
    cap_drops, crossings_lost, counter_problems = await lost_counters(env)
    problems = [] if admitted == sent else [f"the model admits {admitted} of {sent} records"]
    problems += copy_problems(copies) + counter_problems
    for copy in copies:
        report(env, f"{sent} records taken within {taken} crossings, {describe(copy)}, cap drops {cap_drops}, "
                    f"crossings lost {crossings_lost}")
    bench.check(len(copies) == 1, f"{len(copies)} crossings in the events, expected 1")
    bench.check(not problems, "; ".join(problems))
    await env.finish()


@cocotb.test()
async def dense_crossing_latency_500(dut):
    await dense_crossing(dut, 500)


@cocotb.test()
async def dense_crossing_latency_496(dut):
    await dense_crossing(dut, 496)


@cocotb.test()
async def dense_crossing_latency_492(dut):
    await dense_crossing(dut, 492)


# Every column sees a cluster of hits in one crossing every CLUSTER_PERIOD crossings. That is slightly more than
# the 6/16 of a record per crossing that round robin takes from it, so no column runs dry, and the open columns
# leave 16 admitted records in every cluster crossing.
class Clusters:
    def __init__(self, env):
        self.env = env
        self.enabled = False
        env.bench.cycle_hooks.append(self._tick)

    def start(self):
        self.enabled = True

    def stop(self):
        self.enabled = False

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


@cocotb.test()
async def latency_drop_under_load(dut):
    closed = {column: 0 for column in range(NUM_COLUMNS) if column not in OPEN_COLUMNS}
    env = await started(dut, "latency_drop_under_load", (SLEW_START + SLEW_CROSSINGS + 400) * PHASES + 8000,
                        latency=500, window=2, quotas=closed, setup=flowing)
    bench = env.bench
    ready_crossing = env.crossings_since_reset(bench.cycle)

    # every column backlogged, so admission takes a record for an open crossing in every admission phase
    clusters = Clusters(env)
    clusters.start()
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
    clusters.stop()
    await env.drain(12000)

    copies = crossing_copies(env)
    cap_drops, crossings_lost, counter_problems = await lost_counters(env)
    accepted = (await env.read(ADDRESS_TRIGGERS_ACCEPTED)).read_data
    lost = (await env.read(ADDRESS_TRIGGERS_LOST)).read_data
    problems = copy_problems(copies) + counter_problems
    slew_copies = [copy for copy in copies if env.timeline.reached(copy.crossing) >= slew_from]
    cut = sorted({copy.crossing for copy in slew_copies if is_cut(copy)})
    report(env, f"{len(env.events.events)} events for {accepted} triggers accepted and {lost} lost, "
                f"{len({copy.crossing for copy in slew_copies})} crossings closed in the slew, {len(cut)} of them "
                f"cut, cap drops {cap_drops}, crossings lost {crossings_lost}")
    for copy in copies:
        if is_cut(copy):
            report(env, describe(copy))
    bench.check(not problems, "; ".join(problems))
    await env.finish()
