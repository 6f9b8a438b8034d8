import cocotb

from model import Decision
from scenario import (
    ADDRESS_ID,
    ADDRESS_LATENCY,
    ADDRESS_SCRUB_INTERVAL,
    ADDRESS_STATUS,
    ADDRESS_UNCORRECTABLE,
    UPSET_INDEX,
    refused_address,
    report,
    started,
    trigger_crossing,
)
from traffic import Traffic, random_payload
from upsets import Upsets, flip, memory_handle, upset_source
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

    # reset a few hundred cycles into the relink sweep, with an access that completes in the first cycle after it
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
    bench.check(first_access.complete_cycle == bench.origin,
                f"STATUS read completed in cycle {first_access.complete_cycle}, reset ended in {bench.origin}")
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
