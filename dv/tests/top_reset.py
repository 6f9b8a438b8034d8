import cocotb

from env import Environment
from scenario import (
    ADDRESS_CREDIT_ERRORS,
    ADDRESS_ID,
    ADDRESS_LATENCY,
    ADDRESS_PROTOCOL_ERRORS,
    ADDRESS_STATUS,
    ADDRESS_TRIGGERS_ACCEPTED,
    ADDRESS_TRIGGERS_LOST,
    ID_VALUE,
    report,
    started,
    trigger_crossing,
)
from traffic import Traffic, TriggerTraffic, random_payload, uniform_rates
from words import CHANNEL_EVENT, CHANNEL_SERVICE, NUM_COLUMNS, PHASES


def touch_every_port(env, column, credits):
    env.columns.send_without_credit(column, random_payload(env.random), first=True)
    env.triggers.fire(cycle=env.bench.cycle)
    env.apb.submit(False, ADDRESS_ID, not_before=env.bench.cycle)
    env.apb.submit(True, ADDRESS_LATENCY, 6, not_before=env.bench.cycle)
    if credits:
        env.receiver.force_pulse(CHANNEL_EVENT)
        env.receiver.force_pulse(CHANNEL_SERVICE)


@cocotb.test()
async def reset_mid_traffic(dut):
    env = await started(dut, "reset_mid_traffic", 40000, latency=6, window=2)
    bench = env.bench
    traffic = Traffic(env, uniform_rates(5.0))
    triggers = TriggerTraffic(env, 0.5)
    env.receiver.event.drain = lambda cycle: cycle % 3 == 0
    traffic.start()
    triggers.start()
    await bench.wait_crossings(40)

    # reset with records in the column fifos and words in the receiver
    for round_index, phase in enumerate((3, 6)):
        # counts since the previous reset, within the model's ranges while traffic runs
        await env.check_counters(exact=False)
        await bench.wait_phase(phase)
        backlog = env.columns.outstanding()
        buffered = len(env.receiver.event.buffer)
        bench.reset(3 + round_index)
        await bench.wait_until(lambda: bench.in_reset and bench.reset_remaining == 0, 20, "last reset cycle")

        # first cycle after reset, ready still low
        touch_every_port(env, 2, credits=True)
        await bench.cycles(1)
        await bench.wait_ready(4000)

        # first cycle after ready rises, the receiver's first grants go out in it
        touch_every_port(env, 4, credits=False)
        report(env, f"reset {round_index} with {backlog} records in flight and {buffered} words buffered")
        await bench.wait_crossings(40)

    traffic.stop()
    triggers.stop()
    await env.drain(6000)
    id_reads = [access.read_data for access in env.apb.completed if access.address == ADDRESS_ID and not access.write]
    bench.check(all(value == ID_VALUE for value in id_reads), f"ID reads {id_reads}")
    errors = (await env.read(ADDRESS_PROTOCOL_ERRORS)).read_data
    bench.check(errors >= 1, "record sent without a credit after ready rose was not counted")
    await env.finish()


RISE_LEAD = 3
RISE_COLUMN = 5


@cocotb.test()
async def ports_at_ready_rise(dut):
    env = Environment(dut, "ports_at_ready_rise", 20000)
    bench = env.bench
    await env.start()
    rise = bench.ready_rise - bench.origin
    await bench.wait_crossings(2)

    # the sweep after reset takes the same time after every reset, so the second rise can be aimed at
    bench.reset(4)
    await bench.wait_until(lambda: bench.in_reset, 4, "reset")
    await bench.wait_until(lambda: not bench.in_reset, 16, "reset released")
    predicted = bench.origin + rise
    await env.write(ADDRESS_LATENCY, 8)
    first = predicted - RISE_LEAD
    await bench.wait_until(lambda: bench.cycle >= first, rise, "cycles before the rise")

    # every port busy from a few cycles before the rise up to the first cycle with ready high
    for offset in range(RISE_LEAD + 1):
        env.columns.send_without_credit(RISE_COLUMN, random_payload(env.random))
        env.triggers.fire(cycle=first + offset)
        env.receiver.force_pulse(CHANNEL_EVENT)
        env.receiver.force_pulse(CHANNEL_SERVICE)
    # a read waits in its first access cycle, so a write of the same latency is the transfer that completes at the rise
    latency = env.apb.submit(True, ADDRESS_LATENCY, 8, not_before=predicted - 1)
    status = env.apb.submit(False, ADDRESS_STATUS, not_before=predicted)
    await bench.wait_until(lambda: status.complete_cycle is not None, 2 * RISE_LEAD + 12, "STATUS read")
    bench.check(bench.ready_rise == predicted, f"ready rose in cycle {bench.ready_rise}, expected {predicted}")
    bench.check(latency.complete_cycle == predicted,
                f"LATENCY write completed in cycle {latency.complete_cycle}, ready rose in {predicted}")
    at_rise = [fired for fired in env.triggers.fired if fired.cycle == predicted]
    bench.check(len(at_rise) == 1, f"{len(at_rise)} triggers in the first cycle with ready high")
    rise_tag = at_rise[0].tag

    # records with credits once the grants are out, then a trigger that covers them
    await bench.wait_crossings(1)
    target = env.crossings_since_reset(bench.cycle)
    for _ in range(4):
        env.columns.send(RISE_COLUMN, random_payload(env.random), stamp=target)
    await bench.wait_until(env.columns.idle, 8 * PHASES, "records taken")
    await trigger_crossing(env, target, phase=2)
    await env.drain(4000)

    errors = (await env.read(ADDRESS_PROTOCOL_ERRORS)).read_data
    accepted = (await env.read(ADDRESS_TRIGGERS_ACCEPTED)).read_data
    lost = (await env.read(ADDRESS_TRIGGERS_LOST)).read_data
    credit_errors = (await env.read(ADDRESS_CREDIT_ERRORS)).read_data
    status_bits = (await env.read(ADDRESS_STATUS)).read_data
    tags = [event.tag for event in env.events.events]
    report(env, f"ready rose {rise} cycles after reset both times, STATUS {status.read_data:#x} after the write at "
                f"the rise, protocol errors {errors}, triggers accepted {accepted} lost {lost}, credit errors "
                f"{credit_errors}, event tags {tags}")
    bench.check(errors == RISE_LEAD + 1, f"PROTOCOL_ERRORS {errors}, {RISE_LEAD + 1} records sent without a credit")
    bench.check(status_bits >> 1 & 1, f"STATUS {status_bits:#x} without the protocol error bit")
    bench.check(rise_tag in tags, f"no event for the trigger of tag {rise_tag} in the first cycle with ready high")
    bench.check(lost >= RISE_LEAD, f"TRIGGERS_LOST {lost}, {RISE_LEAD} triggers came while ready was low")
    bench.check(credit_errors >= 1, "the excess service credit returned in the first cycle with ready high "
                                    "was not counted")
    await env.finish()


EVERY_PORT_LATENCY = 8
EVERY_PORT_RESET = 4


# every column sends without a credit, a trigger fires and both credit inputs pulse in the given cycle
def every_port(env, cycle):
    for column in range(NUM_COLUMNS):
        env.columns.send_without_credit(column, random_payload(env.random), first=True)
    env.triggers.fire(cycle=cycle)
    env.receiver.force_pulse(CHANNEL_EVENT)
    env.receiver.force_pulse(CHANNEL_SERVICE)


def at_end_of(bench, predicate, action):
    def hook():
        if predicate():
            bench.cycle_hooks.remove(hook)
            action(bench.cycle + 1)

    bench.cycle_hooks.append(hook)


@cocotb.test()
async def every_port_after_reset(dut):
    env = await started(dut, "every_port_after_reset", 40000, latency=6, window=2)
    bench = env.bench
    rise = bench.ready_rise - bench.origin
    sends = []
    credits = []
    env.columns.send_listeners.append(sends.append)
    env.receiver.credit_listeners.append(lambda channel: credits.append((bench.cycle, channel)))
    traffic = Traffic(env, uniform_rates(5.0))
    triggers = TriggerTraffic(env, 0.5)
    traffic.start()
    triggers.start()
    await bench.wait_crossings(30)
    await env.check_counters(exact=False)

    # an APB write set up in the last reset cycle completes in the first cycle after it
    bench.reset(EVERY_PORT_RESET)
    await bench.wait_until(lambda: bench.in_reset and bench.reset_remaining == 1, EVERY_PORT_RESET + 2,
                           "last reset cycle")
    write = env.apb.submit(True, ADDRESS_LATENCY, EVERY_PORT_LATENCY, not_before=bench.cycle)
    at_end_of(bench, lambda: bench.in_reset and bench.reset_remaining == 0, lambda cycle: every_port(env, cycle))
    await bench.wait_until(lambda: write.complete_cycle is not None, 8, "APB write after reset")
    bench.check(write.complete_cycle == bench.origin and not write.error,
                f"LATENCY write completed in cycle {write.complete_cycle} with PSLVERR {write.error}, the first "
                f"cycle after reset is {bench.origin}")

    # the same on the first cycle with ready high, which comes as long after this reset as after the first
    predicted = bench.origin + rise
    read = env.apb.submit(False, ADDRESS_STATUS, not_before=predicted - 1)
    at_end_of(bench, lambda: bench.cycle == predicted - 1, lambda cycle: every_port(env, cycle))
    await bench.wait_ready(rise + 8)
    await bench.wait_until(lambda: read.complete_cycle is not None, 8, "STATUS read at the rise")
    bench.check(bench.ready_rise == predicted, f"ready rose in cycle {bench.ready_rise}, expected {predicted}")
    bench.check(read.access_cycle == predicted and read.complete_cycle == predicted + 1,
                f"STATUS read in access cycles {read.access_cycle} to {read.complete_cycle}, ready rose in "
                f"{predicted}")
    report(env, f"STATUS {read.read_data:#x} in the first cycle with ready high")
    for cycle in (bench.origin, predicted):
        columns = sum(1 for sent in sends if sent.cycle == cycle and not sent.with_credit)
        fired = sum(1 for trigger in env.triggers.fired if trigger.cycle == cycle)
        channels = sorted(channel for when, channel in credits if when == cycle)
        bench.check(columns == NUM_COLUMNS and fired == 1 and channels == [CHANNEL_EVENT, CHANNEL_SERVICE],
                    f"cycle {cycle}: {columns} columns sent, {fired} triggers, credits on channels {channels}")

    await bench.wait_crossings(30)
    traffic.stop()
    triggers.stop()
    await env.drain(6000)
    errors = (await env.read(ADDRESS_PROTOCOL_ERRORS)).read_data
    lost = (await env.read(ADDRESS_TRIGGERS_LOST)).read_data
    latency = (await env.read(ADDRESS_LATENCY)).read_data
    report(env, f"protocol errors {errors}, triggers lost {lost}, latency {latency}")
    bench.check(errors >= 2 * NUM_COLUMNS, f"PROTOCOL_ERRORS {errors}, {2 * NUM_COLUMNS} records sent without a "
                                           f"credit")
    bench.check(latency == EVERY_PORT_LATENCY, f"LATENCY reads {latency} after the write in the first cycle")
    await env.finish()


TAKE_LATENCY = 10
TAKE_COLUMN = 6
TAKE_RECORDS = 3


# a one-cycle reset the given number of cycles after the next take, which must be of a record for an open crossing
def reset_after_next_take(bench, admission, delay):
    taken = []

    def hook():
        if not taken and not bench.in_reset and int(admission.take.value):
            taken.append((bench.cycle, int(admission.offered_open.value)))
        if taken and bench.cycle == taken[0][0] + delay - 1:
            bench.cycle_hooks.remove(hook)
            bench.reset(1)

    bench.cycle_hooks.append(hook)
    return taken


@cocotb.test()
async def reset_after_take(dut):
    env = await started(dut, "reset_after_take", 40000, latency=TAKE_LATENCY)
    bench = env.bench
    for delay in range(1, 6):
        taken = reset_after_next_take(bench, dut.u_admission, delay)
        env.columns.send(TAKE_COLUMN, random_payload(env.random))
        await bench.wait_until(lambda: bench.in_reset, 4 * PHASES, f"reset {delay} cycles after the take")
        take_cycle, open_crossing = taken[0]
        bench.check(open_crossing == 1, f"record taken in cycle {take_cycle} for a closed crossing")
        bench.check(bench.cycle == take_cycle + delay + 1, f"reset in cycle {bench.cycle - 1}, take in {take_cycle}")
        await bench.wait_until(lambda: not bench.in_reset, 4, "reset released")
        await env.configure(latency=TAKE_LATENCY, settle=False)
        await bench.wait_ready()

        # records of one crossing sent once ready is high again come out in its event
        await bench.wait_crossings(1)
        target = env.crossings_since_reset(bench.cycle)
        for _ in range(TAKE_RECORDS):
            env.columns.send(TAKE_COLUMN, random_payload(env.random), stamp=target)
        await bench.wait_until(env.columns.idle, 8 * PHASES, "records taken")
        tag = await trigger_crossing(env, target, phase=2)
        await env.drain(4000)
        delivered = [len(event.records) for event in env.events.events if event.tag == tag]
        report(env, f"take in cycle {take_cycle}, reset in cycle {take_cycle + delay}, then event {tag} with "
                    f"{delivered} records")
        bench.check(delivered == [TAKE_RECORDS], f"event {tag} with {delivered} records, {TAKE_RECORDS} sent")
    await env.finish()
