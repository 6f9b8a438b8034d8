import os
import random
from collections import Counter

import cocotb

from bench import named_seed
from env import variant_has_scrubber
from scenario import (
    ADDRESS_CORRECTED,
    ADDRESS_REFUSED,
    ADDRESS_SCRUB_INTERVAL,
    ADDRESS_STATUS,
    ADDRESS_UNCORRECTABLE,
    UPSET_INDEX,
    report,
    started,
)
from traffic import Traffic, TriggerTraffic, uniform_rates
from upsets import (
    CLEAN,
    DOUBLE,
    NUM_BANKS,
    SINGLE,
    RandomFlips,
    Upsets,
    code_of,
    memory_handle,
    memory_kind,
    upset_source,
)
from words import NUM_COLUMNS, NUM_SLOTS, PHASES, SETTLE_PHASE, record_stamp

RUN_CROSSINGS = 20000
LATENCY = 500
TRIGGER_PROBABILITY = 1 / 40
RECORDS_PER_CROSSING = 4.0
FLIP_GAP = 200

# share of the flips by target kind
TARGET_WEIGHTS = {"data": 30, "link": 25, "list": 15, "count": 10, "drop": 10, "timebase": 10}
MEMORY_WEIGHTS = {kind: weight for kind, weight in TARGET_WEIGHTS.items() if kind != "timebase"}

# reads of one word that can meet one flip, apart from the takes of its crossing
READS_PER_FLIP = {"data": 2, "link": 3, "list": 3, "count": 3, "drop": 3}

# a flip that ends this soon may have been overwritten by a scrub write-back of the word read before it
RACE_CYCLES = 32

# an idle walker ends a pass in 1,024 cycles, and the final wait leaves room for four of them and the index
IDLE_PASS = 1024
FINAL_PASS_CYCLES = 4 * IDLE_PASS + 1024

SOURCES = list(range(UPSET_INDEX + 1))
BANK_MASK = (1 << NUM_BANKS) - 1
LIST_FIELD_W = 10
# bits of the region field, so that the stamp of a corrupted record still names its crossing
REGION_LOW = 29


# walker kinds with the words each covers, for the coincidence estimate
WALKER_WORDS = {"data": NUM_BANKS * 1024, "link": NUM_BANKS * 1024, "index": 6 * NUM_SLOTS}
WALKER_STEPS = {"data": 1024, "link": 1024, "index": NUM_SLOTS}
PASS_COUNTER_W = 16


def walker_passes(dut):
    scrubber = dut.g_scrubber.u_scrubber
    passes = {"data": [], "link": [], "index": [int(scrubber.u_index_walker.u_walker.passes.value)]}
    for bank in range(NUM_BANKS):
        passes["data"].append(int(scrubber.g_bank[bank].u_data_walker.passes.value))
        passes["link"].append(int(scrubber.g_bank[bank].u_link_walker.passes.value))
    return passes


def passes_between(first, last):
    return {kind: [(end - start) % (1 << PASS_COUNTER_W) for start, end in zip(first[kind], last[kind])]
            for kind in first}


def expected_coincidences(pass_times, flip_rate, cycles):
    total = sum(WALKER_WORDS.values())
    weighted = sum(WALKER_WORDS[kind] * pass_times[kind] for kind in WALKER_WORDS)
    return flip_rate ** 2 * cycles * weighted / (2 * total ** 2)


def pass_problems(passes, cycles):
    """Every walker ends at least one pass, and none ends more than one step a cycle allows."""
    problems = []
    for kind, counts in passes.items():
        for walker, count in enumerate(counts):
            name = f"{kind} walker" + (f" of bank {walker}" if kind != "index" else "")
            if count < 1:
                problems.append(f"{name} completed no pass in {cycles} cycles")
            if count > cycles // WALKER_STEPS[kind] + 1:
                problems.append(f"{name} completed {count} passes in {cycles} cycles")
    return problems


def singles_left(flips, kinds):
    flips.poll()
    counts = Counter()
    for word in flips.outstanding():
        if not word.double and memory_kind(word.memory) in kinds:
            counts[upset_source(word.memory)] += 1
    return counts


def run_crossings():
    return int(os.environ.get("KHB_UPSET_CROSSINGS", RUN_CROSSINGS))


def source_name(source):
    if source < 4:
        return f"data{source}"
    if source < 8:
        return f"link{source - 4}"
    return "index"


async def read_counts(env, base):
    counts = {}
    for source in SOURCES:
        counts[source] = (await env.read(base + 4 * source)).read_data
    return counts


class TakeLog:
    """Take cycles of the records of every crossing slot, for the read bound of index flips."""

    def __init__(self, env):
        self.cycles = {}
        env.columns.take_listeners.append(self._taken)

    def _taken(self, sent):
        self.cycles.setdefault(record_stamp(sent.record), []).append((sent.take_cycle, sent.column))

    def between(self, slot, first, last):
        return sum(1 for cycle, _ in self.cycles.get(slot, []) if first <= cycle <= last)

    def columns(self, slot):
        return {column for _, column in self.cycles.get(slot, [])}


def correction_bounds(flips, takes, end_cycle, live_at_end, scrubbed):
    """Bounds on CORRECTED per upset source from the life of every single flip.

    Lower bound: a flip still in its word when traffic stops (the final scrub
    pass finds it), a data or link flip that a scrub write-back restored, and
    a list or count flip whose word was rewritten, because every write of
    those words follows a read of its slot. A drop mask may be cleared by a
    release without a read, so its flips give no lower bound.
    Upper bound: one count per read that can meet the flip.
    """
    low = Counter()
    high = Counter()
    for flip in flips:
        if flip.kind == "timebase" or flip.coincidence:
            continue
        source = flip.source
        end = end_cycle if flip.end is None else flip.end
        reads = READS_PER_FLIP[flip.kind]
        if flip.kind in ("list", "count", "drop"):
            reads += takes.between(flip.index, flip.cycle - 4, end)
        high[source] += reads

        # the first flip of a coincidence may have been read only after the second arrived
        if flip.word.double:
            continue
        if flip.kind == "drop":
            continue
        if id(flip) in live_at_end:
            low[source] += 1 if scrubbed else 0
        elif flip.end is None or flip.end - flip.cycle < RACE_CYCLES:
            continue
        elif flip.kind in ("data", "link") and flip.ending == "restored" and variant_has_scrubber():
            low[source] += 1
        elif flip.kind in ("list", "count"):
            low[source] += 1
    return low, high


def lifetimes(flips, kinds):
    return [flip.end - flip.cycle for flip in flips
            if flip.kind in kinds and flip.ending == "restored" and not flip.word.double]


def copy_starts(env, event):
    """Crossing slots of the event's window and the cycle at which the reader may start copying each."""
    pointer = env.timeline.trigger_pointer(env.crossings_since_reset(event.header_cycle))
    last = event.header.crossing + event.header.window - 1
    last = pointer - (pointer - last) % NUM_SLOTS
    starts = {}
    for offset in range(event.header.window):
        crossing = last - offset
        reached = env.timeline.reached(crossing)
        if reached is not None:
            starts[crossing] = env.crossing_cycle(reached, SETTLE_PHASE)
    return starts


def check_double_events(env, flips, sent):
    """Every event that copied a word with a coincidence double error is flagged, and its record never clean."""
    problems = []
    for flip in flips:
        if not flip.coincidence:
            continue
        end = env.bench.cycle if flip.end is None else flip.end
        for event in env.events.events:
            starts = copy_starts(env, event)
            if flip.kind == "data":
                # a free entry still holds an old record, so only the crossing it was sent for counts
                crossings = [crossing for crossing in starts if crossing in sent.crossings(flip.record)]
            else:
                crossings = [crossing for crossing in starts if crossing % NUM_SLOTS == flip.index]
            # the word must still hold the error when the copy starts, and polls lag by up to a crossing
            if not any(flip.cycle < starts[crossing] and end >= starts[crossing] + PHASES for crossing in crossings):
                continue
            slot = crossings[0] % NUM_SLOTS
            flagged = event.summary.uncorrectable or any(word.uncorrectable for word, _ in event.records)
            if flip.kind == "data" and any(word.record == flip.record and not word.uncorrectable
                                           for word, _ in event.records):
                problems.append(f"tag {event.tag}: record {flip.record:#012x} with a double error delivered clean")
            if flip.kind in ("data", "list", "count", "drop") and not flagged:
                problems.append(f"tag {event.tag}: slot {slot} copied with a double {flip.kind} word, not flagged")
    return problems


def clean_records_sent(env, sent):
    problems = []
    for event in env.events.events:
        window = [(event.header.crossing + offset) % NUM_SLOTS for offset in range(event.header.window)]
        for word, _ in event.records:
            if word.uncorrectable:
                continue
            if (word.column, word.record) not in sent:
                problems.append(f"tag {event.tag}: clean record {word.record:#012x} of column {word.column} "
                                f"was never sent")
            elif record_stamp(word.record) not in window:
                problems.append(f"tag {event.tag}: record {word.record:#012x} outside the window")
    return problems


class SentLog:
    def __init__(self, env):
        self.env = env
        self.records = set()
        self.sent_in = {}
        env.columns.send_listeners.append(self._sent)

    def _sent(self, sent):
        if sent.with_credit:
            self.records.add((sent.column, sent.record))
            self.sent_in.setdefault(sent.record, []).append(self.env.crossings_since_reset(sent.cycle))

    def crossings(self, record):
        return self.sent_in.get(record, [])

    def __contains__(self, key):
        return key in self.records


async def upset_run(dut, name, weights, scrubbed):
    crossings = run_crossings()
    limit = (crossings + 1500) * PHASES + FINAL_PASS_CYCLES + 20000
    env = await started(dut, name, limit, latency=LATENCY, window=1)
    bench = env.bench
    await env.write(ADDRESS_SCRUB_INTERVAL, 0)
    cocotb.start_soon(env.poll_status(8))
    takes = TakeLog(env)
    sent = SentLog(env)

    # the relink sweep and the index clear leave only clean codewords
    flips = RandomFlips(env, random.Random(named_seed(f"{name}/flips")), weights, FLIP_GAP)
    found, problems = flips.scan(MEMORY_WEIGHTS)
    bench.check(not problems, f"{len(problems)} words not clean after ready, first {problems[:3]}")

    # loss traffic with flips
    traffic = Traffic(env, uniform_rates(RECORDS_PER_CROSSING))
    triggers = TriggerTraffic(env, TRIGGER_PROBABILITY)
    traffic.start()
    flips.start()
    first_cycle = bench.cycle
    first_passes = walker_passes(dut) if scrubbed else None
    await bench.wait_until(lambda: env.timeline.trigger_pointer(env.crossings_since_reset(bench.cycle)) >= 0,
                           (LATENCY + 10) * PHASES, "trigger pointer running")
    triggers.start()
    await bench.wait_until(lambda: bench.cycle >= first_cycle + crossings * PHASES, crossings * PHASES + 1,
                           "end of traffic")
    flips.stop()
    traffic.stop()
    traffic_cycles = bench.cycle - first_cycle
    passes = passes_between(first_passes, walker_passes(dut)) if scrubbed else None
    await bench.wait_crossings(LATENCY + 20)
    triggers.stop()
    await env.drain(10000)
    end_cycle = bench.cycle
    left_before = singles_left(flips, MEMORY_WEIGHTS)
    live_at_end = {id(flip) for word in flips.outstanding() for flip in word.flips}
    corrected_before = await read_counts(env, ADDRESS_CORRECTED)
    left_after = singles_left(flips, ("data", "link", "list", "count"))

    # final pass over idle memories
    if scrubbed:
        await bench.cycles(FINAL_PASS_CYCLES)
    left = flips.outstanding()
    found, residue = flips.scan(MEMORY_WEIGHTS)
    corrected = await read_counts(env, ADDRESS_CORRECTED)
    uncorrectable = await read_counts(env, ADDRESS_UNCORRECTABLE)
    status = (await env.read(ADDRESS_STATUS)).read_data

    # corrected counts against the life of every flip
    low, high = correction_bounds(flips.flips, takes, end_cycle, live_at_end, scrubbed)
    count_errors = []
    for source in SOURCES:
        if not low[source] <= corrected[source] <= high[source]:
            count_errors.append(f"CORRECTED[{source}] = {corrected[source]}, bounds {low[source]}..{high[source]}")

    # the final pass counts every flip left exactly once, and a release may read an index word first
    if scrubbed:
        for source in SOURCES:
            gained = corrected[source] - corrected_before[source]
            most = left_before[source] * (2 if source == UPSET_INDEX else 1)
            if not left_after[source] <= gained <= most:
                count_errors.append(f"final pass added {gained} to CORRECTED[{source}] for "
                                    f"{left_after[source]}..{left_before[source]} flips left")
        for word in left:
            if word.double and uncorrectable[upset_source(word.memory)] == 0:
                count_errors.append(f"double error left in {word.memory}[{word.index}] never counted")
    for flip in flips.coincidences:
        env.expect_unpredictable([ADDRESS_UNCORRECTABLE + 4 * flip.source],
                                 "a coincidence made a double error, counted once for every read of its word")
    for source in SOURCES:
        env.expect_unpredictable([ADDRESS_CORRECTED + 4 * source], "the test bounds it from the life of each flip")

    # figures
    kinds = flips.by_kind()
    data_spans = lifetimes(flips.flips, ("data",))
    link_spans = lifetimes(flips.flips, ("link",))
    index_spans = lifetimes(flips.flips, ("list", "count", "drop"))
    records = sum(len(event.records) for event in env.events.events)
    scale = RUN_CROSSINGS / crossings
    report(env, f"{crossings} crossings, {len(env.events.events)} events, {records} records delivered, "
                f"{len(flips.flips)} flips {dict(sorted(kinds.items()))}")
    report(env, "corrected " + ", ".join(f"{source_name(source)} {corrected[source]} ({low[source]}..{high[source]})"
                                         for source in SOURCES))
    report(env, "uncorrectable " + ", ".join(f"{source_name(source)} {uncorrectable[source]}" for source in SOURCES)
           + f", STATUS {status:#x}")
    report(env, f"coincidences {len(flips.coincidences)}, expected {flips.expected_coincidences:.2f} in this run and "
                f"{flips.expected_coincidences * scale:.2f} per {RUN_CROSSINGS} crossings, "
                f"{flips.skipped} deposits moved off a double-error word")
    if scrubbed:
        pass_times = {kind: traffic_cycles * len(counts) / max(1, sum(counts)) for kind, counts in passes.items()}
        expected = expected_coincidences(pass_times, 1 / FLIP_GAP, traffic_cycles)
        report(env, f"walker passes in {traffic_cycles} cycles of traffic: "
                    + ", ".join(f"{kind} {counts}" for kind, counts in passes.items()))
        report(env, "mean pass time " + ", ".join(f"{kind} {time:.0f}" for kind, time in pass_times.items())
                    + f" cycles, so the specification's estimate is E = {expected:.3f} coincidences "
                    f"({expected * scale:.3f} per {RUN_CROSSINGS} crossings), counted {len(flips.coincidences)}")
    for flip in flips.coincidences:
        first = flip.word.flips[0]
        report(env, f"coincidence in {flip.memory}[{flip.index}] at cycle {flip.cycle}, {flip.cycle - first.cycle} "
                    f"cycles after the first flip, then {flip.ending or 'left'}")
    report(env, f"flips left when traffic stopped {sum(left_before.values())}, errors left after the run "
                f"{found[SINGLE]} single and {found[DOUBLE]} double")
    for label, spans in (("data", data_spans), ("link", link_spans), ("index", index_spans)):
        if spans:
            report(env, f"{label} flips restored in place: {len(spans)}, cycles to restore mean "
                        f"{sum(spans) / len(spans):.0f}, max {max(spans)}")

    problems = check_double_events(env, flips.flips, sent) + clean_records_sent(env, sent)
    bench.check(not residue, f"{len(residue)} words differ from the deposits left in them, first {residue[:3]}")
    if scrubbed:
        bench.check(found[SINGLE] == 0, f"{found[SINGLE]} single errors left after the final scrub pass")
    bench.check(not count_errors, f"{len(count_errors)} counter errors: {count_errors[:4]}")
    bench.check(not problems, f"{len(problems)} double-error problems, first {problems[:3]}")
    if scrubbed:
        walker_errors = pass_problems(passes, traffic_cycles)
        bench.check(not walker_errors, f"{len(walker_errors)} walker pass errors: {walker_errors[:4]}")
    await env.finish()


@cocotb.test()
async def upset_target(dut):
    await upset_run(dut, "upset_target", TARGET_WEIGHTS, variant_has_scrubber())


@cocotb.test()
async def upset_target_lite(dut):
    await upset_run(dut, "upset_target_lite", MEMORY_WEIGHTS, False)


DOUBLE_LATENCY = 40
DOUBLE_WINDOW = 2
DOUBLE_RATE = 3.0
DOUBLE_SPACING = 6
# data doubles stay out of the banks that the list and link doubles quarantine
DATA_BANKS = (0, 3)
LIST_BANK = 2
LINK_BANK = 1
LINK_NEXT_LOW = 4
LIST_HEAD_LOW = 20
COUNT_W = 6


class DoubleTarget:
    def __init__(self, kind, memory, index, crossing):
        self.kind = kind
        self.memory = memory
        self.index = index
        self.crossing = crossing
        self.slot = crossing % NUM_SLOTS
        self.bank = None
        self.record = None
        self.column = None
        self.behind = []
        self.event = None


def read_word(env, memory, index):
    value = int(memory_handle(env.dut, memory, index).value)
    return code_of(memory).decode(value)


def bank_list(env, bank, slot):
    """Entries of one bank list of a slot, newest first, as (entry, column, record)."""
    status, value, _ = read_word(env, f"list{bank}", slot)
    if status != CLEAN:
        return None
    head = value >> 2 * LIST_FIELD_W
    count = value & ((1 << LIST_FIELD_W) - 1)
    entries = []
    entry = head
    for _ in range(count):
        link_status, link, _ = read_word(env, f"link{bank}", entry)
        data_status, record, _ = read_word(env, f"data{bank}", entry)
        if link_status != CLEAN or data_status != CLEAN or record_stamp(record) != slot:
            return None
        entries.append((entry, link & (NUM_COLUMNS - 1), record))
        entry = link >> 4
    return entries


async def quiet_crossing(env, banks, least):
    """A crossing that has just ended, with a list of at least ``least`` records in one of ``banks``."""
    bench = env.bench
    for _ in range(40):
        await bench.cycles(1)
        await bench.wait_phase(6)
        crossing = env.crossings_since_reset(bench.cycle) - 1
        for bank in banks:
            entries = bank_list(env, bank, crossing % NUM_SLOTS)
            if entries is not None and len(entries) >= least:
                return crossing, bank, entries
    bench.fail(f"no crossing with {least} records in banks {banks}")


async def deposit_double(env, upsets, kind, bank):
    bench = env.bench
    if kind == "list":
        # the open crossing, because the walker clears a slot that holds no crossing
        crossing = env.crossings_since_reset(bench.cycle)
        target = DoubleTarget(kind, f"list{bank}", crossing % NUM_SLOTS, crossing)
        target.bank = bank
        upsets.double_in_data(target.memory, target.index, low=LIST_HEAD_LOW)
        return target

    banks = {"data": DATA_BANKS, "link": (bank,)}.get(kind, range(NUM_BANKS))
    crossing, found, entries = await quiet_crossing(env, banks, 2 if kind == "link" else 1)
    entry, column, record = entries[0]
    if kind == "data":
        target = DoubleTarget(kind, f"data{found}", entry, crossing)
        upsets.double_in_data(target.memory, entry, low=REGION_LOW)
    elif kind == "link":
        target = DoubleTarget(kind, f"link{found}", entry, crossing)
        upsets.double_in_data(target.memory, entry, low=LINK_NEXT_LOW)
        target.behind = entries[1:]
    elif kind == "count":
        target = DoubleTarget(kind, "count", crossing % NUM_SLOTS, crossing)
        upsets.double_in_data("count", target.index, low=column * COUNT_W)
    else:
        target = DoubleTarget(kind, "drop", crossing % NUM_SLOTS, crossing)
        upsets.double_in_data("drop", target.index, low=column)
    target.bank = found
    target.record = record
    target.column = column
    return target


def schedule_trigger(env, crossing):
    reached = env.timeline.reached(crossing)
    return env.triggers.fire(phase=env.random.randrange(PHASES), cycle=env.crossing_cycle(reached))


def check_target(target, event, quarantined, uncorrectable):
    problems = []
    name = f"{target.kind} double in {target.memory}[{target.index}] (crossing {target.slot})"
    if event is None:
        return [f"{name}: no event covers it"]
    summary = event.summary
    in_crossing = [word for word, _ in event.records if record_stamp(word.record) == target.slot]
    if not summary.uncorrectable:
        problems.append(f"{name}: summary of tag {event.tag} not flagged")
    if uncorrectable[upset_source(target.memory)] == 0:
        problems.append(f"{name}: UNCORRECTABLE[{upset_source(target.memory)}] is zero")
    if target.kind == "data":
        if not any(word.uncorrectable and word.column == target.column for word in in_crossing):
            problems.append(f"{name}: no flagged record of column {target.column}")
        if quarantined >> target.bank & 1:
            problems.append(f"{name}: bank {target.bank} quarantined")
    if target.kind == "link":
        lost = [(target.column, target.record)] + [(column, record) for _, column, record in target.behind]
        for column, record in lost:
            if any(word.record == record and not word.uncorrectable for word in in_crossing):
                problems.append(f"{name}: record {record:#012x} behind the bad link was delivered")
            if not summary.truncated >> column & 1:
                problems.append(f"{name}: truncation bit {column} missing for a record behind the bad link")
    if target.kind in ("link", "list") and not quarantined >> target.bank & 1:
        problems.append(f"{name}: bank {target.bank} never shown quarantined")
    if target.kind == "drop" and summary.truncated != (1 << NUM_COLUMNS) - 1:
        problems.append(f"{name}: truncation bits {summary.truncated:#06x}, expected all")
    return problems


@cocotb.test()
async def double_errors(dut):
    env = await started(dut, "double_errors", 200000, latency=DOUBLE_LATENCY, window=DOUBLE_WINDOW)
    bench = env.bench
    cocotb.start_soon(env.poll_status(2))
    sent = SentLog(env)
    takes = TakeLog(env)
    upsets = Upsets(env)
    traffic = Traffic(env, uniform_rates(DOUBLE_RATE))
    traffic.start()
    await bench.wait_until(lambda: env.timeline.trigger_pointer(env.crossings_since_reset(bench.cycle)) >= 0,
                           (DOUBLE_LATENCY + 10) * PHASES, "trigger pointer running")
    await bench.wait_crossings(4)

    # one double error per crossing and one trigger on it, with a clean trigger between
    # the link double goes last because its quarantine shrinks the pool
    targets = []
    for kind, bank in (("data", None), ("count", None), ("drop", None), ("data", None), ("list", LIST_BANK),
                       ("link", LINK_BANK)):
        target = await deposit_double(env, upsets, kind, bank)
        targets.append(target)
        env.expect_unpredictable([ADDRESS_UNCORRECTABLE + 4 * upset_source(target.memory)],
                                 "a double error is counted once for every read of its word")
        schedule_trigger(env, target.crossing)
        schedule_trigger(env, target.crossing + DOUBLE_SPACING // 2)
        await bench.wait_crossings(DOUBLE_SPACING)

    await bench.wait_crossings(DOUBLE_LATENCY + DOUBLE_WINDOW + 10)
    traffic.stop()
    await env.drain(20000)
    status = (await env.read(ADDRESS_STATUS)).read_data
    uncorrectable = await read_counts(env, ADDRESS_UNCORRECTABLE)
    quarantined = env.quarantined | status >> 4 & BANK_MASK
    for target in targets:
        if target.kind == "list":
            env.expect_unpredictable([ADDRESS_REFUSED + 4 * column for column in takes.columns(target.slot)],
                                     "a record of the crossing with the bad list word is refused only when it "
                                     "is placed in that bank before the quarantine")

    # events of the targets, and the clean ones between
    problems = []
    for event in env.events.events:
        window = [(event.header.crossing + offset) % NUM_SLOTS for offset in range(event.header.window)]
        covered = [target for target in targets if target.slot in window]
        for target in covered:
            if target.slot == event.header.crossing:
                target.event = event
        flagged = [word for word, _ in event.records if word.uncorrectable]
        if not covered and (event.summary.uncorrectable or flagged):
            problems.append(f"tag {event.tag} covers no double error but is flagged")
    for target in targets:
        problems += check_target(target, target.event, quarantined, uncorrectable)
    problems += clean_records_sent(env, sent)
    report(env, f"{len(targets)} double errors, {len(env.events.events)} events, STATUS {status:#x}, quarantined "
                f"{quarantined:#x}, uncorrectable "
                + ", ".join(f"{source_name(source)} {uncorrectable[source]}" for source in SOURCES))
    for target in targets:
        if target.event is not None:
            report(env, f"{target.kind} {target.memory}[{target.index}] crossing {target.slot}: tag "
                        f"{target.event.tag}, {len(target.event.records)} records, "
                        f"{sum(word.uncorrectable for word, _ in target.event.records)} flagged, truncated "
                        f"{target.event.summary.truncated:#06x}, summary flag "
                        f"{int(target.event.summary.uncorrectable)}")
    bench.check(not problems, f"{len(problems)} problems, first {problems[:4]}")
    await env.finish()
