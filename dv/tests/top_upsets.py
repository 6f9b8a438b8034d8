import cocotb

from model import Decision, IdleOutcome
from scenario import (
    ADDRESS_CORRECTED,
    ADDRESS_SCRUB_INTERVAL,
    ADDRESS_STATUS,
    ADDRESS_UNCORRECTABLE,
    UPSET_EVENT_BUFFER,
    UPSET_INDEX,
    read_counters,
    refused_address,
    report,
    started,
    trigger_crossing,
)
from traffic import Traffic, TriggerTraffic, random_payload
from upsets import CLEAN, UPSET_LINK0, Upsets, code_of, memory_handle, memory_names
from words import CHANNEL_EVENT, NUM_COLUMNS, NUM_SLOTS, PHASES, record_stamp

LIST_HEAD_LOW = 20
EVENT_BUFFER_DEPTH = 256
READ_AHEAD = 4


@cocotb.test()
async def slot_double_error(dut):
    env = await started(dut, "slot_double_error", 30000, latency=30, window=2)
    bench = env.bench
    upsets = Upsets(env)
    cocotb.start_soon(env.poll_status(1))
    traffic = Traffic(env, [0.2] * NUM_COLUMNS)
    traffic.start()
    await bench.wait_crossings(6)

    # double errors in the list codeword of bank 1 and in the column counts of a crossing as it opens, because
    # the walker clears a slot ahead of the write pointer
    await bench.wait_phase(0)
    target = env.crossings_since_reset(bench.cycle)
    slot = target % NUM_SLOTS
    upsets.double_in_data("list1", slot, low=LIST_HEAD_LOW)
    upsets.double_in_data("count", slot, low=0)
    env.expect_unpredictable([ADDRESS_UNCORRECTABLE + 4 * UPSET_INDEX],
                             "every read of the two bad slot words counts, and the reads follow the design's own "
                             "admission, copy and release traffic")

    # records for that crossing and the next, then one trigger over both
    await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= target, 8 * PHASES, "target crossing")
    columns = [2, 6, 11]
    for column in columns:
        for _ in range(3):
            env.columns.send(column, random_payload(env.random))
    await bench.wait_crossings(1)
    for column in columns:
        env.columns.send(column, random_payload(env.random))
    await trigger_crossing(env, target, phase=2)
    await bench.wait_crossings(8)
    traffic.stop()
    await env.drain(6000)

    matching = [event for event in env.events.events if event.header.crossing == slot]
    bench.check(len(matching) == 1, f"{len(matching)} events of crossing {slot}")
    event = matching[0]
    stamps = [word.record & (NUM_SLOTS - 1) for word, _ in event.records]
    report(env, f"event of crossing {slot}: {len(stamps)} records, truncated {event.summary.truncated:#06x}, "
                f"uncorrectable {int(event.summary.uncorrectable)}")
    bench.check(slot not in stamps, f"records of the crossing with an uncorrectable count word were delivered")
    for column in columns:
        bench.check(event.summary.truncated >> column & 1, f"column {column} refusal not flagged")
    bench.check(event.summary.uncorrectable, "the bad slot words were not flagged in the summary")
    refused = [(await env.read(refused_address(column))).read_data for column in columns]
    bench.check(all(value >= 3 for value in refused), f"refusals {refused}")
    # with the scrubber the bank may be rebuilt by now, and the model checks when it came back
    await env.read(ADDRESS_STATUS)
    bench.check(env.ever_quarantined & 0x2, "STATUS never showed bank 1 quarantined")
    found = (await env.read(ADDRESS_UNCORRECTABLE + 4 * UPSET_INDEX)).read_data
    bench.check(found >= 1, "the bad slot words were never counted uncorrectable")
    await env.read(ADDRESS_CORRECTED + 4 * UPSET_INDEX)
    await env.finish()


@cocotb.test()
async def event_buffer_double_error(dut):
    env = await started(dut, "event_buffer_double_error", 30000, latency=20, window=2,
                        setup=lambda env: env.receiver.withhold(CHANNEL_EVENT))
    bench = env.bench
    upsets = Upsets(env)

    # hold the event after its header and summary
    traffic = Traffic(env, [0.4] * NUM_COLUMNS)
    traffic.start()
    await bench.wait_crossings(30)
    traffic.stop()
    target = env.timeline.trigger_pointer(env.crossings_since_reset(bench.cycle)) + 1
    await trigger_crossing(env, target, phase=1)
    env.receiver.allow(CHANNEL_EVENT, 2)
    await bench.wait_until(lambda: env.events.in_event() and env.events.current.summary is not None, 40 * PHASES,
                           "header and summary")
    await bench.wait_crossings(2)

    # every buffer word gets two check-bit flips, so the contents stay intact
    for index in range(EVENT_BUFFER_DEPTH):
        upsets.double_in_check("event_buffer", index)
    env.expect_unpredictable([ADDRESS_UNCORRECTABLE + 4 * UPSET_EVENT_BUFFER],
                             "only the buffer words read after the deposit count, and a word can be read more than once")
    env.receiver.withhold(CHANNEL_EVENT, False)
    await env.drain(4000)

    event = env.events.events[-1]
    flags = [word.uncorrectable for word, _ in event.records]
    report(env, f"{len(flags)} records after the deposit, {sum(flags)} flagged")
    bench.check(len(flags) > 0, "event without records")
    # up to four records may have been read ahead of the credits before the deposit, every later one is flagged
    first = flags.index(True) if True in flags else len(flags)
    bench.check(first <= READ_AHEAD and all(flags[first:]), f"uncorrectable flags {flags}")
    bench.check(not event.summary.uncorrectable, "summary flagged although it left before the deposit")
    found = (await env.read(ADDRESS_UNCORRECTABLE + 4 * UPSET_EVENT_BUFFER)).read_data
    bench.check(found >= sum(flags), f"UNCORRECTABLE[9] = {found} for {sum(flags)} flagged record words")
    await env.finish()


IDLE_LATENCY = 100
IDLE_RATE = 0.1
# crossings ahead of the write pointer, spread over the 410 slots that hold no crossing at latency 100
IDLE_DEPOSITS = ((60, "drop"), (170, "drop"), (280, "list2"), (280, "count"), (390, "list2"), (390, "count"))
AUDIT_AHEAD = 300
AUDIT_COLUMN = 3
AUDIT_QUOTA = 8
AUDIT_LOST = 4
USER_COLUMNS = (5, 9, 12)
USER_RECORDS = 2
COUNT_W = 6
SLOT_MEMORIES = memory_names("list") + memory_names("count") + memory_names("drop")
PASS_COUNTER_W = 16
# the walker writes a slot back three cycles after its grant
WRITE_BACK_CYCLES = 4
# the audit compares the usage sums within about 21 cycles of the last slot
AUDIT_TAIL_CYCLES = 64


def index_passes(dut):
    return int(dut.g_scrubber.u_scrubber.u_index_walker.u_walker.passes.value)


async def passes_since(env, start, count, what):
    dut = env.dut
    await env.bench.wait_until(lambda: (index_passes(dut) - start) % (1 << PASS_COUNTER_W) >= count,
                               count * 2 * NUM_SLOTS * PHASES, what)


def slot_words(env, slot):
    return {memory: int(memory_handle(env.dut, memory, slot).value) for memory in SLOT_MEMORIES}


async def deposit_unused(env, upsets, slot, memory, low):
    """Puts a double error into one codeword of a slot that holds no crossing, returns the deposits lost to a race.

    A deposit that lands between the walker's read of the slot and its zero write is wiped without being counted,
    so it is made again. The model hears of every deposit.
    """
    bench = env.bench
    handle = memory_handle(env.dut, memory, slot)
    bench.check(int(handle.value) == 0, f"{memory}[{slot}] = {int(handle.value):#x} in a slot that holds no crossing")
    raced = 0
    while True:
        upsets.double_in_data(memory, slot, low=low)
        await bench.cycles(1)
        deposited = int(handle.value)
        await bench.cycles(WRITE_BACK_CYCLES)
        if int(handle.value) == deposited:
            return raced
        raced += 1


class SlotWatch:
    """Words of each target slot in phase 1 of its crossing, before the first admission can write it.

    A zero write presented by the last cycle before the crossing opens lands at the latest in phase 0.
    """

    def __init__(self, env, crossings):
        self.env = env
        self.waiting = set(crossings)
        self.words = {}
        env.bench.cycle_hooks.append(self._tick)

    def _tick(self):
        bench = self.env.bench
        if bench.in_reset or bench.phase != 1:
            return
        opening = self.env.crossings_since_reset(bench.cycle)
        if opening in self.waiting:
            self.waiting.discard(opening)
            self.words[opening] = slot_words(self.env, opening % NUM_SLOTS)


async def use_slot(env, crossing, tags):
    """Records of the user columns for the crossing as it opens, then one trigger on it."""
    bench = env.bench
    await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= crossing,
                           (crossing - env.crossings_since_reset(bench.cycle) + 1) * PHASES,
                           f"crossing {crossing % NUM_SLOTS} open")
    for column in USER_COLUMNS:
        for _ in range(USER_RECORDS):
            env.columns.send(column, random_payload(env.random))
    tags[crossing] = await trigger_crossing(env, crossing, phase=2)


def use_slots(env, crossings, tags):
    for crossing in crossings:
        cocotb.start_soon(use_slot(env, crossing, tags))


def unused_slot_problems(env, crossing, tag):
    slot = crossing % NUM_SLOTS
    events = [event for event in env.events.events if event.tag == tag and event.header.crossing == slot]
    if len(events) != 1:
        return [f"{len(events)} events for the trigger on crossing {slot}"]
    event = events[0]
    takes = [take for take in env.takes if take.crossing == crossing]
    admitted = sorted((take.column, take.record) for take in takes if take.decision is Decision.ADMIT)
    delivered = sorted((word.column, word.record) for word, _ in event.records if record_stamp(word.record) == slot)
    problems = []
    if event.summary.uncorrectable or any(word.uncorrectable for word, _ in event.records):
        problems.append(f"crossing {slot}: event flagged uncorrectable")
    if event.summary.truncated:
        problems.append(f"crossing {slot}: truncation bits {event.summary.truncated:#06x}")
    refused = [take for take in takes if take.decision is not Decision.ADMIT]
    if refused:
        problems.append(f"crossing {slot}: {len(refused)} records not admitted by the model, first {refused[0]}")
    users = sum(1 for take in takes if take.column in USER_COLUMNS)
    if users < len(USER_COLUMNS) * USER_RECORDS:
        problems.append(f"crossing {slot}: {users} user records taken")
    if delivered != admitted:
        problems.append(f"crossing {slot}: {len(delivered)} records delivered, {len(admitted)} admitted")
    return problems


def idle_outcomes(env):
    """Outcome the model gave each deposit into a slot that held no crossing, by crossing and memory."""
    outcomes = {}
    for deposit in env.model.idle_deposits:
        outcomes.setdefault((deposit.crossing, deposit.memory), set()).add(deposit.outcome)
    return outcomes


@cocotb.test()
async def idle_slot_double_error(dut):
    env = await started(dut, "idle_slot_double_error", 40000, latency=IDLE_LATENCY, window=1,
                        quotas={AUDIT_COLUMN: AUDIT_QUOTA})
    bench = env.bench
    upsets = Upsets(env)
    await env.write(ADDRESS_SCRUB_INTERVAL, 0)
    cocotb.start_soon(env.poll_status(1))
    rates = [IDLE_RATE] * NUM_COLUMNS
    rates[AUDIT_COLUMN] = 0.0
    traffic = Traffic(env, rates)
    traffic.start()
    await bench.wait_crossings(4)
    tags = {}

    # bad drop, list and column-count codewords in slots that hold no crossing, near and far from the write pointer
    now = env.crossings_since_reset(bench.cycle)
    deposits = [(now + ahead, memory) for ahead, memory in IDLE_DEPOSITS]
    targets = sorted({crossing for crossing, _ in deposits})
    watch = SlotWatch(env, targets)
    counted_before = (await env.read(ADDRESS_UNCORRECTABLE + 4 * UPSET_INDEX)).read_data
    raced = 0
    for crossing, memory in deposits:
        low = LIST_HEAD_LOW if memory.startswith("list") else 0
        raced += await deposit_unused(env, upsets, crossing % NUM_SLOTS, memory, low)
    first_passes = index_passes(dut)
    use_slots(env, targets, tags)

    # two passes later the walker has read every deposit at least once
    await passes_since(env, first_passes, 2, "two index walker passes after the deposits")
    counted = (await env.read(ADDRESS_UNCORRECTABLE + 4 * UPSET_INDEX)).read_data - counted_before
    report(env, f"{len(deposits)} codewords with double errors in slots "
                f"{sorted({crossing % NUM_SLOTS for crossing, _ in deposits})}, UNCORRECTABLE[8] counted {counted}, "
                f"{raced} deposits repeated after a race with the walker")
    bench.check(counted >= len(deposits), f"UNCORRECTABLE[8] counted {counted} for {len(deposits)} deposits")
    env.expect_unpredictable([ADDRESS_UNCORRECTABLE + 4 * UPSET_INDEX],
                             "the walker, the reader and the release read the live slot with bad column counts")

    # usage of the audit column lost with the bad column counts of a live slot
    live = env.crossings_since_reset(bench.cycle) + 2
    await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= live, 4 * PHASES, "live crossing")
    for _ in range(AUDIT_LOST):
        env.columns.send(AUDIT_COLUMN, random_payload(env.random))
    await bench.wait_until(lambda: not env.columns.backlog(AUDIT_COLUMN) and not env.columns.in_flight[AUDIT_COLUMN],
                           4 * PHASES, "audit column taken")
    await bench.cycles(PHASES)
    upsets.double_in_data("count", live % NUM_SLOTS, low=AUDIT_COLUMN * COUNT_W)
    tags[live] = await trigger_crossing(env, live, phase=3)
    await bench.wait_until(lambda: env.model.audit_deadline() is not None, 8 * PHASES, "release of the live slot")
    released_passes = index_passes(dut)

    # a bad column-count codeword in a slot that holds no crossing must not hold off the reload
    later = env.crossings_since_reset(bench.cycle) + AUDIT_AHEAD
    watch.waiting.add(later)
    await deposit_unused(env, upsets, later % NUM_SLOTS, "count", 0)
    use_slots(env, [later], tags)
    await passes_since(env, released_passes, 2, "end of the first pass after the release")
    await bench.cycles(AUDIT_TAIL_CYCLES)
    before = (await env.read(refused_address(AUDIT_COLUMN))).read_data
    first_take = len(env.takes)
    for _ in range(AUDIT_QUOTA + 1):
        env.columns.send(AUDIT_COLUMN, random_payload(env.random))
    await bench.wait_until(lambda: not env.columns.backlog(AUDIT_COLUMN) and not env.columns.in_flight[AUDIT_COLUMN],
                           8 * PHASES, "audit column taken")
    await bench.cycles(2 * PHASES)
    refused = (await env.read(refused_address(AUDIT_COLUMN))).read_data - before
    report(env, f"{AUDIT_QUOTA + 1} records of column {AUDIT_COLUMN} after the reload, {refused} refused")
    bench.check(refused == 1, f"{refused} of {AUDIT_QUOTA + 1} records of column {AUDIT_COLUMN} refused, the usage "
                              f"lost in slot {live % NUM_SLOTS} was not reloaded by the first pass after its release")

    # the model allows the reload up to two of its slowest passes later, so its open decisions are settled here
    flood = [take for take in env.takes[first_take:] if take.column == AUDIT_COLUMN]
    bench.check(len(flood) == AUDIT_QUOTA + 1, f"{len(flood)} takes of column {AUDIT_COLUMN} seen by the model")
    for position, take in enumerate(flood):
        env.model.resolve(take, position < AUDIT_QUOTA)

    # records and triggers use every slot
    await bench.wait_until(lambda: all(crossing in tags for crossing in targets + [later]),
                           (AUDIT_AHEAD + IDLE_LATENCY + 8) * PHASES, "triggers on the used slots")
    await bench.wait_crossings(4)
    traffic.stop()
    await env.drain(8000)

    # a deposit that the model shows the walker reached first must have left zeros
    outcomes = idle_outcomes(env)
    problems = []
    zeroed = set()
    for crossing, memory in deposits + [(later, "count")]:
        seen = outcomes.get((crossing, memory), set())
        slot = crossing % NUM_SLOTS
        if not seen or None in seen:
            problems.append(f"{memory}[{slot}]: the model gave no outcome")
            continue
        if seen == {IdleOutcome.ZEROED}:
            zeroed.add((crossing, memory))
            words = watch.words.get(crossing)
            if words is None or any(words.values()):
                problems.append(f"slot {slot} before crossing {slot} opened: {words}")
    for crossing in sorted({crossing for crossing, _ in zeroed}):
        problems += unused_slot_problems(env, crossing, tags[crossing])
    report(env, "model outcomes: " + ", ".join(f"{memory}[{crossing % NUM_SLOTS}] "
                                               + "/".join(sorted(item.value for item in seen))
                                               for (crossing, memory), seen in sorted(outcomes.items())))
    status = (await env.read(ADDRESS_STATUS)).read_data
    report(env, f"{len(env.events.events)} events, STATUS {status:#x}, banks ever quarantined {env.ever_quarantined:#x}")
    bench.check(not problems, f"{len(problems)} problems, first {problems[:4]}")
    kinds = {memory.rstrip("0123456789") for _, memory in zeroed}
    bench.check({"list", "count"} <= kinds, f"the model shows the walker first only for {sorted(kinds)} deposits")
    open_lists = any(memory.startswith("list") and (crossing, memory) not in zeroed for crossing, memory in deposits)
    if not open_lists:
        bench.check(env.ever_quarantined == 0, f"banks {env.ever_quarantined:#x} quarantined")
    await env.finish()


PREFETCH_LATENCY = 20
PREFETCHED_ENTRIES = (0, 1)
LINK_NEXT_LOW = 4
LINK_PASS_CYCLES = 2 * 1024
PREFETCH_TRAFFIC_CROSSINGS = 80


def link_passes(dut):
    return [int(dut.g_scrubber.u_scrubber.g_bank[bank].u_link_walker.passes.value) for bank in range(4)]


@cocotb.test()
async def prefetched_link_double_error(dut):
    env = await started(dut, "prefetched_link_double_error", 30000, latency=PREFETCH_LATENCY, window=1)
    bench = env.bench
    upsets = Upsets(env)
    scrubbed = env.model.scrubber
    cocotb.start_soon(env.poll_status(1))
    uncorrectable = [ADDRESS_UNCORRECTABLE + 4 * (UPSET_LINK0 + bank) for bank in range(4)]
    env.expect_unpredictable(uncorrectable, "the link walker counts the word once for every pass that finds the "
                                            "entry still prefetched")

    # the relink sweep leaves entries 0 and 1 of every bank prefetched, and no record has been taken yet
    await bench.wait_crossings(2)
    before = await read_counters(env, uncorrectable)
    first = link_passes(dut) if scrubbed else None
    for bank in range(4):
        for entry in PREFETCHED_ENTRIES:
            upsets.double_in_data(f"link{bank}", entry, low=LINK_NEXT_LOW)
    await bench.cycles(1)

    # two link walker passes read every prefetched word at least once
    if scrubbed:
        await bench.wait_until(lambda: all((now - then) % 0x10000 >= 2 for now, then in zip(link_passes(dut), first)),
                               4 * LINK_PASS_CYCLES, "two link walker passes")
    else:
        await bench.cycles(2 * LINK_PASS_CYCLES)
    after = await read_counters(env, uncorrectable)
    counted = [after[address] - before[address] for address in uncorrectable]
    status = (await env.read(ADDRESS_STATUS)).read_data
    report(env, f"link words of entries {PREFETCHED_ENTRIES} broken in every bank: UNCORRECTABLE[4..7] counted "
                f"{counted}, STATUS {status:#x}")
    if scrubbed:
        bench.check(all(count >= len(PREFETCHED_ENTRIES) for count in counted),
                    f"the link walkers did not count every prefetched word: {counted}")
    else:
        bench.check(not any(counted), f"words counted with no reader: {counted}")
    bench.check(env.ever_quarantined == 0, f"banks {env.ever_quarantined:#x} quarantined")

    # the first appends of every bank rewrite the words, and every record equals the model
    traffic = Traffic(env, [0.25] * NUM_COLUMNS)
    triggers = TriggerTraffic(env, 1 / 3)
    traffic.start()
    triggers.start()
    await bench.wait_crossings(PREFETCH_TRAFFIC_CROSSINGS)
    traffic.stop()
    await bench.wait_crossings(PREFETCH_LATENCY + 2)
    triggers.stop()
    await env.drain(8000)
    clean = [(bank, entry) for bank in range(4) for entry in PREFETCHED_ENTRIES
             if code_of(f"link{bank}").decode(int(memory_handle(dut, f"link{bank}", entry).value))[0] == CLEAN]
    records = sum(len(event.records) for event in env.events.events)
    report(env, f"{len(env.events.events)} events with {records} records, {len(clean)} of 8 broken words rewritten, "
                f"banks ever quarantined {env.ever_quarantined:#x}")
    bench.check(len(clean) == 8, f"link words not rewritten by the appends: only {clean}")
    bench.check(env.ever_quarantined == 0, f"banks {env.ever_quarantined:#x} quarantined")
    await env.finish()
