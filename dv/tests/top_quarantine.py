import cocotb

from model import Decision
from scenario import (
    ADDRESS_CORRECTED,
    ADDRESS_ID,
    ADDRESS_LATENCY,
    ADDRESS_SCRUB_INTERVAL,
    ADDRESS_STATUS,
    ADDRESS_UNCORRECTABLE,
    UPSET_INDEX,
    read_counters,
    refused_address,
    report,
    started,
    trigger_crossing,
)
from traffic import Traffic, random_payload, uniform_rates
from upsets import (
    CLEAN,
    DOUBLE,
    FREE_LIST_REGISTERS,
    SINGLE,
    UPSET_COUNTERS,
    Upsets,
    code_of,
    flip,
    memory_handle,
    upset_source,
)
from words import NUM_COLUMNS, NUM_SLOTS, PHASES

NUM_BANKS = 4
BANK_DEPTH = 1024
LIST_HEAD_LOW = 20
LIST_FIELD_MASK = 0x3FF
LINK_BITS = (0, 1)
RESERVE = 64
REBUILD_LIMIT = BANK_DEPTH + 2 * PHASES
TARGET_COLUMNS = (1, 2, 3, 4, 5, 6)
BACKGROUND = [0.0] * 8 + [0.15] * 8
FLOOD_COLUMN = 0

# admitted records of one column flooding an empty block, from held < free x 2^(k-4)
FULL_POOL_THRESHOLD_7 = RESERVE + 2731
FULL_POOL_THRESHOLD_4 = RESERVE + 1536
THREE_BANKS_THRESHOLD_4 = RESERVE + 1024


def link_addresses():
    return [ADDRESS_UNCORRECTABLE + 4 * (4 + bank) for bank in range(NUM_BANKS)]


def list_word(env, bank, slot):
    value = int(env.dut.u_index.g_list[bank].u_list_ram.memory[slot].value)
    return value >> LIST_HEAD_LOW & LIST_FIELD_MASK, value & LIST_FIELD_MASK


def deposit_link(env, bank, entry, slot):
    # the model is told which list held the word, so the walk of that crossing must stop at it
    memory = f"link{bank}"

    def action():
        flip(memory_handle(env.dut, memory, entry), LINK_BITS)
        env.upset(memory, entry, LINK_BITS, upset_source(memory), slot=slot)

    env.bench.actions.append(action)


async def place_records(env, crossing, per_column=2, columns=TARGET_COLUMNS):
    bench = env.bench
    await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= crossing, 64 * PHASES,
                           f"crossing {crossing}")
    for column in columns:
        for _ in range(per_column):
            env.columns.send(column, random_payload(env.random), stamp=crossing)

    def taken():
        return all(not env.columns.backlog(column) and not env.columns.in_flight[column] for column in columns)

    await bench.wait_until(taken, 16 * PHASES, f"records of crossing {crossing} taken")
    await bench.cycles(PHASES)


def bank_lists(env, crossing):
    slot = crossing % NUM_SLOTS
    return {bank: list_word(env, bank, slot) for bank in range(NUM_BANKS)}


def fullest_banks(lists, count):
    ranked = sorted((bank for bank in lists if lists[bank][1] > 0), key=lambda bank: -lists[bank][1])
    return ranked[:count]


async def break_list(env, crossing, bank, lists):
    # the design's list word only picks the entry, the records lost behind it come from the model
    head, _ = lists[bank]
    deposit_link(env, bank, head, crossing % NUM_SLOTS)
    await env.bench.cycles(1)
    report(env, f"link word of entry {head} in bank {bank} broken, head of its list of crossing "
                f"{crossing % NUM_SLOTS}")


async def event_of(env, crossing, exact=False):
    """Fires the trigger of ``crossing`` and checks its missing records against the model's walk losses.

    With ``exact`` the model must name exactly the records lost.
    """
    bench = env.bench
    slot = crossing % NUM_SLOTS
    tag = await trigger_crossing(env, crossing, phase=2)
    await bench.wait_until(lambda: any(event.tag == tag for event in env.events.events), 80 * PHASES,
                           f"event of crossing {slot}")

    # a register read brings the model up to date with every take
    await env.read(ADDRESS_ID)
    event = next(event for event in env.events.events if event.tag == tag)
    delivered = sorted((word.column, word.record) for word, _ in event.records
                       if word.record & (NUM_SLOTS - 1) == slot)
    admitted = sorted((take.column, take.record) for take in env.takes
                      if take.crossing == crossing and take.decision is Decision.ADMIT)
    missing = [key for key in admitted if key not in delivered]
    behind, least = env.model.walk_losses(crossing)
    report(env, f"crossing {slot}: {len(delivered)} of {len(admitted)} admitted records sent, model allows "
                f"{least} to {len(behind)} lost, truncated {event.summary.truncated:#06x}, "
                f"uncorrectable {int(event.summary.uncorrectable)}")

    # records appended after the deposit sit ahead of the broken entry, only older ones can be lost
    bench.check(all(key in behind for key in missing), f"crossing {slot}: records {missing} left out, the model "
                                                       f"allows only {behind}")
    bench.check(len(missing) >= least, f"crossing {slot}: {len(missing)} records left out, at least {least} "
                                       f"broken entries held records")
    if exact:
        bench.check(least == len(behind), f"crossing {slot}: the model allows {least} to {len(behind)} lost records")


async def wait_for_walk(env, crossing, latency):
    bench = env.bench
    await bench.wait_until(lambda: env.timeline.trigger_pointer(env.crossings_since_reset(bench.cycle)) >= crossing - 4,
                           (latency + 8) * PHASES, f"trigger pointer near crossing {crossing % NUM_SLOTS}")


async def quarantine_one_bank(env, background, latency):
    bench = env.bench

    # one record alone in the crossing, so the model knows it is the record behind the broken link word
    background.stop()
    await bench.wait_until(env.columns.idle, 16 * PHASES, "background taken")
    target = env.crossings_since_reset(bench.cycle) + 1
    await place_records(env, target, per_column=1, columns=TARGET_COLUMNS[:1])
    lists = bank_lists(env, target)
    bank = fullest_banks(lists, 1)[0]
    await break_list(env, target, bank, lists)

    # later records sit ahead of the broken entry
    background.start()
    await place_records(env, target)

    # no records near the walk, so no decision depends on when the bank leaves service
    await wait_for_walk(env, target, latency)
    background.stop()
    await event_of(env, target, exact=True)
    await wait_quarantined(env, 1 << bank, 16 * PHASES)
    background.start()
    return bank


async def wait_quarantined(env, mask, limit):
    await env.bench.wait_until(lambda: env.ever_quarantined & mask == mask, limit,
                               f"banks {mask:#x} quarantined in STATUS")


async def wait_restored(env, mask, latency):
    limit = (latency + 8) * PHASES + REBUILD_LIMIT + 16 * PHASES
    await env.bench.wait_until(lambda: not env.quarantined & mask, limit, f"banks {mask:#x} back in service")


async def flood(env, column, crossings):
    bench = env.bench
    traffic = Traffic(env, [0.0] * NUM_COLUMNS)
    traffic.every_crossing(column, 6)
    traffic.start()
    await bench.wait_crossings(crossings)
    traffic.stop()
    await bench.wait_until(env.columns.idle, 64 * PHASES, "flood taken")


async def admitted_in_flood(env, column, crossings, expected, what):
    """Floods ``column`` and checks the design and the model against the hand-worked admitted count."""
    bench = env.bench
    before = (await env.read(refused_address(column))).read_data
    first = len(env.takes)
    taken_before = env.columns.taken_count[column]
    await flood(env, column, crossings)
    await bench.cycles(16)
    refused = (await env.read(refused_address(column))).read_data - before
    taken = env.columns.taken_count[column] - taken_before
    decisions = [take.decision for take in env.takes[first:] if take.column == column]
    predicted = decisions.count(Decision.ADMIT)
    report(env, f"{what}: column {column} took {taken}, refused {refused}, model admits {predicted}")
    bench.check(predicted == expected, f"{what}: the model admits {predicted}, expected {expected}")
    bench.check(taken - refused == expected, f"{what}: {taken - refused} admitted, expected {expected}")


async def reserves_of_every_column(env, skip):
    bench = env.bench
    columns = [column for column in range(NUM_COLUMNS) if column != skip]
    first = len(env.takes)
    for column in columns:
        for _ in range(RESERVE):
            env.columns.send(column, random_payload(env.random))
    await bench.wait_until(env.columns.idle, (len(columns) * RESERVE // 6 + 32) * PHASES, "reserve records taken")
    await bench.cycles(16)
    for column in columns:
        await env.read(refused_address(column))
    refusals = [take for take in env.takes[first:] if take.decision is not Decision.ADMIT]
    bench.check(not refusals, f"the model refuses {len(refusals)} reserve records")


async def start_quarantine_test(dut, name, cycle_limit, latency, threshold=None):
    env = await started(dut, name, cycle_limit, latency=latency, window=1, threshold=threshold)
    env.expect_unpredictable(link_addresses(),
                             "every read of a broken link word counts, and the reads follow the design's walks")
    cocotb.start_soon(env.poll_status(1))
    background = Traffic(env, BACKGROUND)
    background.start()
    await env.bench.wait_crossings(4)
    return env, background


@cocotb.test()
async def quarantine_rebuild(dut):
    latency = 40
    env, background = await start_quarantine_test(dut, "quarantine_rebuild", 60000, latency, threshold=7)
    bench = env.bench
    bank = await quarantine_one_bank(env, background, latency)

    # back in service once the crossings open at the quarantine have expired and the sweep has run
    await wait_restored(env, 1 << bank, latency)
    _, cycle, window = env.restores[-1]
    report(env, f"bank {bank} back in service in cycle {cycle}, allowed {window[0]} to {window[1]}")
    background.stop()
    await bench.wait_until(env.columns.idle, 64 * PHASES, "background taken")

    # one column fills the shared pool, then every other column still gets its reserve
    await env.write(ADDRESS_LATENCY, 500)
    await bench.wait_crossings(2)
    await admitted_in_flood(env, FLOOD_COLUMN, 470, FULL_POOL_THRESHOLD_7, "full pool")
    await reserves_of_every_column(env, FLOOD_COLUMN)
    await env.drain(8000)
    await env.finish()


@cocotb.test()
async def two_banks_quarantined(dut):
    latency = 40
    env, background = await start_quarantine_test(dut, "two_banks_quarantined", 60000, latency)
    bench = env.bench

    # two crossings with records in every bank, the later one ten crossings on
    target = env.crossings_since_reset(bench.cycle) + 1
    later = target + 10
    await place_records(env, target)
    await place_records(env, later)
    lists = bank_lists(env, target)
    lists_later = bank_lists(env, later)
    candidates = [bank for bank in fullest_banks(lists, NUM_BANKS) if lists_later[bank][1] > 0]
    bench.check(len(candidates) >= 1, f"no bank holds records of both crossings: {lists} {lists_later}")
    first = candidates[0]
    second = next(bank for bank in fullest_banks(lists, NUM_BANKS) if bank != first)
    mask = 1 << first | 1 << second

    # both banks lose the head of their list of the first crossing in one cycle
    head, _ = lists[first]
    head_second, _ = lists[second]
    deposit_link(env, first, head, target % NUM_SLOTS)
    deposit_link(env, second, head_second, target % NUM_SLOTS)
    await bench.cycles(1)
    report(env, f"banks {first} and {second} broken at the heads of their lists")
    await wait_for_walk(env, target, latency)
    background.stop()
    await event_of(env, target)
    await wait_quarantined(env, mask, 16 * PHASES)
    background.start()

    # a second fault in a bank that waits for its rebuild
    waiting = env.model.restore_window(first)[0] is None
    bench.check(waiting, f"bank {first} no longer waits for the expiry pointer")
    await break_list(env, later, first, lists_later)
    await wait_for_walk(env, later, latency)
    background.stop()
    await event_of(env, later)
    background.start()

    # both come back on the schedule of the first quarantine
    await wait_restored(env, mask, latency)
    for bank, cycle, window in env.restores:
        report(env, f"bank {bank} back in service in cycle {cycle}, allowed {window[0]} to {window[1]}")
    background.stop()
    await bench.wait_until(env.columns.idle, 64 * PHASES, "background taken")
    await env.write(ADDRESS_LATENCY, 500)
    await bench.wait_crossings(2)
    await admitted_in_flood(env, FLOOD_COLUMN, 280, FULL_POOL_THRESHOLD_4, "pool after two rebuilds")
    await env.drain(8000)
    await env.finish()


@cocotb.test()
async def reset_during_rebuild(dut):
    latency = 20
    env, background = await start_quarantine_test(dut, "reset_during_rebuild", 60000, latency)
    bench = env.bench
    bank = await quarantine_one_bank(env, background, latency)

    # reset a few hundred cycles into the relink sweep, with a read whose first access cycle is the first after it
    await bench.wait_until(lambda: env.model.restore_window(bank)[0] is not None, (latency + 16) * PHASES,
                           "expiry pointer past the quarantine")
    sweep_start = env.model.restore_window(bank)[0] - BANK_DEPTH
    await bench.wait_until(lambda: env.now() >= sweep_start + 300, BANK_DEPTH, "inside the sweep")
    bench.check(env.quarantined >> bank & 1, f"bank {bank} back in service before the reset")
    background.stop()
    bench.reset(4)
    await bench.wait_until(lambda: bench.in_reset and bench.reset_remaining == 1, 20, "next to last reset cycle")
    first_access = env.apb.submit(False, ADDRESS_STATUS, not_before=bench.cycle)
    await bench.cycles(3)
    bench.check(first_access.access_cycle == bench.origin and first_access.complete_cycle == bench.origin + 1,
                f"STATUS read in access cycles {first_access.access_cycle} to {first_access.complete_cycle}, "
                f"reset ended in {bench.origin}")
    bench.check(first_access.read_data >> 4 & 0xF == 0, f"STATUS {first_access.read_data:#x} after reset")
    await bench.wait_ready(4000)
    status = (await env.read(ADDRESS_STATUS)).read_data
    bench.check(status >> 4 & 0xF == 0, f"STATUS {status:#x} shows a bank out of service after reset")
    report(env, f"reset in the sweep of bank {bank}, STATUS {status:#x} once ready")

    await env.write(ADDRESS_LATENCY, 500)
    await bench.wait_crossings(2)
    await admitted_in_flood(env, FLOOD_COLUMN, 280, FULL_POOL_THRESHOLD_4, "pool after the reset")
    await env.drain(8000)
    await env.finish()


@cocotb.test()
async def audit_repairs_usage(dut):
    latency = 20
    column = 3
    quota = 8
    env = await started(dut, "audit_repairs_usage", 60000, latency=latency, window=1, quotas={column: quota})
    bench = env.bench
    upsets = Upsets(env)
    cocotb.start_soon(env.poll_status(1))
    await env.write(ADDRESS_SCRUB_INTERVAL, 0)
    env.expect_unpredictable([ADDRESS_UNCORRECTABLE + 4 * UPSET_INDEX],
                             "the release, the reader and every audit pass read the bad column counts")

    # four records of the column in the target crossing, then its column counts break
    target = env.crossings_since_reset(bench.cycle) + 2
    await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= target, 4 * PHASES, "target crossing")
    for _ in range(4):
        env.columns.send(column, random_payload(env.random))
    await bench.wait_until(env.columns.idle, 4 * PHASES, "records taken")
    await bench.cycles(PHASES)
    upsets.double_in_data("count", target % NUM_SLOTS, low=0)
    await bench.cycles(PHASES)

    # the quota allows four more while the slot is live
    first = len(env.takes)
    for _ in range(5):
        env.columns.send(column, random_payload(env.random))
    await bench.wait_until(env.columns.idle, 4 * PHASES, "records taken")
    await trigger_crossing(env, target, phase=3)
    await bench.cycles(16)
    await env.read(refused_address(column))
    before = [take.decision for take in env.takes[first:]]
    bench.check(before == [Decision.ADMIT] * 4 + [Decision.REFUSE], f"model decisions before release {before}")

    # the release returns nothing of the target slot, the audit reloads it within two passes
    await bench.wait_until(lambda: env.model.audit_deadline() is not None, (latency + 8) * PHASES,
                           "release of the broken slot")
    deadline = env.model.audit_deadline()
    report(env, f"usage of column {column} must be reloaded by cycle {deadline}")
    await bench.wait_until(lambda: env.now() > deadline + PHASES, deadline - env.now() + 16 * PHASES,
                           "audit deadline")

    first = len(env.takes)
    for _ in range(quota + 1):
        env.columns.send(column, random_payload(env.random))
    await bench.wait_until(env.columns.idle, 8 * PHASES, "records taken")
    await bench.cycles(16)
    refused = (await env.read(refused_address(column))).read_data
    after = [take.decision for take in env.takes[first:]]
    report(env, f"after the audit: model {after.count(Decision.ADMIT)} admitted, REFUSED[{column}] = {refused}")
    bench.check(after == [Decision.ADMIT] * quota + [Decision.REFUSE], f"model decisions after the audit {after}")
    bench.check(refused == 2, f"REFUSED[{column}] = {refused}, the usage of the broken slot was not reloaded")
    await env.drain(4000)
    await env.finish()


@cocotb.test()
async def quarantine_until_reset(dut):
    latency = 20
    env, background = await start_quarantine_test(dut, "quarantine_until_reset", 60000, latency)
    bench = env.bench
    bank = await quarantine_one_bank(env, background, latency)

    # well past the time a rebuild would need, the bank is still out
    await bench.wait_crossings(latency + 8 + (REBUILD_LIMIT + 1024) // PHASES)
    status = (await env.read(ADDRESS_STATUS)).read_data
    bench.check(status >> (4 + bank) & 1, f"STATUS {status:#x}: bank {bank} left quarantine")
    background.stop()
    await bench.wait_until(env.columns.idle, 64 * PHASES, "background taken")

    # three banks carry the block, so the pool is 2,048 entries
    await env.write(ADDRESS_LATENCY, 500)
    await bench.wait_crossings(2)
    await admitted_in_flood(env, FLOOD_COLUMN, 200, THREE_BANKS_THRESHOLD_4, "pool of three banks")
    await env.drain(4000)
    await env.check_counters()

    bench.reset(4)
    await bench.wait_ready(4000)
    status = (await env.read(ADDRESS_STATUS)).read_data
    bench.check(status >> 4 & 0xF == 0, f"STATUS {status:#x} after reset")
    await env.finish()


# shared count upset

SHARED_LATENCY = 500
# crossings of the loss traffic before the deposit, so that every column holds about 100 entries
SHARED_WARM = 400
SHARED_WINDOW = 4
COUNTERS_SOURCE = 11
SHARED_DATA_BITS = (3, 4)
# the recount ends 17 cycles after the codeword is first read, and a decision comes two cycles after its take
RECOUNT_REACH = 24
SHARED_SAMPLE_PHASE = 4


class SharedSampler:
    """Compares the stored shared count with the model's sum in phase 4 of quiet crossings.

    Release returns the last column group by phase 3, and nothing is taken while the sampler runs.
    """

    def __init__(self, env):
        self.env = env
        self.enabled = False
        self.samples = []
        self.problems = []
        env.bench.cycle_hooks.append(self._tick)

    def _tick(self):
        env = self.env
        bench = env.bench
        if not self.enabled or bench.in_reset or bench.phase != SHARED_SAMPLE_PHASE:
            return
        status, value, _ = code_of("shared").decode(int(memory_handle(env.dut, "shared", 0).value))
        env.post(bench.cycle, self._compare, status, value)

    def _compare(self, time, status, value):
        expected = self.env.model.shared_count(time)
        self.samples.append((time, value, expected))
        if status == DOUBLE or value not in expected:
            self.problems.append(f"cycle {time}: shared count {value} (uncorrectable {status == DOUBLE}), "
                                 f"model {expected.low}..{expected.high}")


async def shared_count_upset(dut, name):
    env = await started(dut, name, (SHARED_WARM + SHARED_LATENCY + 400) * PHASES + 2000, latency=SHARED_LATENCY,
                        window=SHARED_WINDOW)
    bench = env.bench
    upsets = Upsets(env)
    traffic = Traffic(env, uniform_rates(4.0))
    sampler = SharedSampler(env)
    traffic.start()
    await bench.wait_crossings(SHARED_WARM)

    # one record of every column in flight, so that admission decides above the reserve through the recount
    before = await read_counters(env, [ADDRESS_UNCORRECTABLE + 4 * COUNTERS_SOURCE])
    await bench.wait_phase(6)
    for column in range(NUM_COLUMNS):
        env.columns.send(column, random_payload(env.random))
    await bench.wait_phase(1)
    target = env.crossings_since_reset(bench.cycle)
    deposit_cycle = bench.cycle
    first_take = len(env.takes)
    upsets.double_in_data("shared", 0, low=SHARED_DATA_BITS[0])
    await bench.wait_crossings(6)

    # the error is counted once and every decision after the recount is exact again
    after = await read_counters(env, [ADDRESS_UNCORRECTABLE + 4 * COUNTERS_SOURCE])
    counted = after[ADDRESS_UNCORRECTABLE + 4 * COUNTERS_SOURCE] - before[ADDRESS_UNCORRECTABLE + 4 * COUNTERS_SOURCE]
    for column in range(NUM_COLUMNS):
        await env.read(refused_address(column))
    window = [take for take in env.takes[first_take:] if take.time.cycle <= env.now(deposit_cycle) + RECOUNT_REACH]
    later = [take for take in env.takes[first_take:] if take.time.cycle > env.now(deposit_cycle) + RECOUNT_REACH]
    recounted = [take for take in window if "shared count recounted" in take.reasons]
    refused = sum(1 for take in recounted if take.decision is Decision.REFUSE)
    report(env, f"double error in the shared count in crossing {target % NUM_SLOTS}: UNCORRECTABLE[11] counted "
                f"{counted}, {len(window)} records taken up to the end of the recount, {len(recounted)} above the "
                f"reserve in its reach, {refused} of them refused")
    bench.check(counted == 1, f"UNCORRECTABLE[11] counted {counted}")
    bench.check(refused >= 1, "no record above the reserve was refused during the recount")
    stale = [take for take in later if "shared count recounted" in take.reasons]
    bench.check(not stale, f"{len(stale)} decisions after the recount depend on it, first {stale[:1]}")

    # the recounted shared count is the model's sum whenever admission is quiet
    traffic.stop()
    await bench.wait_until(env.columns.idle, 16 * PHASES, "records taken")
    await bench.wait_crossings(1)
    sampler.enabled = True
    await bench.wait_crossings(4)
    sampler.enabled = False
    report(env, f"shared count sampled {len(sampler.samples)} times after the recount, last "
                f"{sampler.samples[-1][1] if sampler.samples else None}")
    bench.check(sampler.samples and not sampler.problems, f"shared count samples: {sampler.problems[:3]}")

    # the crossings of the recount are triggered, and the events show the refusals
    traffic.start()
    await trigger_crossing(env, target - 1, phase=2)
    await bench.wait_crossings(SHARED_WINDOW + 2)
    traffic.stop()
    await env.drain(20000)
    await env.finish()


@cocotb.test()
async def shared_count_double_error(dut):
    await shared_count_upset(dut, "shared_count_double_error")


@cocotb.test()
async def shared_count_double_error_lite(dut):
    await shared_count_upset(dut, "shared_count_double_error_lite")


# banks out of service

OUT_LATENCY = 20
OUT_FLOOD_CROSSINGS = 8
OUT_TRIGGERED = (1, 5)


async def quiet(env):
    await env.bench.wait_until(env.columns.idle, (OUT_LATENCY + 64) * PHASES, "records taken")
    await env.bench.cycles(2 * PHASES)


async def flood_every_column(env, what):
    """Every column sends a record in every crossing for a few crossings, and two of them are triggered."""
    bench = env.bench
    traffic = Traffic(env, [0.0] * NUM_COLUMNS)
    for column in range(NUM_COLUMNS):
        traffic.every_crossing(column, 1)
    first_take = len(env.takes)
    first = env.crossings_since_reset(bench.cycle) + 1
    traffic.start()
    await bench.wait_crossings(OUT_FLOOD_CROSSINGS)
    traffic.stop()
    for offset in OUT_TRIGGERED:
        await trigger_crossing(env, first + offset, phase=2)
    await quiet(env)
    for column in range(NUM_COLUMNS):
        await env.read(refused_address(column))
    takes = env.takes[first_take:]
    counts = {decision: sum(1 for take in takes if take.decision is decision) for decision in Decision}
    report(env, f"{what}: {sum(traffic.offered)} records offered, model admits {counts[Decision.ADMIT]}, refuses "
                f"{counts[Decision.REFUSE]}, late {counts[Decision.LATE]}, open {counts[Decision.EITHER]}")
    return takes


async def quarantine_banks(env, banks_wanted, least_banks):
    """Breaks the head link word of ``banks_wanted`` lists of one crossing and waits for the quarantines."""
    bench = env.bench
    target = env.crossings_since_reset(bench.cycle) + 1
    await place_records(env, target, per_column=1, columns=TARGET_COLUMNS[:1])
    lists = bank_lists(env, target)
    banks = fullest_banks(lists, banks_wanted)
    if len(banks) < least_banks:
        await place_records(env, target)
        lists = bank_lists(env, target)
        banks = fullest_banks(lists, banks_wanted)
    bench.check(len(banks) >= least_banks, f"crossing {target % NUM_SLOTS} has records in banks {banks} only")
    for bank in banks:
        deposit_link(env, bank, lists[bank][0], target % NUM_SLOTS)
    await bench.cycles(1)
    report(env, f"head link words of banks {banks} broken in crossing {target % NUM_SLOTS}")
    await place_records(env, target)
    await wait_for_walk(env, target, OUT_LATENCY)
    await event_of(env, target, exact=len(banks) == 1)
    mask = sum(1 << bank for bank in banks)
    await wait_quarantined(env, mask, 16 * PHASES)
    return banks


@cocotb.test()
async def last_bank_in_service(dut):
    env = await started(dut, "last_bank_in_service", 60000, latency=OUT_LATENCY, window=1)
    bench = env.bench
    env.expect_unpredictable(link_addresses(),
                             "every read of a broken link word counts, and the reads follow the design's walks")
    cocotb.start_soon(env.poll_status(1))
    await bench.wait_crossings(4)

    # three banks out, and every column sends in every crossing
    out = await quarantine_banks(env, 3, 3)
    last = next(bank for bank in range(NUM_BANKS) if bank not in out)
    takes = await flood_every_column(env, f"bank {last} alone in service")
    open_takes = [take for take in takes if take.decision is Decision.EITHER]
    admitted = [take for take in takes if take.decision is Decision.ADMIT]
    bench.check(admitted, "no record admitted into the last bank")
    bench.check(not open_takes, f"{len(open_takes)} decisions left open with one bank in service")
    bench.check(env.quarantined & ~(1 << last) == 0xF & ~(1 << last),
                f"STATUS banks {env.quarantined:#x} during the flood")

    # then the last bank too, so no bank is in service
    await quiet(env)
    fourth = await quarantine_banks(env, 1, 1)
    bench.check(fourth == [last], f"bank {fourth} broken, expected the last bank {last}")
    takes = await flood_every_column(env, "no bank in service")
    wrong = [take for take in takes if take.decision not in (Decision.REFUSE, Decision.LATE)]
    bench.check(not wrong, f"{len(wrong)} records not refused with no bank in service, first {wrong[:1]}")
    bench.check(env.quarantined == 0xF, f"STATUS banks {env.quarantined:#x} with every bank quarantined")

    if env.model.scrubber:
        # every bank is rebuilt and takes records again
        await wait_restored(env, 0xF, OUT_LATENCY + 200)
        for bank, cycle, window in env.restores:
            report(env, f"bank {bank} back in service in cycle {cycle}, allowed {window[0]} to {window[1]}")
        takes = await flood_every_column(env, "every bank back in service")
        bench.check(all(take.decision in (Decision.ADMIT, Decision.LATE) for take in takes),
                    "records refused after every bank came back")
    else:
        # without the scrubber the banks stay out until reset
        await bench.wait_crossings(OUT_LATENCY + 8 + (REBUILD_LIMIT + BANK_DEPTH) // PHASES)
        status = (await env.read(ADDRESS_STATUS)).read_data
        bench.check(status >> 4 & 0xF == 0xF, f"STATUS {status:#x}: a bank left quarantine without a reset")
        await env.drain(8000)
        await env.check_counters()
        bench.reset(4)
        await bench.wait_until(lambda: bench.in_reset, 4, "reset")
        await bench.wait_ready(4000)
        status = (await env.read(ADDRESS_STATUS)).read_data
        bench.check(status >> 4 & 0xF == 0, f"STATUS {status:#x} after reset")
        await bench.wait_crossings(2)
        takes = await flood_every_column(env, "after reset")
        bench.check(all(take.decision in (Decision.ADMIT, Decision.LATE) for take in takes),
                    "records refused after reset")
    await env.drain(8000)
    await env.finish()


# list codeword first read by release

RELEASE_LATENCY = 12
# a slow index walker cannot reach the slot in the few cycles between the deposit and the release
SLOW_SCRUB = 255


@cocotb.test()
async def release_list_double_error(dut):
    env = await started(dut, "release_list_double_error", 40000, latency=RELEASE_LATENCY, window=1,
                        scrub_interval=SLOW_SCRUB)
    bench = env.bench
    upsets = Upsets(env)
    cocotb.start_soon(env.poll_status(1))
    env.expect_unpredictable([ADDRESS_UNCORRECTABLE + 4 * UPSET_INDEX],
                             "the model counts a deposited list word as read any number of times")
    await bench.wait_crossings(2)

    # records of one crossing that no trigger covers, in every bank
    target = env.crossings_since_reset(bench.cycle) + 1
    await place_records(env, target)
    lists = bank_lists(env, target)
    bank = fullest_banks(lists, 1)[0]
    before = await read_counters(env, [ADDRESS_UNCORRECTABLE + 4 * UPSET_INDEX])

    # the crossing has closed, so admission never reads its slot again, and its release comes next
    closed = env.timeline.reached(target)
    await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle) >= closed and bench.phase == 1,
                           (RELEASE_LATENCY + 8) * PHASES, f"crossing {target % NUM_SLOTS} closed")
    bench.check(env.model.next_late <= target, f"crossing {target % NUM_SLOTS} released before the deposit")
    upsets.double_in_data(f"list{bank}", target % NUM_SLOTS, low=0)
    await wait_quarantined(env, 1 << bank, 4 * PHASES)
    release_cycle = env.model.released_seen.get(target)
    bench.check(release_cycle is not None, f"bank {bank} quarantined before the release of crossing "
                                           f"{target % NUM_SLOTS}")
    await bench.cycles(16)
    after = await read_counters(env, [ADDRESS_UNCORRECTABLE + 4 * UPSET_INDEX])
    found = after[ADDRESS_UNCORRECTABLE + 4 * UPSET_INDEX] - before[ADDRESS_UNCORRECTABLE + 4 * UPSET_INDEX]
    report(env, f"list word of bank {bank} broken in crossing {target % NUM_SLOTS}, released in cycle "
                f"{release_cycle}, bank quarantined, UNCORRECTABLE[8] counted {found}")
    bench.check(found == 1, f"UNCORRECTABLE[8] counted {found}, the release reads the slot once")

    # the block keeps working with the bank out, or rebuilds it with the scrubber
    background = Traffic(env, BACKGROUND)
    background.start()
    later = env.crossings_since_reset(bench.cycle) + 2
    await trigger_crossing(env, later, phase=3)
    if env.model.scrubber:
        await wait_restored(env, 1 << bank, RELEASE_LATENCY)
        _, cycle, window = env.restores[-1]
        report(env, f"bank {bank} back in service in cycle {cycle}, allowed {window[0]} to {window[1]}")
    else:
        await bench.wait_crossings(RELEASE_LATENCY + 8 + REBUILD_LIMIT // PHASES)
        bench.check(env.quarantined >> bank & 1, f"bank {bank} left quarantine without a scrubber")
    background.stop()
    await env.drain(8000)
    await env.finish()


# free-count difference at the audit

AUDIT_LATENCY = 400
LIST_COUNT_BITS = 10
# the pass in progress and the next one, each 512 steps in the cycles that the index leaves idle
AUDIT_REACH = 4 * NUM_SLOTS + 256


def miscorrecting_flips(code, value):
    """Two count bits and one check bit whose flip decodes as a single error in another check bit.

    The word then reads as corrected, with a count that differs from the stored one in those two bits.
    """
    original = code.decode(value)[1]
    for first in range(LIST_COUNT_BITS):
        for second in range(first + 1, LIST_COUNT_BITS):
            for third in range(code.data_width, code.width):
                status, data, _ = code.decode(value ^ 1 << first ^ 1 << second ^ 1 << third)
                if status == SINGLE and data != original and (data ^ original) >> LIST_COUNT_BITS == 0:
                    return (first, second, third), data
    return None, None


@cocotb.test()
async def audit_miscorrected_list_count(dut):
    env = await started(dut, "audit_miscorrected_list_count", 40000, latency=AUDIT_LATENCY, window=1,
                        scrub_interval=0)
    bench = env.bench
    cocotb.start_soon(env.poll_status(1))
    env.expect_unpredictable([ADDRESS_CORRECTED + 4 * UPSET_INDEX],
                             "every read of the miscorrected list word counts, walker passes included")
    await bench.wait_crossings(2)

    # records of one open crossing in every bank, and none sent after them
    target = env.crossings_since_reset(bench.cycle) + 1
    await place_records(env, target)
    lists = bank_lists(env, target)
    bank = fullest_banks(lists, 1)[0]
    memory = f"list{bank}"
    slot = target % NUM_SLOTS
    before = await read_counters(env, [ADDRESS_UNCORRECTABLE + 4 * UPSET_INDEX])
    deposits = []

    # three flips that the decoder takes for one, so the list count of the bank reads wrong
    def deposit():
        handle = memory_handle(env.dut, memory, slot)
        value = int(handle.value)
        bits, wrong = miscorrecting_flips(code_of(memory), value)
        if bits is None:
            bench.fail(f"no three-bit miscorrection for the list word {value:#x}")
        flip(handle, bits)
        env.upset(memory, slot, bits, UPSET_INDEX, miscorrected=True)
        deposits.append((bench.cycle, bits, code_of(memory).decode(value)[1] & 0x3FF, wrong & 0x3FF))

    bench.actions.append(deposit)
    await bench.cycles(1)
    await wait_quarantined(env, 1 << bank, AUDIT_REACH)
    cycle, bits, count, wrong = deposits[0]
    bench.check(target not in env.model.released_seen,
                f"crossing {slot} was released before bank {bank} was quarantined")
    after = await read_counters(env, [ADDRESS_UNCORRECTABLE + 4 * UPSET_INDEX, ADDRESS_CORRECTED + 4 * UPSET_INDEX])
    uncorrectable = after[ADDRESS_UNCORRECTABLE + 4 * UPSET_INDEX] - before[ADDRESS_UNCORRECTABLE + 4 * UPSET_INDEX]
    corrected = after[ADDRESS_CORRECTED + 4 * UPSET_INDEX]
    report(env, f"bits {bits} of the list word of bank {bank} in slot {slot} flipped in cycle {cycle}, count "
                f"{count} reads as {wrong}, bank quarantined by the audit, CORRECTED[8] {corrected}, "
                f"UNCORRECTABLE[8] counted {uncorrectable}")
    bench.check(corrected >= 1, "the miscorrected list word was never counted as corrected")
    bench.check(uncorrectable == 0, f"UNCORRECTABLE[8] counted {uncorrectable} for a word that decodes as single")

    # the bank comes back once the crossing is released and the sweep has run
    await wait_restored(env, 1 << bank, AUDIT_LATENCY)
    _, restored, window = env.restores[-1]
    report(env, f"bank {bank} back in service in cycle {restored}, allowed {window[0]} to {window[1]}")
    await env.drain(8000)
    await env.finish()


# free-list registers of a bank

FREE_LATENCY = 20
COUNTER_ADDRESSES = (ADDRESS_CORRECTED + 4 * UPSET_COUNTERS, ADDRESS_UNCORRECTABLE + 4 * UPSET_COUNTERS)
# entries taken off the free count by the undetected upset
FREE_COUNT_SHORTFALL = 8
# deposit this far into a pass, so that the audit at its end already sees it
PASS_MARGIN = 64
# from the pass count to the quarantine, for the last slot, the wait of four cycles, the check and release clears
AUDIT_SLACK = 2 * PHASES


async def free_list_start(dut, name):
    env = await started(dut, name, 40000, latency=FREE_LATENCY, window=1, scrub_interval=0)
    cocotb.start_soon(env.poll_status(1))
    background = Traffic(env, BACKGROUND)
    background.start()
    await env.bench.wait_crossings(4)
    return env, background


async def counter_changes(env, before):
    await env.bench.cycles(16)
    after = await read_counters(env, COUNTER_ADDRESSES)
    return [after[address] - before[address] for address in COUNTER_ADDRESSES]


async def trigger_while_out(env):
    later = env.crossings_since_reset(env.bench.cycle) + 2
    await trigger_crossing(env, later, phase=3)


async def back_in_service(env, mask):
    await wait_restored(env, mask, FREE_LATENCY)
    for bank, cycle, window in env.restores:
        report(env, f"bank {bank} back in service in cycle {cycle}, allowed {window[0]} to {window[1]}")


async def free_list_outcome(env, background, banks):
    """Triggers a crossing while the banks are out, then waits for their rebuild or checks that they stay out."""
    bench = env.bench
    mask = sum(1 << bank for bank in banks)
    await trigger_while_out(env)
    if env.model.scrubber:
        await back_in_service(env, mask)
    else:
        # without the scrubber the banks stay out until reset
        await bench.wait_crossings(FREE_LATENCY + 8 + REBUILD_LIMIT // PHASES)
        status = (await env.read(ADDRESS_STATUS)).read_data
        bench.check(status >> 4 & mask == mask, f"STATUS {status:#x}: a bank of {mask:#x} left quarantine")
        background.stop()
        await env.drain(8000)
        await env.check_counters()
        bench.reset(4)
        await bench.wait_until(lambda: bench.in_reset, 4, "reset")
        await bench.wait_ready(4000)
        status = (await env.read(ADDRESS_STATUS)).read_data
        bench.check(status >> 4 & 0xF == 0, f"STATUS {status:#x} after reset")
        report(env, f"banks {banks} out until the reset, STATUS {status:#x} once ready")
    background.stop()
    await env.drain(8000)
    await env.finish()


@cocotb.test()
async def free_list_register_double_error(dut):
    env, background = await free_list_start(dut, "free_list_register_double_error")
    bench = env.bench
    upsets = Upsets(env)
    banks = env.random.sample(range(NUM_BANKS), len(FREE_LIST_REGISTERS))

    # head, tail and count one after the other, each in its own bank and in its check bits only, so the data
    # stays right while the bank leaves service
    for register, bank in zip(FREE_LIST_REGISTERS, banks):
        before = await read_counters(env, COUNTER_ADDRESSES)
        upsets.double_in_check(f"{register}{bank}", 0)
        await bench.cycles(1)
        deposit_cycle = env.now()
        await wait_quarantined(env, 1 << bank, 4 * PHASES)
        first, last = env.model.quarantine_window[bank]
        corrected, uncorrectable = await counter_changes(env, before)
        report(env, f"double error in the free-list {register[5:]} register of bank {bank} by cycle "
                    f"{deposit_cycle}, quarantine seen between cycles {first} and {last}, CORRECTED[11] counted "
                    f"{corrected}, UNCORRECTABLE[11] counted {uncorrectable}")
        bench.check(uncorrectable == 1, f"UNCORRECTABLE[11] counted {uncorrectable}")
        bench.check(corrected == 0, f"CORRECTED[11] counted {corrected}")
    await free_list_outcome(env, background, banks)


@cocotb.test()
async def free_list_registers_same_cycle(dut):
    env, background = await free_list_start(dut, "free_list_registers_same_cycle")
    bench = env.bench
    upsets = Upsets(env)
    banks = env.random.sample(range(NUM_BANKS), len(FREE_LIST_REGISTERS))
    mask = sum(1 << bank for bank in banks)
    before = await read_counters(env, COUNTER_ADDRESSES)

    # three uncorrectable words found in one cycle are three words for UNCORRECTABLE[11]
    for register, bank in zip(FREE_LIST_REGISTERS, banks):
        upsets.double_in_check(f"{register}{bank}", 0)
    await bench.cycles(1)
    deposit_cycle = env.now()
    await wait_quarantined(env, mask, 4 * PHASES)
    corrected, uncorrectable = await counter_changes(env, before)
    report(env, f"double errors in the free-list head, tail and count registers of banks {banks} by cycle "
                f"{deposit_cycle}, CORRECTED[11] counted {corrected}, UNCORRECTABLE[11] counted {uncorrectable}")
    bench.check(uncorrectable == len(banks), f"UNCORRECTABLE[11] counted {uncorrectable}, expected {len(banks)}")
    bench.check(corrected == 0, f"CORRECTED[11] counted {corrected}")
    await free_list_outcome(env, background, banks)


# columns that the background keeps sending, so their usage words are written now and then
STATE_COLUMNS = range(8, 16)
STATE_SINGLE_BIT = 0
STATE_DOUBLE_LOW = 11
STATE_GAP = 4


@cocotb.test()
async def state_words_same_cycle(dut):
    env, background = await free_list_start(dut, "state_words_same_cycle")
    bench = env.bench
    upsets = Upsets(env)
    banks = env.random.sample(range(NUM_BANKS), 2)
    columns = env.random.sample(STATE_COLUMNS, 2)
    admission = [f"usage{columns[0]}", f"usage_twin{columns[1]}", "shared_twin"]

    # single errors in two free-list heads and three admission words, all found in one cycle
    singles = [f"free_head{bank}" for bank in banks] + admission
    before = await read_counters(env, COUNTER_ADDRESSES)
    for memory in singles:
        upsets.deposit(memory, 0, (STATE_SINGLE_BIT,))
    await bench.cycles(1)
    single_cycle = env.now()
    single_changes = await counter_changes(env, before)
    await bench.wait_crossings(STATE_GAP)

    # double errors in the same admission words and in the free-list head of one bank, which leaves service
    before = await read_counters(env, COUNTER_ADDRESSES)
    for memory in admission:
        upsets.double_in_data(memory, 0, low=STATE_DOUBLE_LOW)
    upsets.double_in_check(f"free_head{banks[0]}", 0)
    await bench.cycles(1)
    double_cycle = env.now()
    await wait_quarantined(env, 1 << banks[0], 4 * PHASES)
    double_changes = await counter_changes(env, before)

    report(env, f"single errors in {', '.join(singles)} by cycle {single_cycle}: CORRECTED[11] counted "
                f"{single_changes[0]}, UNCORRECTABLE[11] {single_changes[1]}; double errors in "
                f"{', '.join(admission)} and free_head{banks[0]} by cycle {double_cycle}: CORRECTED[11] counted "
                f"{double_changes[0]}, UNCORRECTABLE[11] {double_changes[1]}")
    bench.check(single_changes == [len(singles), 0],
                f"single errors counted {single_changes}, expected [{len(singles)}, 0]")
    bench.check(double_changes == [0, len(admission) + 1],
                f"double errors counted {double_changes}, expected [0, {len(admission) + 1}]")
    await free_list_outcome(env, background, banks[:1])


@cocotb.test()
async def audit_free_count_difference(dut):
    env, background = await free_list_start(dut, "audit_free_count_difference")
    bench = env.bench
    bank = env.random.randrange(NUM_BANKS)
    memory = f"free_count{bank}"
    code = code_of(memory)
    pass_ends = []
    env.passes.listeners.append(lambda cycle: pass_ends.append(env.now(cycle)))
    before = await read_counters(env, COUNTER_ADDRESSES)

    ends = len(pass_ends)
    await bench.wait_until(lambda: len(pass_ends) > ends, 2 * NUM_SLOTS * PHASES, "end of an index walker pass")
    await bench.cycles(PASS_MARGIN)
    deposits = []

    # a valid codeword of a smaller count, as a multi-bit upset can leave it, which no decoder sees
    def deposit():
        handle = memory_handle(env.dut, memory, 0)
        value = int(handle.value)
        status, count, _ = code.decode(value)
        if status != CLEAN:
            bench.fail(f"free count of bank {bank} holds {value:#x}, which does not decode clean")
        wrong = code.encode(count - FREE_COUNT_SHORTFALL)
        bits = tuple(bit for bit in range(code.width) if (value ^ wrong) >> bit & 1)
        handle.value = wrong
        env.upset(memory, 0, bits, UPSET_COUNTERS, undetected=True)
        deposits.append((env.now(), bits, count))

    bench.actions.append(deposit)
    await bench.cycles(1)
    cycle, bits, count = deposits[0]

    # a register read brings the model up to the deposit
    await env.read(ADDRESS_ID)
    due = env.model.quarantine_due(bank)
    bench.check(due is not None, "the model expects no quarantine for the free count")
    await wait_quarantined(env, 1 << bank, due - env.now() + 2 * PHASES)

    # the check at the end of the pass in progress finds it
    first, last = env.model.quarantine_window[bank]
    end = next((end for end in pass_ends if end > cycle), None)
    corrected, uncorrectable = await counter_changes(env, before)
    report(env, f"free count {count} of bank {bank} made {count - FREE_COUNT_SHORTFALL} by bits {bits} in cycle "
                f"{cycle}, pass ended in cycle {end}, quarantine seen between cycles {first} and {last}, "
                f"CORRECTED[11] counted {corrected}, UNCORRECTABLE[11] counted {uncorrectable}")
    bench.check(end is not None and first <= end + AUDIT_SLACK and last >= end,
                f"quarantine between cycles {first} and {last}, the pass ended in cycle {end}")
    bench.check(corrected == 0 and uncorrectable == 0, "an undetected upset moved CORRECTED[11] or UNCORRECTABLE[11]")
    await trigger_while_out(env)
    await back_in_service(env, 1 << bank)

    # the sweep set the free count again, so the next two audits find no difference
    ends = len(pass_ends)
    await bench.wait_until(lambda: len(pass_ends) >= ends + 2, 4 * NUM_SLOTS * PHASES, "two more passes")
    await bench.cycles(AUDIT_SLACK + PHASES)
    status = (await env.read(ADDRESS_STATUS)).read_data
    bench.check(not status >> (4 + bank) & 1, f"STATUS {status:#x}: bank {bank} quarantined again after its rebuild")
    background.stop()
    await env.drain(8000)
    await env.finish()
