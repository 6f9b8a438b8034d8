import cocotb

from env import variant_has_scrubber
from model import Decision
from refusals import RefusalPoller
from scenario import (
    ADDRESS_UNCORRECTABLE,
    read_counters,
    refused_address,
    report,
    started,
)
from traffic import Traffic, TriggerTraffic, random_payload
from upsets import CLEAN, UPSET_COUNTERS, Upsets, code_of, memory_handle
from words import NUM_COLUMNS, PHASES

RESERVE = 64

# usage counter upset

USAGE_LATENCY = 40
USAGE_COLUMN = 5
POOL_COLUMN = 9
# both bits are clear in any usage below 2,048, so the stored usage reads 6,144 too high, above every quota and
# enough to fill the shared count past the pool
USAGE_BITS = (11, 12)
USAGE_WARM = 100
USAGE_HELD = 60
USAGE_AFTER = 40
USAGE_RATE = 0.5
POOL_RATE = 2
BACKGROUND_RATE = 0.05
TRIGGER_RATE = 1 / 6
DEPOSIT_PHASE = 5


def usage_rates():
    rates = [BACKGROUND_RATE] * NUM_COLUMNS
    rates[USAGE_COLUMN] = USAGE_RATE
    rates[POOL_COLUMN] = 0.0
    return rates


def takes_of(env, column, first):
    return [take for take in env.takes[first:] if take.column == column]


# a take in the cycle before the deposit is decided after it
def takes_after(env, column, time):
    return [take for take in env.takes if take.column == column and take.time.cycle >= time - 1]


def counter_words(env, memory):
    """Decoded status and data of both words of the counter that ``memory`` names."""
    name = memory.replace("_twin", "")
    twin = name.replace("usage", "usage_twin") if name.startswith("usage") else "shared_twin"
    return [code_of(word).decode(int(memory_handle(env.dut, word, 0).value))[:2] for word in (name, twin)]


def events_between(env, first, last):
    return [event for event in env.events.events if first <= event.done_cycle <= last]


async def usage_traffic(dut, name, cycle_limit):
    env = await started(dut, name, cycle_limit, latency=USAGE_LATENCY, window=1, scrub_interval=0)
    traffic = Traffic(env, usage_rates())
    traffic.every_crossing(POOL_COLUMN, POOL_RATE)
    triggers = TriggerTraffic(env, TRIGGER_RATE)
    pollers = [RefusalPoller(env, USAGE_COLUMN), RefusalPoller(env, POOL_COLUMN)]
    traffic.start()
    triggers.start()
    for poller in pollers:
        poller.start()
    await env.bench.wait_crossings(USAGE_WARM)
    return env, traffic, triggers, pollers


def stop_traffic(traffic, triggers, pollers):
    for poller in pollers:
        poller.stop()
    traffic.stop()
    triggers.stop()


# one word of a counter at a time, each far enough from the last that its recount has ended
WORD_DEPOSITS = (f"usage{USAGE_COLUMN}", f"usage_twin{POOL_COLUMN}", "shared", "shared_twin")
WORD_GAP = 12


@cocotb.test()
async def usage_word_double_error(dut):
    env, traffic, triggers, pollers = await usage_traffic(dut, "usage_word_double_error", 80000)
    bench = env.bench
    upsets = Upsets(env)
    counter = ADDRESS_UNCORRECTABLE + 4 * UPSET_COUNTERS
    first_take = len(env.takes)
    first_cycle = bench.cycle
    counts = []
    words = []
    for memory in WORD_DEPOSITS:
        before = (await read_counters(env, [counter]))[counter]
        await bench.wait_phase(DEPOSIT_PHASE)
        upsets.double_in_data(memory, 0, low=USAGE_BITS[0])
        await bench.wait_crossings(WORD_GAP)
        words.append(counter_words(env, memory))
        after = (await read_counters(env, [counter]))[counter]
        counts.append(after - before)

    # the bad word was rewritten from the other one
    rewritten = [first == second and first[0] == CLEAN for first, second in words]
    stop_traffic(traffic, triggers, pollers)
    await env.drain(40000)

    # the other word keeps every count, so the model without a lost count decides every record
    answered = events_between(env, first_cycle, bench.cycle)
    later = {column: takes_of(env, column, first_take) for column in (USAGE_COLUMN, POOL_COLUMN)}
    recounted = [take for take in later[POOL_COLUMN] if "shared count recounted" in take.reasons]
    other = [take for takes in later.values() for take in takes
             if take.decision is not Decision.ADMIT and "shared count recounted" not in take.reasons]
    report(env, f"double errors in {', '.join(WORD_DEPOSITS)}: UNCORRECTABLE[11] counted {counts}, column "
                f"{USAGE_COLUMN} admitted {sum(take.decision is Decision.ADMIT for take in later[USAGE_COLUMN])} "
                f"of {len(later[USAGE_COLUMN])}, column {POOL_COLUMN} refused {len(recounted)} of "
                f"{len(later[POOL_COLUMN])} in the recounts, {len(answered)} events sent, both words clean and equal "
                f"{WORD_GAP} crossings after each deposit: {rewritten}")
    bench.check(counts == [1] * len(WORD_DEPOSITS), f"UNCORRECTABLE[11] counted {counts}, expected one per word")
    bench.check(all(rewritten), f"words of the counters after the deposits (status, value): {words}")
    bench.check(later[USAGE_COLUMN] and later[POOL_COLUMN], "no record of the two columns taken")
    bench.check(not other, f"decisions other than the recount refusals: {other[:2]}")
    bench.check(len(answered) >= 2, f"{len(answered)} events after the first upset")
    await env.finish()


@cocotb.test()
async def usage_counter_double_error(dut):
    await both_usage_words(dut, "usage_counter_double_error", twin_data=True)


@cocotb.test()
async def usage_counter_double_error_twin_intact(dut):
    # the twin keeps its data bits, so a column that went on from the twin would still be admitted
    await both_usage_words(dut, "usage_counter_double_error_twin_intact", twin_data=False)


async def both_usage_words(dut, name, twin_data):
    scrubber = variant_has_scrubber()
    env, traffic, triggers, pollers = await usage_traffic(dut, name, 160000)
    bench = env.bench
    upsets = Upsets(env)

    # both words of the column in one cycle, and its usage is far below 2,048, so the flip raises it
    counter = ADDRESS_UNCORRECTABLE + 4 * UPSET_COUNTERS
    before = (await read_counters(env, [counter]))[counter]
    await bench.wait_phase(DEPOSIT_PHASE)
    deposit_cycle = bench.cycle
    upsets.double_in_data(f"usage{USAGE_COLUMN}", 0, low=USAGE_BITS[0])
    if twin_data:
        upsets.double_in_data(f"usage_twin{USAGE_COLUMN}", 0, low=USAGE_BITS[0])
    else:
        upsets.double_in_check(f"usage_twin{USAGE_COLUMN}", 0)
    await bench.wait_crossings(USAGE_HELD)

    # the column is refused at its stored usage and the pool is closed for the column above its reserve
    after = (await read_counters(env, [counter]))[counter]
    deposit_time = env.now(deposit_cycle)
    stored = takes_after(env, USAGE_COLUMN, deposit_time)
    pool = takes_after(env, POOL_COLUMN, deposit_time)
    refused_quota = [take for take in stored if take.decision is Decision.REFUSE and "quota" in take.reasons]
    refused_pool = [take for take in pool if take.decision is Decision.REFUSE
                    and {"pool", "shared count recounted"} & set(take.reasons)]
    answered = events_between(env, deposit_cycle, bench.cycle)
    report(env, f"both usage words of column {USAGE_COLUMN} upset in cycle {deposit_time}: UNCORRECTABLE[11] counted "
                f"{after - before}, in the next {USAGE_HELD} crossings column {USAGE_COLUMN} was refused "
                f"{len(refused_quota)} of {len(stored)} times at its quota and column {POOL_COLUMN} "
                f"{len(refused_pool)} of {len(pool)} times by the pool, {len(answered)} events sent")
    bench.check(after - before == 2, f"UNCORRECTABLE[11] counted {after - before}, expected 2")
    bench.check(refused_quota, f"no record of column {USAGE_COLUMN} refused at the stored usage")
    bench.check(refused_pool, f"no record of column {POOL_COLUMN} refused with the pool closed")
    bench.check(len(answered) >= 2, f"{len(answered)} events in {USAGE_HELD} crossings after the upset")

    if scrubber:
        # the audit reloads the column, and decisions follow the model's sums again
        await bench.wait_until(lambda: env.model.usage_reloaded_by() is not None, 400 * PHASES,
                               "two index passes after the upset")
        reloaded_by = env.model.usage_reloaded_by()
        report(env, f"usage reload due by cycle {reloaded_by}")
        await bench.wait_until(lambda: env.now() > reloaded_by, reloaded_by - env.now() + 8 * PHASES,
                               "reload bound")
        settled = len(env.takes)
        await bench.wait_crossings(USAGE_AFTER)
        await bench.cycles(16)
        for column in (USAGE_COLUMN, POOL_COLUMN):
            await env.read(refused_address(column))
        repaired = {column: takes_of(env, column, settled) for column in (USAGE_COLUMN, POOL_COLUMN)}
        report(env, f"after the reload bound column {USAGE_COLUMN} admitted "
                    f"{sum(take.decision is Decision.ADMIT for take in repaired[USAGE_COLUMN])} of "
                    f"{len(repaired[USAGE_COLUMN])} and column {POOL_COLUMN} "
                    f"{sum(take.decision is Decision.ADMIT for take in repaired[POOL_COLUMN])} of "
                    f"{len(repaired[POOL_COLUMN])}")
        for column, takes in repaired.items():
            bench.check(takes and all(take.decision is Decision.ADMIT for take in takes),
                        f"column {column} after the reload: {[take.decision.name for take in takes]}")
        admitted = [take for take in takes_after(env, USAGE_COLUMN, deposit_time)
                    if take.decision is Decision.ADMIT]
        if admitted:
            report(env, f"first record of column {USAGE_COLUMN} admitted after the upset was taken in cycle "
                        f"{admitted[0].time.cycle}")
    stop_traffic(traffic, triggers, pollers)
    await env.drain(40000)

    if not scrubber:
        # without the audit the stored value stays until reset
        await env.check_counters()
        late = takes_after(env, USAGE_COLUMN, deposit_time)
        bench.check(all(take.decision is Decision.REFUSE for take in late),
                    f"column {USAGE_COLUMN} admitted without an audit: {[take.decision.name for take in late]}")
        bench.reset(4)
        await bench.wait_until(lambda: bench.in_reset, 4, "reset")
        await bench.wait_until(lambda: not bench.in_reset, 16, "reset released")
        await bench.wait_ready(4000)
        first_take = len(env.takes)
        for _ in range(4):
            env.columns.send(USAGE_COLUMN, random_payload(env.random))
        await bench.wait_until(env.columns.idle, 8 * PHASES, "records after the reset taken")
        await bench.cycles(16)
        refused = (await env.read(refused_address(USAGE_COLUMN))).read_data
        fresh = takes_of(env, USAGE_COLUMN, first_take)
        report(env, f"after the reset column {USAGE_COLUMN} had {refused} refused of {len(fresh)}")
        bench.check(len(fresh) == 4 and all(take.decision is Decision.ADMIT for take in fresh),
                    f"column {USAGE_COLUMN} after the reset: {[take.decision.name for take in fresh]}")
        await env.drain(4000)
    await env.finish()


# reserve at a full buffer

FULL_LATENCY = 500
FULL_COLUMN = 13
FULL_WARM = 520
FULL_SWEEP = 620
FULL_BACKLOG = 2
FULL_TRIGGER_RATE = 1 / 40
# the probing column sends its next record a random number of cycles after the last one was taken
PROBE_SPREAD = 16
SPARSE_COLUMNS = (0, 1)
SPARSE_RATE = 0.15
# a take in cycle t sees the return of column group k of a release that moves the expiry pointer in cycle a
# when t + 2 >= a + 1 + k
GROUP_SIZE = 4
DECISION_DEPTH = 2
EDGE_REACH = 8
ADMISSION_PHASES = (7, 0, 1, 2, 3, 4)


class FullLoad:
    """Keeps the other columns backlogged and sends one record of the probing column at a time.

    Two columns send now and then instead, because with every other column backlogged the round robin takes the
    probing column only in every other admission cycle.
    """

    def __init__(self, env, column):
        self.env = env
        self.column = column
        self.others = [other for other in range(NUM_COLUMNS) if other not in (column,) + SPARSE_COLUMNS]
        self.enabled = False
        self.due = None
        env.bench.cycle_hooks.append(self._tick)

    def _tick(self):
        env = self.env
        columns = env.columns
        if not self.enabled or env.bench.in_reset or not env.bench.ready:
            return
        for column in self.others:
            while columns.backlog(column) < FULL_BACKLOG:
                columns.send(column, random_payload(env.random))
        for column in SPARSE_COLUMNS:
            if env.random.random() < SPARSE_RATE / PHASES:
                columns.send(column, random_payload(env.random))
        if columns.backlog(self.column) or columns.in_flight[self.column]:
            return
        if self.due is None:
            self.due = env.bench.cycle + env.random.randrange(PROBE_SPREAD)
        elif env.bench.cycle >= self.due:
            columns.send(self.column, random_payload(env.random))
            self.due = None


def return_edge(env, take):
    moved = env.model.released_seen.get(take.crossing)
    if moved is None:
        return None
    return moved + 1 + take.column // GROUP_SIZE - DECISION_DEPTH


@cocotb.test()
async def reserve_at_release(dut):
    env = await started(dut, "reserve_at_release", 60000, latency=FULL_LATENCY, window=1,
                        quotas={FULL_COLUMN: RESERVE})
    bench = env.bench
    load = FullLoad(env, FULL_COLUMN)
    triggers = TriggerTraffic(env, FULL_TRIGGER_RATE)
    poller = RefusalPoller(env, FULL_COLUMN)
    load.enabled = True
    triggers.start()
    poller.start()
    await bench.wait_crossings(FULL_WARM)
    first_take = len(env.takes)
    first_time = env.now()
    await bench.wait_crossings(FULL_SWEEP)

    # the model takes its inputs in time order, so its count is taken through the queue of inputs
    held = []
    env.post(bench.cycle, lambda time: held.append(env.model.held_entries(time)))
    await env.read(refused_address(FULL_COLUMN))
    rate = (len(env.takes) - first_take) / ((env.now() - first_time) / PHASES)
    poller.stop()
    load.enabled = False
    triggers.stop()
    report(env, f"{held[0].low}..{held[0].high} entries held at the end of the sweep, {rate:.2f} "
                f"records taken per crossing")

    # offsets of the column's takes from the first take cycle that sees each return of its own records
    column_takes = [take for take in env.takes if take.column == FULL_COLUMN]
    edges = sorted({edge for edge in (return_edge(env, take) for take in column_takes
                                      if take.decision is Decision.ADMIT) if edge is not None})
    hits = {}
    phases = {}
    for edge in edges:
        for offset in range(-EDGE_REACH, EDGE_REACH + 1):
            if (edge + offset) % PHASES in ADMISSION_PHASES:
                phases[offset] = phases.get(offset, 0) + 1
        for take in column_takes:
            offset = take.time.cycle - edge
            if -EDGE_REACH <= offset <= EDGE_REACH:
                hits.setdefault(offset, []).append(take)
    # an offset that falls on an admission phase for most returns must be hit
    expected = {offset for offset, count in phases.items() if 2 * count > len(edges)}
    refused_below = [take for take in column_takes if take.decision is Decision.REFUSE
                     and "quota" not in take.reasons]
    open_takes = [take for take in column_takes if take.decision not in (Decision.ADMIT, Decision.REFUSE)]
    histogram = ", ".join(f"{offset}: {len(hits[offset])}" for offset in sorted(hits))
    report(env, f"{len(edges)} returns of column {FULL_COLUMN}, its takes by offset from the return {histogram}")
    bench.check(edges, f"no record of column {FULL_COLUMN} was returned")
    missed = sorted(expected - set(hits))
    bench.check(not missed, f"no take of column {FULL_COLUMN} at offsets {missed} from a return")
    bench.check(not refused_below, f"records of column {FULL_COLUMN} refused below its quota: {refused_below[:2]}")
    bench.check(not open_takes, f"{len(open_takes)} decisions of column {FULL_COLUMN} not exact: {open_takes[:2]}")
    await env.drain(40000)
    await env.finish()
