from collections import Counter

import cocotb

from env import variant_has_scrubber
from model import Decision
from scenario import (
    ADDRESS_CORRECTED,
    ADDRESS_CROSSINGS_LOST,
    ADDRESS_UNCORRECTABLE,
    UPSET_EVENT_BUFFER,
    quota_address,
    read_counters,
    refused_address,
    report,
    started,
    trigger_crossing,
)
from traffic import Traffic, TriggerTraffic, random_payload
from upsets import CLEAN, UPSET_COUNTERS, Hsiao, code_of, flip, list_entries, memory_handle, Upsets
from words import CHANNEL_EVENT, NUM_COLUMNS, NUM_SLOTS, PHASES

LATENCY = 500
SLOT_DEADLINE = 508
NUM_BANKS = 4
BANK_DEPTH = 1024
LINK_BITS = (0, 1)

# Two crossings of 160 records ahead of the dense ones fill the event buffer of 256 records while the receiver
# withholds event credits, so no copy of a dense crossing can start before the credits come back.
FILL_PER_COLUMN = 10
DENSE_PER_COLUMN = 8
FILL_CROSSINGS = 2
ADMISSION_CROSSINGS = 120
CAPTURE_AFTER_CLOSE = 502

# kept slot word from bit 0 up: list codewords of banks 0 to 3, column counts, drop mask
LIST_CODE = Hsiao(31)
COUNT_CODE = Hsiao(97)
DROP_CODE = Hsiao(17)
KEPT_FIELDS = {f"list{bank}": (bank * LIST_CODE.width, LIST_CODE) for bank in range(NUM_BANKS)}
KEPT_FIELDS["count"] = (NUM_BANKS * LIST_CODE.width, COUNT_CODE)
KEPT_FIELDS["drop"] = (NUM_BANKS * LIST_CODE.width + COUNT_CODE.width, DROP_CODE)
KEPT_WIDTH = 280

# quarantine case
OTHER_PER_COLUMN = 2
OTHER_COLUMNS = range(8)
OTHER_AFTER = 300
QUARANTINE_LIMIT = 4 * BANK_DEPTH
REBUILD_MARGIN = 40

# usage probes
PROBE_COLUMN = 3
PROBE_QUOTA = DENSE_PER_COLUMN
PROBE_GAP = 8
USAGE_COLUMN = 5
# both bits are clear in any usage below 2,048, so the stored usage reads 6,144 too high, above every quota
USAGE_BITS = (11, 12)
HELD_PASSES = 3
RELOAD_PASSES = 4
RELOAD_PROBES = 24

# reset and slot reuse cases
BACKGROUND_RATE = 0.08
TRIGGER_RATE = 1 / 4
TRAFFIC_CROSSINGS = 80
REUSE_RECORDS = 4


def kept_handle(dut, run):
    return dut.u_matcher.u_reader.u_slot_ram.memory[run]


def kept_fields(value):
    fields = {}
    for name, (low, code) in KEPT_FIELDS.items():
        status, data, _ = code.decode(value >> low & ((1 << code.width) - 1))
        fields[name] = (status, data)
    return fields


def index_fields(dut, slot):
    fields = {}
    for name in KEPT_FIELDS:
        status, data, _ = code_of(name).decode(int(memory_handle(dut, name, slot).value))
        fields[name] = (status, data)
    return fields


def kept_bit(name, bit):
    return KEPT_FIELDS[name][0] + bit


def stalled(env):
    env.stop_on_mismatch = False


class Plan:
    """Crossings filled with records and triggered once each.

    Runs are allocated in crossing order from 0 after reset, so the plan's crossings hold runs 0 upward when no
    crossing was covered before them.
    """

    def __init__(self, env, dense):
        self.env = env
        first = env.crossings_since_reset(env.bench.cycle) + 1
        self.fills = [first + index for index in range(FILL_CROSSINGS)]
        self.dense = [first + FILL_CROSSINGS + index for index in range(dense)]
        self.crossings = self.fills + self.dense
        self.tags = {}
        self.captured = {}
        self.first_take = len(env.takes)

    def run(self, crossing):
        return self.crossings.index(crossing)

    def per_column(self, crossing):
        return FILL_PER_COLUMN if crossing in self.fills else DENSE_PER_COLUMN

    async def fill(self):
        env = self.env
        bench = env.bench
        for crossing in self.crossings:
            await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= crossing, 4 * PHASES,
                                   f"crossing {crossing}")
            for column in range(NUM_COLUMNS):
                for _ in range(self.per_column(crossing)):
                    env.columns.send(column, random_payload(env.random), stamp=crossing % NUM_SLOTS)

    async def trigger(self):
        env = self.env
        await env.bench.wait_until(env.columns.idle, ADMISSION_CROSSINGS * PHASES, "records of the plan taken")
        for crossing in self.crossings:
            self.tags[crossing] = await trigger_crossing(env, crossing, phase=2)

    async def capture(self):
        # the slots are stable once closed and are cleared at their holds
        env = self.env
        bench = env.bench
        moment = self.dense[-1] + CAPTURE_AFTER_CLOSE
        await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= moment, (moment + 2) * PHASES,
                               "dense crossings closed")
        for crossing in self.dense:
            slot = crossing % NUM_SLOTS
            fields = index_fields(env.dut, slot)
            entries = {bank: list_entries(env.dut, bank, slot) for bank in range(NUM_BANKS)}
            records = {}
            for bank, chain in entries.items():
                for entry in chain:
                    word = int(memory_handle(env.dut, f"data{bank}", entry).value)
                    records.setdefault(bank, []).append(code_of(f"data{bank}").decode(word)[1])
            self.captured[crossing] = (fields, records)

    def taken(self, crossing):
        return [take for take in self.env.takes[self.first_take:] if take.crossing == crossing]

    def event(self, crossing):
        tag = self.tags.get(crossing)
        return next((event for event in self.env.events.events if event.tag == tag), None)

    async def wait_events(self, limit):
        await self.env.bench.wait_until(lambda: all(self.event(crossing) for crossing in self.crossings), limit,
                                        "events of the plan")


async def wait_held(env, crossing):
    """Waits until the expiry pointer has passed ``crossing`` at its slot deadline."""
    bench = env.bench

    def passed():
        last = env.expiry.last
        return (last is not None and env.crossings_since_reset(bench.cycle) >= crossing + SLOT_DEADLINE
                and 0 < (last - crossing) % NUM_SLOTS < NUM_SLOTS // 2)

    limit = (crossing + SLOT_DEADLINE + 16 - env.crossings_since_reset(bench.cycle)) * PHASES
    await bench.wait_until(passed, limit, f"expiry pointer past crossing {crossing % NUM_SLOTS}")


def check_kept_word(env, plan, crossing):
    """The kept word of the crossing's run must hold the codewords that its index slot held."""
    run = plan.run(crossing)
    value = kept_handle(env.dut, run).value
    env.bench.check(len(value) == KEPT_WIDTH, f"kept word of run {run} has {len(value)} bits")
    kept = kept_fields(int(value))
    index, _ = plan.captured[crossing]
    differ = [name for name in KEPT_FIELDS if kept[name] != index[name] or index[name][0] != CLEAN]
    env.bench.check(not differ, f"kept word of run {run} differs from slot {crossing % NUM_SLOTS} in {differ}: "
                                f"kept {kept}, index {index}")


def deposit_kept(env, plan, crossing, bits):
    """Flips ``bits`` of the kept word of the crossing's run, given as (field, bit in its codeword) pairs."""
    run = plan.run(crossing)
    names = sorted({name for name, _ in bits})

    def action():
        flip(kept_handle(env.dut, run), [kept_bit(name, bit) for name, bit in bits])
        for name in names:
            field_bits = [bit for other, bit in bits if other == name]
            bank = int(name[4:]) if name.startswith("list") else None

            def tell(time, name=name, bank=bank, field_bits=field_bits):
                env.model.kept_word_upset(time, crossing, name.rstrip("0123456789"), bank, field_bits)

            env.post(env.bench.cycle, tell)

    env.bench.actions.append(action)


def delivered(event, crossing):
    return Counter((word.column, word.record) for word, _ in event.records
                   if word.record % NUM_SLOTS == crossing % NUM_SLOTS)


def copy_problems(plan, crossing, missing_allowed=None):
    """Differences between the records admitted for the crossing and those its event carried."""
    event = plan.event(crossing)
    if event is None:
        return [f"no event for crossing {crossing % NUM_SLOTS}"]
    takes = plan.taken(crossing)
    admitted = Counter((take.column, take.record) for take in takes if take.decision is Decision.ADMIT)
    problems = []
    if len(admitted) != len(takes) or len(takes) != NUM_COLUMNS * plan.per_column(crossing):
        problems.append(f"crossing {crossing % NUM_SLOTS}: {len(admitted)} of {len(takes)} takes admitted")
    seen = delivered(event, crossing)
    missing = admitted - seen - (missing_allowed or Counter())
    extra = seen - admitted
    if missing:
        problems.append(f"crossing {crossing % NUM_SLOTS}: {sum(missing.values())} admitted records missing")
    if extra:
        problems.append(f"crossing {crossing % NUM_SLOTS}: {sum(extra.values())} records never admitted")
    if event.summary.crossing_lost:
        problems.append(f"crossing {crossing % NUM_SLOTS}: crossing_lost set")
    return problems


def clean_summary_problems(plan, crossing):
    summary = plan.event(crossing).summary
    if summary.truncated or summary.uncorrectable:
        return [f"crossing {crossing % NUM_SLOTS}: truncated {summary.truncated:#06x}, uncorrectable "
                f"{int(summary.uncorrectable)}"]
    return []


def describe(plan, crossing):
    event = plan.event(crossing)
    if event is None:
        return f"crossing {crossing % NUM_SLOTS}: no event"
    summary = event.summary
    return (f"crossing {crossing % NUM_SLOTS}: {sum(delivered(event, crossing).values())} of "
            f"{len(plan.taken(crossing))} records, truncated {summary.truncated:#06x}, uncorrectable "
            f"{int(summary.uncorrectable)}, crossing_lost {int(summary.crossing_lost)}")


async def held_plan(env, dense):
    """Fills the plan with the event channel stalled and waits until every dense crossing is held."""
    env.receiver.withhold(CHANNEL_EVENT)
    plan = Plan(env, dense)
    await plan.fill()
    await plan.trigger()
    await plan.capture()
    await wait_held(env, plan.dense[-1])
    for crossing in plan.dense:
        env.bench.check(plan.event(crossing) is None, f"event of crossing {crossing % NUM_SLOTS} sent while stalled")
        check_kept_word(env, plan, crossing)
    return plan


async def resume(env, plan):
    env.receiver.withhold(CHANNEL_EVENT, False)
    resumed = env.bench.cycle
    await plan.wait_events(4000)
    return resumed


async def probe(env, column):
    """Sends one record of ``column`` and tells from REFUSED[c] whether the design admitted it."""
    bench = env.bench
    before = (await env.read(refused_address(column))).read_data
    env.columns.send(column, random_payload(env.random))
    await bench.wait_until(env.columns.idle, 4 * PHASES, f"probe of column {column} taken")
    await bench.cycles(16)
    after = (await env.read(refused_address(column))).read_data
    return after == before


class PassCount:
    def __init__(self, env):
        self.ends = []
        env.passes.listeners.append(self.ends.append)

    def since(self, cycle):
        return sum(1 for end in self.ends if end > cycle)


async def crossings_lost(env):
    return (await env.read(ADDRESS_CROSSINGS_LOST)).read_data


@cocotb.test()
async def hold_meets_quarantine(dut):
    env = await started(dut, "hold_meets_quarantine", 40000, latency=LATENCY, window=1, setup=stalled)
    bench = env.bench
    env.expect_unpredictable([ADDRESS_UNCORRECTABLE + 4 * (4 + bank) for bank in range(NUM_BANKS)],
                             "the link walker counts the broken word on every pass until the rebuild")
    cocotb.start_soon(env.poll_status(1))

    # a few records of a later crossing give the broken link word a list that no trigger covers and that is
    # still live when the link walker finds it
    env.receiver.withhold(CHANNEL_EVENT)
    plan = Plan(env, 1)
    await plan.fill()
    other = plan.dense[-1] + OTHER_AFTER
    await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= other, (OTHER_AFTER + 1) * PHASES,
                           "other crossing")
    for column in OTHER_COLUMNS:
        for _ in range(OTHER_PER_COLUMN):
            env.columns.send(column, random_payload(env.random), stamp=other % NUM_SLOTS)
    await plan.trigger()
    await plan.capture()
    target = plan.dense[0]
    await wait_held(env, target)
    check_kept_word(env, plan, target)

    # break the head of the other crossing's list in the bank that holds most of it
    slot = other % NUM_SLOTS
    lists = {bank: list_entries(dut, bank, slot) for bank in range(NUM_BANKS)}
    bank = max(lists, key=lambda candidate: len(lists[candidate]))
    entry = lists[bank][0]
    bit = 1 << bank

    def action():
        flip(memory_handle(dut, f"link{bank}", entry), LINK_BITS)
        env.upset(f"link{bank}", entry, LINK_BITS, 4 + bank, slot=slot)

    bench.actions.append(action)
    deposit_crossing = env.crossings_since_reset(bench.cycle)
    await bench.wait_until(lambda: env.ever_quarantined & bit, QUARANTINE_LIMIT, f"bank {bank} quarantined")
    quarantine_crossing = env.crossings_since_reset(bench.cycle)

    # the crossing noted at the quarantine is released about L crossings on, while the target is still held
    stall_end = quarantine_crossing + LATENCY + 1 + BANK_DEPTH // PHASES + REBUILD_MARGIN
    await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= stall_end,
                           (stall_end - env.crossings_since_reset(bench.cycle) + 1) * PHASES, "end of the stall")
    waiting = bool(env.quarantined & bit) and not any(restore[0] == bank for restore in env.restores)
    resumed = await resume(env, plan)
    await bench.wait_until(lambda: not env.quarantined & bit, 4 * BANK_DEPTH, f"bank {bank} back in service")
    restored = next(time for restored_bank, time, _ in env.restores if restored_bank == bank)
    await env.drain(8000)

    lost = await crossings_lost(env)
    problems = []
    for crossing in plan.crossings:
        problems += copy_problems(plan, crossing) + clean_summary_problems(plan, crossing)
        report(env, describe(plan, crossing))
    sweep_gap = restored - env.now(resumed)
    held_in_bank = len(plan.captured[target][1].get(bank, []))
    report(env, f"link word of entry {entry} in bank {bank} broken in crossing {deposit_crossing}, quarantine seen "
                f"in crossing {quarantine_crossing} with {held_in_bank} records of crossing {target % NUM_SLOTS} held "
                f"in the bank, still waiting at crossing {stall_end}: {waiting}, back in "
                f"service {sweep_gap} cycles after the event credits returned, CROSSINGS_LOST {lost}")
    bench.check(held_in_bank, f"crossing {target % NUM_SLOTS} holds no record in bank {bank}")
    bench.check(waiting, f"bank {bank} rebuilt while crossing {target % NUM_SLOTS} was held")
    bench.check(sweep_gap >= BANK_DEPTH, f"bank {bank} back in service {sweep_gap} cycles after the held crossing "
                                         f"could first be returned, the relink sweep alone takes {BANK_DEPTH}")
    bench.check(lost == 0, f"CROSSINGS_LOST {lost}")
    bench.check(not problems, "; ".join(problems))
    await env.finish()


async def start_at(env, crossing, feeder):
    bench = env.bench
    await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= crossing,
                           (crossing - env.crossings_since_reset(bench.cycle) + 1) * PHASES, f"crossing {crossing}")
    feeder.start()


def crossing_problems(env, crossing, event, first_take):
    """Records of one crossing outside the plan: its event must carry exactly the records admitted for it."""
    admitted = Counter((take.column, take.record) for take in env.takes[first_take:]
                       if take.crossing == crossing and take.decision is Decision.ADMIT)
    seen = delivered(event, crossing)
    if seen != admitted:
        return [f"crossing {crossing % NUM_SLOTS}: {sum((admitted - seen).values())} admitted records missing and "
                f"{sum((seen - admitted).values())} others sent"]
    return []


@cocotb.test()
async def reset_while_held(dut):
    env = await started(dut, "reset_while_held", 60000, latency=LATENCY, window=1, setup=stalled)
    bench = env.bench

    # traffic and triggers run around the held crossings until the reset, which comes before any slot of a held
    # crossing is reused
    env.receiver.withhold(CHANNEL_EVENT)
    plan = Plan(env, 2)
    await plan.fill()
    background = Traffic(env, [BACKGROUND_RATE] * NUM_COLUMNS)
    triggers = TriggerTraffic(env, TRIGGER_RATE)
    cocotb.start_soon(start_at(env, plan.dense[-1] + LATENCY - TRAFFIC_CROSSINGS, background))
    await plan.trigger()
    triggers.start()
    await wait_held(env, plan.dense[0])
    held = [crossing % NUM_SLOTS for crossing in plan.crossings
            if 0 < (env.expiry.last - crossing) % NUM_SLOTS < NUM_SLOTS // 2]
    before_events = len(env.events.events)
    before_records = {take.record for take in env.takes}
    before_tags = {fired.tag for fired in env.triggers.fired}
    bench.reset(4)
    await bench.wait_until(lambda: bench.in_reset, 4, "reset")
    background.stop()
    triggers.stop()
    env.receiver.withhold(CHANNEL_EVENT, False)
    await bench.wait_until(lambda: not bench.in_reset, 16, "reset released")
    await env.configure(latency=LATENCY, window=1, settle=False)
    await bench.wait_ready()

    # after the reset the plan is held again with the output flowing, and random traffic follows its returns
    after = Plan(env, 1)
    await after.fill()
    await after.trigger()
    await wait_held(env, after.dense[0])
    await after.wait_events(4000)
    await bench.wait_crossings(4)
    first_take = len(env.takes)
    background.start()
    triggers.start()
    await bench.wait_crossings(TRAFFIC_CROSSINGS)
    background.stop()
    await bench.wait_crossings(LATENCY + 2)
    triggers.stop()
    await env.drain(8000)

    later = env.events.events[before_events:]
    stale_records = [word.record for event in later for word, _ in event.records if word.record in before_records]
    stale_tags = [event.tag for event in later if event.tag in before_tags]
    problems = []
    for crossing in after.crossings:
        problems += copy_problems(after, crossing) + clean_summary_problems(after, crossing)
        report(env, describe(after, crossing))
    random_events = [event for event in later if event.tag not in after.tags.values()]
    covered = {fired.tag: fired.trigger_crossing for fired in env.fired}
    for event in random_events:
        problems += crossing_problems(env, covered[event.tag], event, first_take)
    random_records = sum(len(event.records) for event in random_events)
    lost = await crossings_lost(env)
    report(env, f"reset with crossings {held} held, {len(later)} events after it, {len(random_events)} of them for "
                f"random triggers with {random_records} records, {len(stale_records)} records and {len(stale_tags)} "
                f"tags from before the reset, CROSSINGS_LOST {lost}")
    bench.check(not stale_tags, f"events of triggers from before the reset: {stale_tags[:4]}")
    bench.check(not stale_records, f"records from before the reset sent after it: {stale_records[:4]}")
    bench.check(lost == 0, f"CROSSINGS_LOST {lost}")
    bench.check(not problems, "; ".join(problems))
    await env.finish()


@cocotb.test()
async def held_slot_reuse_events(dut):
    env = await started(dut, "held_slot_reuse_events", 60000, latency=LATENCY, window=1, setup=stalled)
    bench = env.bench
    env.receiver.withhold(CHANNEL_EVENT)
    plan = Plan(env, 2)
    await plan.fill()
    await plan.trigger()
    await plan.capture()

    # records for the crossings that take the slots of the held crossings 512 crossings later
    reused = [crossing + NUM_SLOTS for crossing in plan.crossings]
    first_take = len(env.takes)
    for crossing in range(reused[0] - 1, reused[-1] + 2):
        await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= crossing,
                               (crossing - env.crossings_since_reset(bench.cycle) + 1) * PHASES, f"crossing {crossing}")
        if crossing == reused[0] - 1:
            await wait_held(env, plan.dense[-1])
        for column in env.random.sample(range(NUM_COLUMNS), REUSE_RECORDS):
            env.columns.send(column, random_payload(env.random), stamp=crossing % NUM_SLOTS)
    await bench.wait_until(env.columns.idle, 8 * PHASES, "records of the reused slots taken")
    resumed = await resume(env, plan)

    # the later crossings carry their own records only, although the stamps are those of the held crossings
    tags = {crossing: await trigger_crossing(env, crossing, phase=2) for crossing in reused}
    await env.drain(LATENCY * PHASES + 8000)

    problems = []
    for crossing in plan.crossings:
        problems += copy_problems(plan, crossing) + clean_summary_problems(plan, crossing)
        report(env, describe(plan, crossing))
    for crossing, tag in tags.items():
        event = next((event for event in env.events.events if event.tag == tag), None)
        if event is None:
            problems.append(f"no event for crossing {crossing % NUM_SLOTS}")
            continue
        problems += crossing_problems(env, crossing, event, first_take)
        report(env, f"crossing {crossing} in the slot of held crossing {crossing - NUM_SLOTS}: "
                    f"{sum(delivered(event, crossing).values())} records, truncated {event.summary.truncated:#06x}")
    report(env, f"event credits back in cycle {env.now(resumed)}")
    bench.check(not problems, "; ".join(problems))
    await env.finish()


async def source_nine(env):
    counters = [ADDRESS_CORRECTED + 4 * UPSET_EVENT_BUFFER, ADDRESS_UNCORRECTABLE + 4 * UPSET_EVENT_BUFFER]
    values = await read_counters(env, counters)
    return values[counters[0]], values[counters[1]]


@cocotb.test()
async def kept_word_single_error(dut):
    env = await started(dut, "kept_word_single_error", 40000, latency=LATENCY, window=1, setup=stalled)
    bench = env.bench
    env.expect_unpredictable([ADDRESS_CORRECTED + 4 * UPSET_EVENT_BUFFER],
                             "the number of reads of a kept slot word is not specified")
    plan = await held_plan(env, 1)
    target = plan.dense[0]

    # one flip in every codeword of the held run
    bits = [(name, env.random.randrange(code.width)) for name, (_, code) in KEPT_FIELDS.items()]
    corrected_before, uncorrectable_before = await source_nine(env)
    deposit_kept(env, plan, target, bits)
    await bench.cycles(2)
    resumed = await resume(env, plan)
    await env.drain(8000)
    corrected_after, uncorrectable_after = await source_nine(env)

    # every column has returned its usage, so a quota of one admits exactly one record
    for column in range(NUM_COLUMNS):
        await env.write(quota_address(column), 1)
    await bench.wait_crossings(2)
    admitted = [await probe(env, column) for column in range(NUM_COLUMNS)]

    problems = []
    for crossing in plan.crossings:
        problems += copy_problems(plan, crossing) + clean_summary_problems(plan, crossing)
        report(env, describe(plan, crossing))
    report(env, f"flips {bits} in run {plan.run(target)}, credits back in cycle {env.now(resumed)}, CORRECTED[9] "
                f"counted {corrected_after - corrected_before}, UNCORRECTABLE[9] "
                f"{uncorrectable_after - uncorrectable_before}, probes admitted {sum(admitted)} of {NUM_COLUMNS}")
    bench.check(corrected_after > corrected_before, "CORRECTED[9] did not count the kept word")
    bench.check(uncorrectable_after == uncorrectable_before, "UNCORRECTABLE[9] counted a single flip")
    bench.check(all(admitted), f"columns refused at a quota of one: "
                               f"{[column for column in range(NUM_COLUMNS) if not admitted[column]]}")
    bench.check(not problems, "; ".join(problems))
    await env.drain(4000)
    await env.finish()


@cocotb.test()
async def kept_word_double_error(dut):
    scrubber = variant_has_scrubber()
    env = await started(dut, "kept_word_double_error", 60000, latency=LATENCY, window=1, setup=stalled,
                        scrub_interval=0)
    bench = env.bench
    env.expect_unpredictable([ADDRESS_UNCORRECTABLE + 4 * UPSET_EVENT_BUFFER],
                             "the number of reads of a kept slot word is not specified")
    cocotb.start_soon(env.poll_status(2))
    passes = PassCount(env)
    plan = await held_plan(env, 2)
    walked, counted = plan.dense

    # the list codeword of one bank in the first held run, the column counts in the second
    _, records = plan.captured[walked]
    bank = env.random.randrange(NUM_BANKS)
    bit = 1 << bank
    _, uncorrectable_before = await source_nine(env)
    deposit_kept(env, plan, walked, [(f"list{bank}", 0), (f"list{bank}", 1)])
    deposit_kept(env, plan, counted, [("count", 0), ("count", 1)])
    await env.write(quota_address(PROBE_COLUMN), PROBE_QUOTA)
    await bench.cycles(2)
    await resume(env, plan)
    _, uncorrectable_after = await source_nine(env)
    await bench.wait_until(lambda: env.ever_quarantined & bit, 16 * PHASES, f"bank {bank} quarantined in STATUS")

    # the held usage of the second crossing stays with its columns
    returned_by = max(plan.event(crossing).done_cycle for crossing in plan.crossings)
    await bench.wait_until(lambda: bench.cycle >= returned_by + 2 * PHASES, 4 * PHASES, "returns")
    first_probe = await probe(env, PROBE_COLUMN)

    # only the audit gives it back, and only in the default build
    reload_probes = []
    probe_from = bench.cycle
    while len(reload_probes) < RELOAD_PROBES and passes.since(probe_from) < RELOAD_PASSES and not any(reload_probes):
        await bench.wait_crossings(PROBE_GAP)
        reload_probes.append(await probe(env, PROBE_COLUMN))
    await env.drain(8000)

    event = plan.event(walked)
    bank_records = set(records.get(bank, []))
    lost_bank = Counter((take.column, take.record) for take in plan.taken(walked) if take.record in bank_records)
    seen = delivered(event, walked)
    bank_columns = 0
    for column, _ in lost_bank:
        bank_columns |= 1 << column
    problems = []
    problems += copy_problems(plan, walked, missing_allowed=lost_bank)
    left = sum((lost_bank & seen).values())
    if left:
        problems.append(f"{left} records of bank {bank} copied after its list codeword broke")
    if event.summary.truncated != bank_columns or not event.summary.uncorrectable:
        problems.append(f"crossing {walked % NUM_SLOTS}: truncated {event.summary.truncated:#06x} and uncorrectable "
                        f"{int(event.summary.uncorrectable)}, expected {bank_columns:#06x} and 1")
    problems += copy_problems(plan, counted)
    counted_summary = plan.event(counted).summary
    if counted_summary.truncated or not counted_summary.uncorrectable:
        problems.append(f"crossing {counted % NUM_SLOTS}: truncated {counted_summary.truncated:#06x} and "
                        f"uncorrectable {int(counted_summary.uncorrectable)}, expected 0 and 1")
    for crossing in plan.fills:
        problems += copy_problems(plan, crossing) + clean_summary_problems(plan, crossing)
    for crossing in plan.crossings:
        report(env, describe(plan, crossing))
    report(env, f"list codeword of bank {bank} broken in run {plan.run(walked)} ({len(records.get(bank, []))} "
                f"records in the bank), column counts broken in run {plan.run(counted)}, UNCORRECTABLE[9] counted "
                f"{uncorrectable_after - uncorrectable_before}, probe of column {PROBE_COLUMN} at quota "
                f"{PROBE_QUOTA} after the returns admitted {first_probe}, later probes {reload_probes}")
    bench.check(uncorrectable_after > uncorrectable_before, "UNCORRECTABLE[9] did not count the kept words")
    bench.check(not first_probe, f"column {PROBE_COLUMN} admitted at quota {PROBE_QUOTA}, so the usage of "
                                 f"crossing {counted % NUM_SLOTS} was returned")
    if scrubber:
        bench.check(any(reload_probes), f"column {PROBE_COLUMN} still refused {RELOAD_PASSES} audit passes after "
                                        f"the returns")
    else:
        bench.check(not any(reload_probes), f"column {PROBE_COLUMN} admitted without an audit")
    bench.check(not problems, "; ".join(problems))
    await env.finish()


@cocotb.test()
async def audit_during_hold(dut):
    env = await started(dut, "audit_during_hold", 60000, latency=LATENCY, window=1, setup=stalled, scrub_interval=0)
    bench = env.bench
    upsets = Upsets(env)
    passes = PassCount(env)
    plan = await held_plan(env, 1)

    # both words of one usage counter, so only the audit can restore the column
    counter = ADDRESS_UNCORRECTABLE + 4 * UPSET_COUNTERS
    before = (await read_counters(env, [counter]))[counter]
    deposit_cycle = bench.cycle
    upsets.double_in_data(f"usage{USAGE_COLUMN}", 0, low=USAGE_BITS[0])
    upsets.double_in_data(f"usage_twin{USAGE_COLUMN}", 0, low=USAGE_BITS[0])
    await bench.cycles(PHASES)
    after = (await read_counters(env, [counter]))[counter]

    # passes end while crossings are held, and none of them may reload the column
    held_probes = []
    while passes.since(deposit_cycle) < HELD_PASSES:
        await bench.wait_crossings(PROBE_GAP)
        held_probes.append(await probe(env, USAGE_COLUMN))
    held_passes = passes.since(deposit_cycle)
    resumed = await resume(env, plan)

    # the first pass without a hold reloads it
    reload_probes = []
    while len(reload_probes) < RELOAD_PROBES and passes.since(resumed) < RELOAD_PASSES and not any(reload_probes):
        await bench.wait_crossings(PROBE_GAP)
        reload_probes.append(await probe(env, USAGE_COLUMN))
    await env.drain(8000)

    problems = []
    for crossing in plan.crossings:
        problems += copy_problems(plan, crossing) + clean_summary_problems(plan, crossing)
        report(env, describe(plan, crossing))
    report(env, f"both usage words of column {USAGE_COLUMN} broken while held, UNCORRECTABLE[11] counted "
                f"{after - before}, {held_passes} passes ended during the holds with probes {held_probes}, "
                f"after the credits returned probes {reload_probes} over {passes.since(resumed)} passes")
    bench.check(after - before == 2, f"UNCORRECTABLE[11] counted {after - before}, expected 2")
    bench.check(held_probes and not any(held_probes), f"column {USAGE_COLUMN} admitted while crossings were held")
    bench.check(any(reload_probes), f"column {USAGE_COLUMN} still refused {RELOAD_PASSES} passes after the holds")
    bench.check(not problems, "; ".join(problems))
    await env.finish()
