import cocotb

from model import Decision
from scenario import late_address, quota_address, refused_address, report, started
from traffic import poisson, random_payload
from upsets import Upsets
from words import CHANNEL_EVENT, NUM_COLUMNS, NUM_SLOTS, PHASES

ADMISSION_PHASES = (7, 0, 1, 2, 3, 4)
TAKES_PER_CROSSING = 6
TAKE_GAP_LIMIT = 16
# a record sent in cycle x is counted as offered from cycle x + 2, the first take cycle that the credit grants
# after ready allow for a record sent on the first credit
OFFER_DELAY = 2
LATENCY_MIN = 4
RESERVE = 64
QUOTA_RESET = 4096
TRIGGERS_KEPT = 30
HOT_BACKLOG = 2
# a take in cycle t is judged from the counts of cycle t - 1, which include the records taken up to cycle t - 4, and
# from the count-cap decisions of records taken up to cycle t - 3, so a record may wait while the admissions that
# make it a refusal are still being decided
COUNTS_SEEN = 4
COUNT_CAP_SEEN = 3

# a record sent at phase 0 has 23 admission phases at latency 4, and at 0.25 records per column round robin alone can
# hold a column with a few records queued for longer than that, so the other columns send 0.1 each
QUIET_RATE = 0.1

# releases stop once a copy waits for room in the event buffer
BLOCK_WINDOW = 4
BLOCK_SPACING = 4
BLOCK_BACKLOG = 16
BLOCK_TRIGGERS = 20


class TakeGaps:
    """Admission-phase cycles without a take while a record is offered, as seen on column_credit."""

    def __init__(self, env):
        self.env = env
        self.run = 0
        self.waiting = set()
        self.longest = 0
        self.longest_at = None
        self.take_cycles = set()
        self.before = {}
        self.per_crossing = {}
        env.columns.take_listeners.append(self._taken)
        env.bench.cycle_hooks.append(self._tick)

    def _taken(self, sent):
        self.take_cycles.add(sent.take_cycle)
        crossing = self.env.crossings_since_reset(sent.take_cycle)
        self.per_crossing[crossing] = self.per_crossing.get(crossing, 0) + 1

    def _tick(self):
        env = self.env
        bench = env.bench
        if bench.in_reset or not bench.ready:
            self.run = 0
            self.waiting = set()
            return

        # the credit of this cycle settles the take of the cycle before
        cycle = bench.cycle - 1
        if bench.phase_of(cycle) not in ADMISSION_PHASES:
            return
        if cycle in self.take_cycles:
            if self.run:
                self.before[cycle] = (self.run, frozenset(self.waiting))
            self.run = 0
            self.waiting = set()
            return
        offered = {column for column, flight in enumerate(env.columns.in_flight)
                   if flight and flight[0].cycle <= cycle - OFFER_DELAY}
        if not offered:
            self.run = 0
            self.waiting = set()
            return
        self.run += 1
        self.waiting |= offered
        if self.run > self.longest:
            self.longest = self.run
            self.longest_at = cycle

    def busiest(self):
        return max(self.per_crossing.values(), default=0)

    def waited_among(self, take, columns):
        """Admission-phase cycles without a take before ``take`` while only ``columns`` had records offered."""
        run, offered = self.before.get(self.env.bench.origin + take.time.cycle, (0, frozenset()))
        return run if offered <= set(columns) else 0


class ColumnLoad:
    """Hot columns kept backlogged and quiet columns sending Poisson counts at the start of each crossing."""

    def __init__(self, env):
        self.env = env
        self.hot = {}
        self.quiet = {}
        self.quiet_delay = 0
        env.bench.cycle_hooks.append(self._tick)

    def start_hot(self, column, stamp=None):
        self.hot[column] = stamp

    def stop_hot(self):
        self.hot = {}

    def start_quiet(self, columns, rate, delay=0):
        self.quiet = {column: rate for column in columns}
        self.quiet_delay = delay

    def stop_quiet(self):
        self.quiet = {}

    def _send(self, column, stamp):
        self.env.columns.send(column, random_payload(self.env.random),
                              stamp=None if stamp is None else stamp % NUM_SLOTS)

    def _tick(self):
        env = self.env
        bench = env.bench
        if bench.in_reset or not bench.ready:
            return
        columns = env.columns
        crossing = env.crossings_since_reset(bench.cycle + 1)
        for column, stamp in self.hot.items():
            while columns.backlog(column) < HOT_BACKLOG:
                self._send(column, None if stamp is None else stamp(crossing))

        # queued for phase 0 of the next cycle
        if bench.phase_of(bench.cycle + 1) != 0:
            return
        for column, rate in self.quiet.items():
            for _ in range(poisson(env.random, rate)):
                self._send(column, crossing - self.quiet_delay if self.quiet_delay else None)


class TriggerPlan:
    """Triggers at a fixed spacing, never more than the queue keeps while the event channel is held."""

    def __init__(self, env):
        self.env = env
        self.fired = 0
        self.task = None

    def start(self, spacing, limit=TRIGGERS_KEPT, probability=1.0):
        self.stop()
        self.task = cocotb.start_soon(self._run(spacing, limit, probability))

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    async def _run(self, spacing, limit, probability):
        env = self.env
        bench = env.bench
        while self.fired < limit:
            if env.random.random() < probability:
                target = env.crossings_since_reset(bench.cycle) + 1
                env.triggers.fire(phase=env.random.randrange(PHASES), cycle=env.crossing_cycle(target))
                self.fired += 1
            await bench.wait_crossings(spacing)


def release_backlog(env):
    if env.expiry.last is None:
        return 0
    return (env.bench.write_pointer - env.expiry.last) % NUM_SLOTS


async def block_releases(env, plan):
    # at latency 4 about six crossings hold records, so a column gets past its reserve only while releases wait. The
    # event channel gets no credit, so the reader fills the event buffer and the next copy waits.
    bench = env.bench
    plan.start(BLOCK_SPACING, BLOCK_TRIGGERS)
    await bench.wait_until(lambda: release_backlog(env) > BLOCK_BACKLOG, (BLOCK_TRIGGERS * BLOCK_SPACING + 40) * PHASES,
                           "releases held by the full event buffer")
    plan.stop()
    return env.crossings_since_reset(bench.cycle)


def hold_event_channel(env):
    env.receiver.withhold(CHANNEL_EVENT)


def refusals_of(env, columns, cause=None, first=0, last=None):
    return [take for take in env.takes[first:last] if take.column in columns and take.decision is Decision.REFUSE
            and (cause is None or cause in take.reasons)]


def last_change(env, take):
    """Cycle of the last take before ``take`` whose admission can turn its decision into this refusal."""
    count_cap = "count cap" in take.reasons

    def moves(other):
        if other.decision is not Decision.ADMIT or other.time.cycle >= take.time.cycle:
            return False
        if count_cap:
            return other.column == take.column and other.crossing == take.crossing
        return other.column == take.column or getattr(other, "above_reserve", False)

    return max((other.time.cycle for other in env.takes if moves(other)), default=None)


def excused(env, take):
    # the last cycle of the wait is the admission phase just before the take
    last = take.time.cycle - 1
    while last % PHASES not in ADMISSION_PHASES:
        last -= 1
    seen = COUNT_CAP_SEEN if "count cap" in take.reasons else COUNTS_SEEN
    change = last_change(env, take)
    return change is not None and last < change + seen


async def wait_refused(env, columns, cause, limit, what):
    await env.bench.wait_until(lambda: all(refusals_of(env, [column], cause) for column in columns), limit, what)


async def settle_and_judge(env, load, gaps, plan, hot, quiet, cause, phases, immediate, extra=""):
    bench = env.bench
    first_take = phases[0][1]
    load.stop_quiet()
    load.stop_hot()
    plan.stop()
    await bench.wait_until(env.columns.idle, 64 * PHASES, "column FIFOs empty")
    env.receiver.withhold(CHANNEL_EVENT, False)
    await env.drain(60000)
    await bench.cycles(16)

    # counters read at the ports, each read also checked against the model by the environment
    hot_refused = {}
    model_refused = {}
    for column in hot:
        hot_refused[column] = (await env.read(refused_address(column))).read_data
        model_refused[column] = env.model.counter(refused_address(column), env.now())
    quiet_drops = {}
    for column in quiet:
        refused = (await env.read(refused_address(column))).read_data
        late = (await env.read(late_address(column))).read_data
        if refused or late:
            quiet_drops[column] = (refused, late)

    # decisions of the refusal phase
    phase_takes = env.takes[first_take:]
    quiet_takes = [take for take in phase_takes if take.column in quiet]
    quiet_not_admitted = [take for take in quiet_takes if take.decision is not Decision.ADMIT]

    # A record whose bank leaves service before its decision is refused (interface specification, Admission), so
    # a quiet record taken as the banks are taken out may be refused. Only a refusal that the model gives for that
    # reason alone is excused.
    leaving = [take for take in quiet_not_admitted
               if take.decision is Decision.REFUSE and take.reasons == ("bank may have left service",)]
    quiet_not_admitted = [take for take in quiet_not_admitted if take not in leaving]
    excused_refusals = {column: sum(1 for take in leaving if take.column == column) for column in quiet}
    quiet_drops = {column: drops for column, drops in quiet_drops.items()
                   if drops != (excused_refusals[column], 0)}
    excused_mask = sum(1 << take.column for take in leaving)
    ends = [start for _, start in phases[1:]] + [None]
    by_phase = {name: len(refusals_of(env, hot, cause, start, end)) for (name, start), end in zip(phases, ends)}
    open_takes = [take for take in env.takes if take.decision is Decision.EITHER]
    # refusals that the take rule takes at once, since no usage return or audit reload comes near them here
    no_wait = [take for take in refusals_of(env, hot) if any(name in take.reasons for name in immediate)]
    waited = [(take, gaps.waited_among(take, hot)) for take in no_wait if gaps.waited_among(take, hot)]
    lagged = [(take, run) for take, run in waited if excused(env, take)]
    waited = [(take, run) for take, run in waited if not excused(env, take)]

    # truncation bits of every event against the model. A record taken as a bank leaves service may have been
    # refused, so the model leaves its bit open even after REFUSED has shown it admitted.
    hot_mask = sum(1 << column for column in hot)
    quiet_mask = sum(1 << column for column in quiet)
    expected_events = env.model.expected_events()
    flag_errors = []
    affected = 0
    open_events = 0
    for event, expected in zip(env.events.events, expected_events):
        truncated = event.summary.truncated
        if truncated & ~expected.truncated_may or expected.truncated_must & ~truncated:
            flag_errors.append(f"tag {event.tag} crossing {event.header.crossing}: truncated {truncated:#06x}, model "
                               f"{expected.truncated_must:#06x} to {expected.truncated_may:#06x}")
        affected += bool(expected.truncated_must & hot_mask)
        open_events += expected.truncated_must != expected.truncated_may
    quiet_flagged = sum(1 for event in env.events.events if event.summary.truncated & quiet_mask & ~excused_mask)
    quiet_delivered = sum(1 for event in env.events.events for record, _ in event.records if record.column in quiet)

    report(env, f"{len(quiet_takes)} records of the other columns taken in the refusal phase, "
                f"{len(quiet_not_admitted)} not admitted, {len(leaving)} refused as their bank left service, "
                f"{quiet_delivered} records of theirs delivered in events, REFUSED or LATE of the other columns "
                f"beyond those {quiet_drops or 'all zero'}")
    report(env, f"hot columns refused {hot_refused} (model {[str(value) for value in model_refused.values()]}), "
                f"refusals by the {cause} test {by_phase}, {affected} of {len(env.events.events)} events flag a "
                f"hot column ({open_events} with bits the model leaves open), {plan.fired} triggers")
    report(env, f"longest run of admission-phase cycles without a take while a record was offered {gaps.longest} "
                f"(cycle {gaps.longest_at}, limit {TAKE_GAP_LIMIT}), at most {gaps.busiest()} takes in one crossing, "
                f"{len(waited) + len(lagged)} of {len(no_wait)} refusals by {' or '.join(immediate)} taken after "
                f"admission-phase cycles without a take while only hot columns were offered, "
                f"{len(lagged)} of them while the admission that made them a refusal was being decided"
                f"{extra}")
    bench.check(not quiet_drops, f"other columns lost records (REFUSED, LATE): {quiet_drops}")
    bench.check(not quiet_not_admitted, f"records of other columns not admitted: {quiet_not_admitted[:2]}")
    bench.check(quiet_takes, "no record of the other columns taken in the refusal phase")
    bench.check(all(by_phase.values()), f"refusals of the hot columns by the {cause} test {by_phase}")
    bench.check(not open_takes, f"{len(open_takes)} decisions left open by the model, first {open_takes[:1]}")
    for column in hot:
        bench.check(model_refused[column].exact and hot_refused[column] == model_refused[column].low,
                    f"column {column} refused {hot_refused[column]}, model {model_refused[column]}")
    bench.check(len(expected_events) == len(env.events.events),
                f"{len(env.events.events)} events, model {len(expected_events)}")
    bench.check(affected > 0, "no event covers a crossing with a refusal of a hot column")
    bench.check(not quiet_flagged, f"{quiet_flagged} events flag a column that lost nothing")
    bench.check(not flag_errors, f"{len(flag_errors)} events with wrong truncation bits, first {flag_errors[:3]}")
    bench.check(gaps.longest <= TAKE_GAP_LIMIT,
                f"{gaps.longest} admission-phase cycles without a take up to cycle {gaps.longest_at}")
    bench.check(gaps.busiest() <= TAKES_PER_CROSSING, f"{gaps.busiest()} takes in one crossing")
    bench.check(not waited, f"{len(waited)} refused records waited while only hot columns were offered, first "
                            f"{[(take.time, take.reasons, run, last_change(env, take)) for take, run in waited[:3]]}")
    await env.finish()


def probes(env, hot):
    """The load, take, trigger and upset helpers of one case, with STATUS polled every crossing."""
    helpers = ColumnLoad(env), TakeGaps(env), TriggerPlan(env), Upsets(env)
    quiet = [column for column in range(NUM_COLUMNS) if column not in hot]
    cocotb.start_soon(env.poll_status(1))
    return (*helpers, quiet)


async def take_banks_out(env, upsets, banks):
    for bank in banks:
        upsets.double_in_check(f"free_head{bank}", 0)
        await env.bench.cycles(8)
    mask = sum(1 << bank for bank in banks)
    await env.bench.wait_until(lambda: env.quarantined & mask == mask, 64, f"banks {banks} out of service")


# two banks out leave four prefetched entries, so a refused record that waited for one would show there
BANKS_OUT = (2, 3)

# threshold

THRESHOLD_HOT = 0
THRESHOLD_LOW = 0
THRESHOLD_CROSSINGS = 120
THRESHOLD_TRIGGER_SPACING = 16


@cocotb.test()
async def refusals_threshold(dut):
    env = await started(dut, "refusals_threshold", 40000, latency=LATENCY_MIN, window=BLOCK_WINDOW,
                        threshold=THRESHOLD_LOW, setup=hold_event_channel)
    bench = env.bench
    load, gaps, plan, upsets, quiet = probes(env, [THRESHOLD_HOT])

    # with the releases held the hot column climbs past its reserve until the threshold refuses it
    load.start_hot(THRESHOLD_HOT)
    blocked = await block_releases(env, plan)
    await wait_refused(env, [THRESHOLD_HOT], "threshold", 120 * PHASES, "hot column refused by the threshold")

    phases = [("four banks", len(env.takes))]
    load.start_quiet(quiet, QUIET_RATE)
    plan.start(THRESHOLD_TRIGGER_SPACING)
    await bench.wait_crossings(THRESHOLD_CROSSINGS)

    # the pool shrinks to 1,024 entries, and the usage held stays above the threshold
    await take_banks_out(env, upsets, BANKS_OUT)
    phases.append(("two banks out", len(env.takes)))
    await bench.wait_crossings(THRESHOLD_CROSSINGS)
    backlog = release_backlog(env)
    await settle_and_judge(env, load, gaps, plan, [THRESHOLD_HOT], quiet, "threshold", phases, ("threshold",),
                           f", releases held from crossing {blocked}, {backlog} crossings unreleased at the end")


# pool

POOL_HOT = (0, 1, 2)
# with every bank in service the pool never fills, because a slot is held for at most 508 crossings of six records,
# so two banks go out and three columns holding 350 entries above their reserves each fill the 1,024 entries left
POOL_QUOTA = RESERVE + 350
POOL_FILL_CROSSINGS = 260
POOL_CROSSINGS = 160
POOL_TRIGGER_SPACING = 12


@cocotb.test()
async def refusals_pool(dut):
    quotas = {column: POOL_QUOTA for column in POOL_HOT}
    env = await started(dut, "refusals_pool", 40000, latency=LATENCY_MIN, window=BLOCK_WINDOW, quotas=quotas,
                        setup=hold_event_channel)
    bench = env.bench
    load, gaps, plan, upsets, quiet = probes(env, POOL_HOT)

    # the hot columns fill up to their quotas while the releases are held
    for column in POOL_HOT:
        load.start_hot(column)
    blocked = await block_releases(env, plan)
    await wait_refused(env, POOL_HOT, "quota", POOL_FILL_CROSSINGS * PHASES, "hot columns at their quotas")

    # the default build rebuilds the banks only once the releases resume
    await take_banks_out(env, upsets, BANKS_OUT)
    for column in POOL_HOT:
        await env.write(quota_address(column), QUOTA_RESET)
    await wait_refused(env, POOL_HOT, "pool", 16 * PHASES, "hot columns refused by the full pool")

    phases = [("two banks out", len(env.takes))]
    load.start_quiet(quiet, QUIET_RATE)
    plan.start(POOL_TRIGGER_SPACING)
    await bench.wait_crossings(POOL_CROSSINGS)
    backlog = release_backlog(env)
    held = env.crossings_since_reset(bench.cycle) - blocked
    await settle_and_judge(env, load, gaps, plan, list(POOL_HOT), quiet, "pool", phases, ("quota", "pool"),
                           f", releases held for {held} crossings, {backlog} crossings unreleased at the end")


# count cap

CAP_HOT = 0
# a crossing must stay open for more than 64 / 6 crossings before one column can fill it, and longer with two banks
# out, so the other columns send each record LATENCY - 4 crossings after its stamp, which leaves them the time they
# have at the smallest latency
CAP_LATENCY = 48
CAP_WINDOW = 2
CAP_QUIET_DELAY = CAP_LATENCY - LATENCY_MIN
CAP_EPOCH = CAP_LATENCY - 6
# the default build rebuilds banks about 180 crossings after they leave service at this latency
CAP_CROSSINGS = 150
CAP_TRIGGER_RATE = 1 / 3


@cocotb.test()
async def refusals_count_cap(dut):
    env = await started(dut, "refusals_count_cap", 40000, latency=CAP_LATENCY, window=CAP_WINDOW)
    bench = env.bench
    load, gaps, plan, upsets, quiet = probes(env, [CAP_HOT])
    await bench.wait_until(lambda: env.timeline.trigger_pointer(env.crossings_since_reset(bench.cycle)) >= 0,
                           (CAP_LATENCY + 8) * PHASES, "trigger pointer running")

    # the hot column stamps a whole epoch with its first crossing, which stays open to the end of the epoch
    base = env.crossings_since_reset(bench.cycle) + 1
    phases = [("four banks", len(env.takes))]
    load.start_hot(CAP_HOT, stamp=lambda crossing: crossing - (crossing - base) % CAP_EPOCH)
    load.start_quiet(quiet, QUIET_RATE, delay=CAP_QUIET_DELAY)
    plan.start(1, 2 * CAP_CROSSINGS, CAP_TRIGGER_RATE)
    await bench.wait_crossings(CAP_CROSSINGS)

    await take_banks_out(env, upsets, BANKS_OUT)
    phases.append(("two banks out", len(env.takes)))
    await bench.wait_crossings(CAP_CROSSINGS)
    await settle_and_judge(env, load, gaps, plan, [CAP_HOT], quiet, "count cap", phases, ("count cap",),
                           f", epochs of {CAP_EPOCH} crossings at latency {CAP_LATENCY}")
