import cocotb

from env import Environment, variant_has_scrubber
from scenario import (
    ADDRESS_CORRECTED,
    ADDRESS_CREDIT_ERRORS,
    ADDRESS_LATENCY,
    ADDRESS_READBACK,
    ADDRESS_STATUS,
    ADDRESS_UNCORRECTABLE,
    ADDRESS_WINDOW,
    late_address,
    quota_address,
    refused_address,
    report,
    started,
)
from traffic import Traffic, TriggerTraffic, random_payload, uniform_rates
from upsets import UPSET_COUNTERS, Upsets, flip, memory_handle, width
from words import CHANNEL_EVENT, CHANNEL_SERVICE, NUM_SLOTS, OUTPUT_CREDITS, PHASES, SERVICE_READBACK

QUOTA_RESET = 4096
NUM_BANKS = 4
BANK_DEPTH = 1024
ADMISSION_PHASES = (7, 0, 1, 2, 3, 4)
STATUS_CREDIT_ERROR = 1 << 2


def at_cycle(env, cycle, action):
    """Runs ``action`` ahead of the drivers in ``cycle``, so that a pulse or a deposit lands in that cycle."""
    bench = env.bench
    if cycle <= bench.cycle:
        bench.fail(f"cycle {cycle} already passed")

    def hook():
        if bench.cycle == cycle - 1:
            bench.actions.append(action)
            bench.cycle_hooks.remove(hook)

    bench.cycle_hooks.append(hook)


async def write_at(env, address, data, cycle):
    """APB write that completes in ``cycle``, which the driver gives when it is idle one cycle before."""
    bench = env.bench
    if env.apb.busy():
        bench.fail("APB driver busy before a timed write")
    access = await env.apb.write(address, data, not_before=cycle - 1)
    bench.check(access.complete_cycle == cycle,
                f"write to {address:#05x} completed in cycle {access.complete_cycle}, wanted {cycle}")
    return access


async def until(env, cycle):
    bench = env.bench
    await bench.wait_until(lambda: bench.cycle >= cycle, cycle - bench.cycle + 8, f"cycle {cycle}")


async def settled_read(env, address):
    await env.bench.cycles(16)
    return (await env.read(address)).read_data


@cocotb.test()
async def config_write_in_phase_7(dut):
    env = await started(dut, "config_write_in_phase_7", 40000, latency=8, window=1)
    bench = env.bench
    await bench.wait_crossings(4)

    # window writes completing in each phase, one trigger in each of the next two crossings
    expected = {}
    window = 1
    for phase in range(PHASES):
        old = window
        window = old % 4 + 1
        crossing = env.crossings_since_reset(bench.cycle) + 2
        await write_at(env, ADDRESS_WINDOW, window, env.crossing_cycle(crossing, phase))
        next_tag = env.triggers.fire(phase=3, cycle=env.crossing_cycle(crossing + 1))
        later_tag = env.triggers.fire(phase=3, cycle=env.crossing_cycle(crossing + 2))
        expected[next_tag] = (phase, old if phase == PHASES - 1 else window)
        expected[later_tag] = (phase, window)
        await until(env, env.crossing_cycle(crossing + 4))
    await env.drain(4000)
    seen = {event.tag: event.header.window for event in env.events.events}
    for tag, (phase, wanted) in expected.items():
        bench.check(seen.get(tag) == wanted,
                    f"trigger {tag} after a window write in phase {phase}: window {seen.get(tag)}, expected {wanted}")

    # quota writes in phase 1, records taken in the same crossing and in its phase 7
    column = 6
    in_force = {}
    outcomes = []
    for quota in (0, QUOTA_RESET, 0, QUOTA_RESET):
        refused_before = await settled_read(env, refused_address(column))
        taken_before = env.columns.taken_count[column]
        crossing = env.crossings_since_reset(bench.cycle) + 2
        await write_at(env, quota_address(column), quota, env.crossing_cycle(crossing, 1))
        in_force[crossing + 1] = quota
        env.columns.send(column, random_payload(env.random), phase=2)
        await until(env, env.crossing_cycle(crossing, 4))
        env.columns.send(column, random_payload(env.random), phase=5)
        await until(env, env.crossing_cycle(crossing + 2))
        bench.check(env.columns.taken_count[column] == taken_before + 2, "records of the quota step not taken")

        # the quota in force at the decision, a take in phase 7 being decided in the next crossing
        wanted = 0
        for take in [take for take in env.takes if take.column == column][-2:]:
            decided = take.time.crossing + (1 if take.time.phase == PHASES - 1 else 0)
            quota_then = QUOTA_RESET
            for start in sorted(in_force):
                if start <= decided:
                    quota_then = in_force[start]
            wanted += quota_then == 0
            outcomes.append((take.time.phase, quota_then))
        refused = await settled_read(env, refused_address(column)) - refused_before
        bench.check(refused == wanted, f"REFUSED[{column}] rose by {refused} after the quota write of crossing "
                                       f"{crossing}, expected {wanted} for takes {outcomes[-2:]} (phase, quota)")
    bench.check(any(phase == PHASES - 1 for phase, _ in outcomes), "no record was taken in phase 7")
    report(env, f"window writes in phases 0 to 7 met their crossings, quota takes {outcomes} (phase, quota)")
    await env.finish()


@cocotb.test()
async def status_clear_meets_credit_error(dut):
    env = await started(dut, "status_clear_meets_credit_error", 30000, latency=8)
    bench = env.bench
    await bench.wait_crossings(4)

    # an event credit beyond 8 with no event word, and a clear of STATUS bit 2 around it
    results = []
    for offset in (-2, -1, 0, 1, 2, 12):
        if (await env.read(ADDRESS_STATUS)).read_data & STATUS_CREDIT_ERROR:
            await env.write(ADDRESS_STATUS, STATUS_CREDIT_ERROR)
        bench.check(not (await env.read(ADDRESS_STATUS)).read_data & STATUS_CREDIT_ERROR,
                    "STATUS bit 2 not cleared before the trial")
        bench.check(env.receiver.event.held == OUTPUT_CREDITS, "event credits not all returned before the trial")
        error_cycle = bench.cycle + 24
        at_cycle(env, error_cycle, lambda: env.receiver.force_pulse(CHANNEL_EVENT))
        await write_at(env, ADDRESS_STATUS, STATUS_CREDIT_ERROR, error_cycle + offset)
        status = await settled_read(env, ADDRESS_STATUS)
        kept = bool(status & STATUS_CREDIT_ERROR)
        results.append((offset, kept))
        if offset <= 0:
            bench.check(kept, f"STATUS bit 2 cleared by a write {offset} cycles from the credit error of cycle "
                              f"{error_cycle}")
        if offset >= 12:
            bench.check(not kept, f"STATUS bit 2 still set after a write {offset} cycles after the credit error")
    errors = await settled_read(env, ADDRESS_CREDIT_ERRORS)
    bench.check(errors == len(results), f"CREDIT_ERRORS = {errors}, expected {len(results)}")
    report(env, f"STATUS bit 2 after the clear, by write offset from the error: {results}")
    await env.finish()


@cocotb.test()
async def counter_cleared_while_counting(dut):
    env = await started(dut, "counter_cleared_while_counting", 30000, latency=8)
    bench = env.bench
    upsets = Upsets(env)
    counter = ADDRESS_CORRECTED + 4 * UPSET_COUNTERS
    await bench.wait_crossings(4)

    # single errors in distinct usage words land in one cycle, so the counter takes them in one step
    preload = ["usage0", "usage1", "usage_twin2"]
    batch = ["usage3", "usage_twin4", "usage5", "usage_twin6", "usage7"]
    results = []
    for offset in (-2, -1, 0, 1, 2, 3, 4):
        await env.write(counter, 0)
        for memory in preload:
            upsets.deposit(memory, 0, (offset % 13,))
        bench.check(await settled_read(env, counter) == len(preload), "preload of CORRECTED[11] not counted")

        found_cycle = bench.cycle + 24
        for memory in batch:
            at_cycle(env, found_cycle, lambda memory=memory, bit=(offset + 5) % 13: upsets._deposit(memory, 0, (bit,)))
        await write_at(env, counter, 0, found_cycle + offset)
        value = await settled_read(env, counter)
        results.append((offset, value))
        bench.check(value in (0, len(batch)),
                    f"CORRECTED[11] = {value} after a write {offset} cycles from {len(batch)} words found in "
                    f"cycle {found_cycle}, expected 0 or {len(batch)}")
        if offset <= -1:
            bench.check(value == len(batch), f"write {offset} cycles before the count left {value}")
        if offset >= 2:
            bench.check(value == 0, f"write {offset} cycles after the words were found left {value}")

    # cleared well after the last count, so the model knows the value again
    await env.write(counter, 0)
    bench.check(await settled_read(env, counter) == 0, "CORRECTED[11] not cleared")
    report(env, f"CORRECTED[11] after the write, by write offset from the cycle the words were found: {results}")
    await env.finish()


async def credit_trials(env, channel, produce, words):
    """Returns one credit at offsets from the first word of a request, with the counter at 8 before it.

    ``produce`` starts a request in the given cycle and returns the cycle of its first word, and the request
    sends ``words`` words on ``channel`` in all.
    """
    bench = env.bench
    link = env.receiver.channels[channel]
    bench.check(link.held == OUTPUT_CREDITS, f"{link.name} credits not all returned")
    link.withheld = True

    # word time on an idle link
    start = env.crossing_cycle(env.crossings_since_reset(bench.cycle) + 3, 2)
    delay = await produce(start) - start
    env.receiver.allow(channel, words)
    await bench.cycles(24)
    bench.check(link.held == OUTPUT_CREDITS and link.owed == 0, "calibration credits not returned")

    results = []
    for offset in (-2, -1, 0, 1, -2, 0):
        before = await settled_read(env, ADDRESS_CREDIT_ERRORS)
        start = env.crossing_cycle(env.crossings_since_reset(bench.cycle) + 3, 2)
        at_cycle(env, start + delay + offset, lambda: env.receiver.force_pulse(channel))
        word_cycle = await produce(start)
        bench.check(word_cycle == start + delay, f"{link.name} word in cycle {word_cycle}, expected {start + delay}")
        dropped = await settled_read(env, ADDRESS_CREDIT_ERRORS) - before

        # as many returns again on an idle link, of which exactly one is dropped when the first return was kept
        for pulse in range(words):
            at_cycle(env, bench.cycle + 8 + pulse, lambda: env.receiver.force_pulse(channel))
        probe = await settled_read(env, ADDRESS_CREDIT_ERRORS) - before - dropped

        # the forced returns stood in for those owed for the words
        link.owed = 0
        link.held = OUTPUT_CREDITS
        results.append((offset, "dropped" if dropped else "kept"))
        bench.check(dropped + probe == 1, f"return at offset {offset}: {dropped} dropped with the word and {probe} "
                                          f"on the idle link, expected one in all")
        if offset <= -2:
            bench.check(dropped == 1, f"return {-offset} cycles before the word was kept with the counter at 8")
        if offset >= 0:
            bench.check(dropped == 0, f"return {offset} cycles after the word was sent, cycle "
                                      f"{word_cycle + offset}, was dropped")
    link.withheld = False
    return delay, results


@cocotb.test()
async def credit_return_with_word(dut):
    env = await started(dut, "credit_return_with_word", 40000, latency=8, window=1)
    bench = env.bench
    await bench.wait_crossings(4)

    async def readback(cycle):
        words = len(env.service.words)
        await write_at(env, ADDRESS_READBACK, ADDRESS_WINDOW, cycle)
        await bench.wait_until(lambda: len(env.service.words) > words, 200, "readback word")
        return env.service.words[words][1]

    async def empty_event(cycle):
        words = len(env.receiver.event.word_cycles)
        env.triggers.fire(cycle=cycle)
        await bench.wait_until(lambda: len(env.receiver.event.word_cycles) >= words + 2, 400, "event words")
        return env.receiver.event.word_cycles[words]

    # a readback reply, then the header and summary of an event with no records
    service_delay, service = await credit_trials(env, CHANNEL_SERVICE, readback, 1)
    event_delay, event = await credit_trials(env, CHANNEL_EVENT, empty_event, 2)
    report(env, f"credit return by offset from the word: service {service} (reply {service_delay} cycles after "
                f"the write), event {event} (header {event_delay} cycles after the trigger)")
    await env.finish()


@cocotb.test()
async def readback_queue_full_value(dut):
    env = await started(dut, "readback_queue_full_value", 30000, latency=8)
    bench = env.bench
    service = env.receiver.service
    column = 3
    await bench.wait_crossings(4)
    service.withheld = True

    # readbacks of LATE[3] until one finds the reply queue full
    requests = []
    stalled = None
    for _ in range(OUTPUT_CREDITS + 8):
        access = env.apb.submit(True, ADDRESS_READBACK, late_address(column))
        requests.append(access)
        await bench.wait_until(lambda: access.complete_cycle is not None or access.wait_cycles >= 24, 64,
                               "readback completed or held")
        if access.complete_cycle is None:
            stalled = access
            break
    bench.check(stalled is not None, f"{len(requests)} readbacks and PREADY never held")

    # late records counted while the request waits
    closed = (bench.write_pointer - 20) % NUM_SLOTS
    late = 3
    for _ in range(late):
        env.columns.send(column, random_payload(env.random), stamp=closed)
    await bench.wait_until(lambda: env.columns.taken_count[column] == late, 200, "late records taken")
    await bench.cycles(24)
    bench.check(stalled.complete_cycle is None, "the held readback completed with no reply sent")

    # one reply leaves, which lets the held request complete
    env.receiver.allow(CHANNEL_SERVICE, 1)
    await bench.wait_until(lambda: stalled.complete_cycle is not None, 200, "held readback completed")
    service.withheld = False
    await env.drain(4000)
    replies = [word.data for word, _ in env.service.words if word.kind == SERVICE_READBACK]
    bench.check(len(replies) == len(requests), f"{len(replies)} replies for {len(requests)} requests")
    wanted = [0] * (len(requests) - 1) + [late]
    bench.check(replies == wanted, f"readback values {replies}, expected {wanted}")
    report(env, f"{len(requests) - 1} readbacks completed before the queue was full, the held one waited "
                f"{stalled.wait_cycles} cycles and carried LATE[{column}] = {replies[-1]}")
    await env.finish()


@cocotb.test()
async def faults_in_relink_sweep(dut):
    env = Environment(dut, "faults_in_relink_sweep", 60000)
    bench = env.bench
    await env.start(wait_ready=False)
    await bench.wait_until(lambda: bench.origin is not None and not bench.in_reset, 64, "reset released")

    # double errors in the last entries of every bank and in two free-list registers, all ahead of the sweep
    words = []
    for bank in range(NUM_BANKS):
        words += [(f"link{bank}", BANK_DEPTH - 1, (0, 1)), (f"data{bank}", BANK_DEPTH - 1, (0, 1)),
                  (f"link{bank}", BANK_DEPTH - 2, (3, 9))]
    registers = [("free_head0", None), ("free_count2", None)]
    for name, _ in registers:
        size = width(memory_handle(dut, name, 0))
        words.append((name, 0, (size - 1, size - 2)))

    def deposit():
        bench.check(not bench.ready, "ready already high at the deposit")
        for memory, index, bits in words:
            flip(memory_handle(dut, memory, index), bits)
            env.post(bench.cycle, lambda time, memory=memory, index=index, bits=bits:
                     env.model.upset(time, memory, index, bits, swept=True))

    bench.actions.append(deposit)
    await env.write(ADDRESS_LATENCY, 8)
    await env.write(ADDRESS_WINDOW, 2)
    await bench.wait_ready()
    cocotb.start_soon(env.poll_status(4))

    # enough records that every bank pops all 1,024 entries, and so reads the link words that were hit
    traffic = Traffic(env, uniform_rates(5.0))
    triggers = TriggerTraffic(env, 1 / 8)
    traffic.start()
    triggers.start()
    wanted = NUM_BANKS * BANK_DEPTH + 256
    await bench.wait_until(lambda: sum(env.columns.taken_count) >= wanted, 1200 * PHASES, f"{wanted} records taken")
    traffic.stop()
    triggers.stop()
    await env.drain(8000)

    refused = sum([(await env.read(refused_address(column))).read_data for column in range(16)])
    found = {}
    for source in list(range(2 * NUM_BANKS)) + [UPSET_COUNTERS]:
        found[source] = (await env.read(ADDRESS_UNCORRECTABLE + 4 * source)).read_data
    status = (await env.read(ADDRESS_STATUS)).read_data
    report(env, f"{sum(env.columns.taken_count)} records taken, {refused} refused, {len(env.events.events)} events, "
                f"UNCORRECTABLE {found}, ever quarantined {env.ever_quarantined:#x}, STATUS {status:#x}, "
                f"scrubber {variant_has_scrubber()}")
    bench.check(env.ever_quarantined == 0, f"banks {env.ever_quarantined:#x} quarantined after faults in the sweep")
    bench.check(all(found[source] == 0 for source in range(2 * NUM_BANKS)),
                f"bank words hit in the sweep counted uncorrectable: {found}")
    bench.check(found[UPSET_COUNTERS] == len(registers),
                f"UNCORRECTABLE[11] = {found[UPSET_COUNTERS]}, expected {len(registers)}, one per register")
    bench.check(refused == 0, f"{refused} records refused")
    await env.finish()


@cocotb.test()
async def last_bank_leaves_while_record_waits(dut):
    env = await started(dut, "last_bank_leaves_while_record_waits", 40000, latency=100, window=1)
    bench = env.bench
    upsets = Upsets(env)
    cocotb.start_soon(env.poll_status(1))
    await bench.wait_crossings(4)

    # three banks out by double errors in the check bits of their free-list heads
    last = NUM_BANKS - 1
    for bank in range(last):
        upsets.double_in_check(f"free_head{bank}", 0)
        await bench.cycles(8)
    await bench.wait_until(lambda: env.quarantined == (1 << last) - 1, 64, "three banks out of service")

    # every column sends in every crossing, faster than the last bank refills its prefetch
    takes = []
    env.columns.take_listeners.append(lambda sent: takes.append(sent.take_cycle))
    traffic = Traffic(env, [0.0] * 16)
    for column in range(16):
        traffic.every_crossing(column, 1)
    traffic.start()
    await bench.wait_crossings(2)

    # the last bank goes out once a record has waited through an admission phase
    deposit = {}

    def watch():
        cycle = bench.cycle
        waited = bench.phase_of(cycle - 1) in ADMISSION_PHASES and (not takes or takes[-1] < cycle - 1)
        if "cycle" not in deposit and waited and env.columns.outstanding():
            deposit["cycle"] = cycle + 1
            upsets.double_in_check(f"free_head{last}", 0)
            bench.cycle_hooks.remove(watch)

    bench.cycle_hooks.append(watch)
    await bench.wait_until(lambda: "cycle" in deposit, 16 * PHASES, "a record waiting")
    traffic.stop()
    await bench.wait_until(env.columns.idle, 64 * PHASES, "records taken")
    await bench.cycles(16)

    # out of service by the cycle after the register is read, and the waiting record taken at the next admission phase
    out_by = deposit["cycle"] + 2
    first_phase = next(cycle for cycle in range(out_by, out_by + PHASES) if bench.phase_of(cycle) in ADMISSION_PHASES)
    after = [cycle for cycle in takes if cycle >= deposit["cycle"]]
    refused = 0
    for column in range(16):
        refused += (await env.read(refused_address(column))).read_data
    report(env, f"last bank out by a deposit in cycle {deposit['cycle']} (phase {bench.phase_of(deposit['cycle'])}), "
                f"next takes in cycles {after[:4]}, {len(after)} taken after it, {refused} refused in all")
    bench.check(env.quarantined == (1 << NUM_BANKS) - 1, f"STATUS banks {env.quarantined:#x}, expected all out")
    bench.check(after and after[0] <= first_phase,
                f"first take after the last bank left service in cycle {after[:1]}, expected by {first_phase}")

    # with no bank in service nothing waits, so every admission phase takes a record until the backlog is gone
    missed = [cycle for cycle in range(first_phase, after[-1] + 1)
              if bench.phase_of(cycle) in ADMISSION_PHASES and cycle not in after]
    bench.check(not missed, f"no take in admission-phase cycles {missed[:4]} with no bank in service")
    bench.check(refused >= len([cycle for cycle in after if cycle > first_phase]),
                f"{refused} records refused, fewer than the {len(after)} taken with no bank in service")
    await env.drain(8000)
    await env.finish()
