import cocotb

from scenario import (
    ADDRESS_ID,
    ADDRESS_LATENCY,
    ADDRESS_PROTOCOL_ERRORS,
    ADDRESS_QUOTA,
    ADDRESS_READBACK,
    ADDRESS_REPORT,
    ADDRESS_SCRUB_INTERVAL,
    ADDRESS_STATUS,
    ADDRESS_THRESHOLD,
    ADDRESS_UNCORRECTABLE,
    ADDRESS_WINDOW,
    ID_VALUE,
    report,
    started,
)
from traffic import random_payload
from upsets import UPSET_COUNTERS, Upsets
from words import CHANNEL_SERVICE, NUM_COLUMNS, OUTPUT_CREDITS, SERVICE_READBACK

ADDRESS_COUNTER_UPSETS = ADDRESS_UNCORRECTABLE + 4 * UPSET_COUNTERS
LATENCY_RESET = 100
WINDOW_RESET = 1
UNMAPPED = (0x008, 0x012)
STATUS_PROTOCOL_ERROR = 1 << 1
ERROR = "PSLVERR"
# a word found uncorrectable in cycle e is in UNCORRECTABLE[11] from cycle e+2, so it counts in cycle e+1
COUNT_DELAY = 2


def read(address):
    return (False, address, 0)


def write(address, data):
    return (True, address, data)


def at_end_of(env, cycle, action):
    bench = env.bench
    if cycle <= bench.cycle:
        bench.fail(f"cycle {cycle} already passed")

    def hook():
        if bench.cycle == cycle:
            action()
            bench.cycle_hooks.remove(hook)

    bench.cycle_hooks.append(hook)


# the deposit is queued at the end of the cycle before, so it lands ahead of the drivers
def counter_upset(env, upsets, column, cycle):
    """Double error in the check bits of one usage word, found uncorrectable in ``cycle``."""
    at_end_of(env, cycle - 1, lambda: upsets.double_in_check(f"usage{column}", 0))


def counted(found, cycle):
    """UNCORRECTABLE[11] read in ``cycle`` after a clear, with words found in the cycles ``found``."""
    return sum(1 for when in found if when + COUNT_DELAY <= cycle)


def schedule(start, steps):
    """Setup, first access and completion cycles of back-to-back accesses that never wait beyond the rule.

    A read completes one cycle after its first access cycle, and a write in its first access cycle.
    """
    cycles = []
    setup = start
    for is_write, _, _ in steps:
        access = setup + 1
        complete = access if is_write else access + 1
        cycles.append((setup, access, complete))
        setup = complete + 1
    return cycles


def back_to_back(env, steps, start=None):
    """Queues ``steps`` so that each access is set up in the cycle after the previous one completes."""
    bench = env.bench
    bench.check(not env.apb.busy(), "APB driver busy before a batch")
    start = bench.cycle + 1 if start is None else start
    accesses = [env.apb.submit(is_write, address, data, not_before=start) for is_write, address, data in steps]
    return start, accesses


async def finished(env, accesses):
    for access in accesses:
        await access.done.wait()
    await env.bench.cycles(2)


def check_schedule(env, start, steps, accesses):
    for (setup, access_cycle, complete), access in zip(schedule(start, steps), accesses):
        what = f"{'write' if access.write else 'read'} of {access.address:#05x}"
        seen = (access.start_cycle, access.access_cycle, access.complete_cycle)
        wanted = (setup, access_cycle, complete)
        env.bench.check(seen == wanted, f"{what} set up, first accessed and completed in cycles {seen}, "
                                        f"expected {wanted}")


def check_read(env, access, value, error=False):
    bench = env.bench
    if error:
        bench.check(access.error, f"read of {access.address:#05x} without PSLVERR")
        return
    bench.check(not access.error, f"read of {access.address:#05x} with PSLVERR")
    bench.check(access.read_data == value, f"read of {access.address:#05x} gave {access.read_data:#x}, "
                                           f"expected {value:#x}")


def check_write(env, access, error=False):
    env.bench.check(access.error == error, f"write of {access.address:#05x} with PSLVERR {int(access.error)}, "
                                           f"expected {int(error)}")


def readback_replies(env):
    return [(word.address, word.data) for word, _ in env.service.words if word.kind == SERVICE_READBACK]


@cocotb.test()
async def reads_back_to_back(dut):
    env = await started(dut, "reads_back_to_back", 20000)
    bench = env.bench
    written = {
        ADDRESS_LATENCY: 37,
        ADDRESS_WINDOW: 3,
        ADDRESS_THRESHOLD: 6,
        ADDRESS_SCRUB_INTERVAL: 17,
        ADDRESS_QUOTA + 4 * 2: 1000,
        ADDRESS_QUOTA + 4 * 3: 0,
    }
    for address, value in written.items():
        await env.write(address, value)
    await bench.wait_crossings(2)

    # every readable kind of register, with errors between them
    expected = [(ADDRESS_ID, ID_VALUE)] + list(written.items())
    expected += [(ADDRESS_STATUS, 1), (UNMAPPED[0], ERROR), (ADDRESS_READBACK, 0), (ADDRESS_REPORT, 0),
                 (UNMAPPED[1], ERROR), (ADDRESS_ID, ID_VALUE), (ADDRESS_LATENCY, 37)]
    steps = [read(address) for address, _ in expected]
    start, accesses = back_to_back(env, steps)
    await finished(env, accesses)
    check_schedule(env, start, steps, accesses)
    for access, (_, value) in zip(accesses, expected):
        check_read(env, access, value, error=value == ERROR)
    report(env, f"{len(steps)} reads back to back from cycle {start}, each completing one cycle after its first "
                f"access cycle")
    await env.finish()


@cocotb.test()
async def counter_counts_in_first_access_cycle(dut):
    env = await started(dut, "counter_counts_in_first_access_cycle", 20000)
    bench = env.bench
    upsets = Upsets(env)
    await env.write(ADDRESS_COUNTER_UPSETS, 0)
    await bench.wait_crossings(2)

    # four reads of UNCORRECTABLE[11], a count in the first access cycle of the second and in the cycle the
    # third completes, so each is seen only by the read after it
    steps = [read(ADDRESS_COUNTER_UPSETS)] * 4
    start = bench.cycle + 3
    cycles = schedule(start, steps)
    found = [cycles[1][1] - 1, cycles[2][2] - 1]
    for column, cycle in enumerate(found):
        counter_upset(env, upsets, column, cycle)
    _, accesses = back_to_back(env, steps, start)
    await finished(env, accesses)
    check_schedule(env, start, steps, accesses)
    for access in accesses:
        check_read(env, access, counted(found, access.access_cycle))

    # the same with a count in every cycle of the reads
    await bench.cycles(16)
    await env.write(ADDRESS_COUNTER_UPSETS, 0)
    await bench.cycles(16)
    steps = [read(ADDRESS_COUNTER_UPSETS)] * 3
    start = bench.cycle + 3
    cycles = schedule(start, steps)
    found = list(range(start - 1, cycles[-1][2]))
    for cycle in found:
        counter_upset(env, upsets, cycle % NUM_COLUMNS, cycle)
    _, accesses = back_to_back(env, steps, start)
    await finished(env, accesses)
    check_schedule(env, start, steps, accesses)
    for access in accesses:
        check_read(env, access, counted(found, access.access_cycle))
    report(env, f"UNCORRECTABLE[11] read as {[access.read_data for access in accesses]} with a word found in "
                f"every cycle from {found[0]}")
    await env.finish()


@cocotb.test()
async def read_write_adjacent(dut):
    env = await started(dut, "read_write_adjacent", 20000, latency=20)
    bench = env.bench

    # a few records without a credit give an exact PROTOCOL_ERRORS and STATUS bit 1
    errors = 5
    for column in range(errors):
        env.columns.send_without_credit(column, random_payload(env.random))
    await bench.wait_until(lambda: sum(env.columns.violations) == errors, 200, "records sent without a credit")
    await bench.cycles(40)

    expected = [
        (read(ADDRESS_STATUS), 1 | STATUS_PROTOCOL_ERROR),
        (write(ADDRESS_STATUS, STATUS_PROTOCOL_ERROR), None),
        (read(ADDRESS_STATUS), 1),
        (read(ADDRESS_PROTOCOL_ERRORS), errors),
        (write(ADDRESS_PROTOCOL_ERRORS, 0), None),
        (read(ADDRESS_PROTOCOL_ERRORS), 0),
        (read(ADDRESS_LATENCY), 20),
        (write(ADDRESS_LATENCY, 30), None),
        (read(ADDRESS_LATENCY), 30),
        (write(ADDRESS_WINDOW, 4), None),
        (read(ADDRESS_WINDOW), 4),
        (write(ADDRESS_WINDOW, 5), ERROR),
        (read(ADDRESS_WINDOW), 4),
        (read(ADDRESS_ID), ID_VALUE),
        (write(ADDRESS_ID, 0), ERROR),
        (read(ADDRESS_ID), ID_VALUE),
    ]
    steps = [step for step, _ in expected]
    start, accesses = back_to_back(env, steps)
    await finished(env, accesses)
    check_schedule(env, start, steps, accesses)
    for access, (_, value) in zip(accesses, expected):
        if access.write:
            check_write(env, access, error=value == ERROR)
        else:
            check_read(env, access, value)
    report(env, f"{len(steps)} reads and writes back to back from cycle {start}")
    await env.finish()


def reset_at(env, cycle, length):
    at_end_of(env, cycle - 1, lambda: env.bench.reset(length))


def watch_pready(env, cycles):
    seen = {}

    def hook():
        if env.bench.cycle in cycles:
            seen[env.bench.cycle] = int(env.dut.pready.value)
        if env.bench.cycle >= max(cycles):
            env.bench.cycle_hooks.remove(hook)

    env.bench.cycle_hooks.append(hook)
    return seen


async def accesses_after_reset(env, start, length):
    """Accesses from the first cycle after a reset of ``length`` cycles from ``start``, set up in its last cycle."""
    bench = env.bench
    expected = [
        (read(ADDRESS_LATENCY), LATENCY_RESET),
        (read(ADDRESS_STATUS), 0),
        (read(ADDRESS_WINDOW), WINDOW_RESET),
        (write(ADDRESS_WINDOW, 2), None),
        (read(ADDRESS_WINDOW), 2),
        (read(ADDRESS_ID), ID_VALUE),
    ]
    steps = [step for step, _ in expected]
    origin = start + length
    accesses = [env.apb.submit(is_write, address, data, not_before=origin - 1) for is_write, address, data in steps]
    await finished(env, accesses)
    bench.check(bench.origin == origin, f"reset ended in cycle {bench.origin}, expected {origin}")
    check_schedule(env, origin - 1, steps, accesses)
    for access, (_, value) in zip(accesses, expected):
        if access.write:
            check_write(env, access)
        else:
            check_read(env, access, value)
    await bench.wait_ready()


@cocotb.test()
async def read_first_cycle_after_reset(dut):
    env = await started(dut, "read_first_cycle_after_reset", 40000)
    bench = env.bench
    for length in (1, 4):
        await env.write(ADDRESS_LATENCY, 37)
        await env.write(ADDRESS_WINDOW, 3)
        await bench.cycles(8)

        # the reads are set up in the last reset cycle
        start = bench.cycle + 3
        reset_at(env, start, length)
        seen = watch_pready(env, set(range(start, start + length)))
        await accesses_after_reset(env, start, length)
        bench.check(set(seen.values()) == {0}, f"PREADY in the reset cycles {seen}")
        report(env, f"{length}-cycle reset, accesses from the first cycle after it")
    await env.finish()


@cocotb.test()
async def reset_in_read_wait_cycle(dut):
    env = await started(dut, "reset_in_read_wait_cycle", 40000)
    bench = env.bench
    for length in (1, 3):
        await env.write(ADDRESS_LATENCY, 37)
        await bench.cycles(8)

        # the reset starts in the cycle after the first access cycle
        setup = bench.cycle + 3
        cut = env.apb.submit(False, ADDRESS_LATENCY, not_before=setup)
        start = setup + 2
        reset_at(env, start, length)
        seen = watch_pready(env, set(range(start, start + length)))
        await accesses_after_reset(env, start, length)
        bench.check(cut.start_cycle == setup and cut.access_cycle == setup + 1,
                    f"read cut by reset set up in cycle {cut.start_cycle}, first accessed in {cut.access_cycle}")
        bench.check(cut.complete_cycle is None, f"read whose wait cycle was a reset cycle completed in cycle "
                                                f"{cut.complete_cycle}")
        bench.check(set(seen.values()) == {0}, f"PREADY in the reset cycles {seen}")
        report(env, f"{length}-cycle reset in the wait cycle of a read, accesses from the first cycle after it")
    await env.finish()


@cocotb.test()
async def readback_next_to_reads(dut):
    env = await started(dut, "readback_next_to_reads", 30000, latency=20)
    bench = env.bench
    upsets = Upsets(env)
    await env.write(ADDRESS_COUNTER_UPSETS, 0)
    await bench.wait_crossings(2)

    # counts in the first access cycle of a read and in the cycle a READBACK write completes
    steps = [
        read(ADDRESS_COUNTER_UPSETS),
        write(ADDRESS_READBACK, ADDRESS_COUNTER_UPSETS),
        read(ADDRESS_COUNTER_UPSETS),
        write(ADDRESS_READBACK, ADDRESS_LATENCY),
        read(ADDRESS_LATENCY),
    ]
    start = bench.cycle + 3
    cycles = schedule(start, steps)
    found = [cycles[0][1] - 1, cycles[1][2] - 1]
    for column, cycle in enumerate(found):
        counter_upset(env, upsets, column, cycle)
    _, accesses = back_to_back(env, steps, start)
    await finished(env, accesses)
    check_schedule(env, start, steps, accesses)
    check_read(env, accesses[0], 0)
    check_read(env, accesses[2], counted(found, accesses[2].access_cycle))
    check_read(env, accesses[4], 20)
    await bench.wait_until(lambda: len(readback_replies(env)) >= 2, 200, "readback replies")
    wanted = [(ADDRESS_COUNTER_UPSETS, counted(found, accesses[1].complete_cycle)), (ADDRESS_LATENCY, 20)]
    bench.check(readback_replies(env) == wanted, f"readback replies {readback_replies(env)}, expected {wanted}")

    # READBACK writes until one waits for room, a count while it waits, then a read right after it
    env.receiver.withhold(CHANNEL_SERVICE)
    held = None
    for _ in range(OUTPUT_CREDITS + 8):
        access = env.apb.submit(True, ADDRESS_READBACK, ADDRESS_COUNTER_UPSETS)
        await bench.wait_until(lambda: access.complete_cycle is not None or access.wait_cycles >= 24, 64,
                               "readback completed or held")
        if access.complete_cycle is None:
            held = access
            break
    bench.check(held is not None, "PREADY never held for a READBACK write")
    behind = env.apb.submit(False, ADDRESS_COUNTER_UPSETS)
    counter_upset(env, upsets, 2, bench.cycle + 4)
    await bench.cycles(16)
    bench.check(held.complete_cycle is None, "the held READBACK write completed with no reply sent")
    env.receiver.allow(CHANNEL_SERVICE, 1)
    await behind.done.wait()
    bench.check(behind.start_cycle == held.complete_cycle + 1 and behind.complete_cycle == held.complete_cycle + 3,
                f"read set up in cycle {behind.start_cycle} and completed in {behind.complete_cycle}, the held "
                f"write completed in {held.complete_cycle}")
    check_read(env, behind, len(found) + 1)
    env.receiver.withhold(CHANNEL_SERVICE, False)
    await env.drain(4000)
    replies = readback_replies(env)
    queued = len(replies) - len(wanted) - 1
    wanted += [(ADDRESS_COUNTER_UPSETS, len(found))] * queued + [(ADDRESS_COUNTER_UPSETS, len(found) + 1)]
    bench.check(replies == wanted, f"readback replies {replies}, expected {wanted}")
    report(env, f"{queued} READBACK writes completed before one waited, which waited {held.wait_cycles} cycles")
    await env.finish()
