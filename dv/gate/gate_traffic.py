import cocotb

from gate_netlist import DataWords
from gate_reset import CONTROL_OUTPUTS, known
from model import Decision
from scenario import (
    ADDRESS_CORRECTED,
    ADDRESS_EVENTS_SENT,
    ADDRESS_ID,
    ADDRESS_LATENCY,
    ADDRESS_READBACK,
    ADDRESS_TRIGGERS_ACCEPTED,
    ADDRESS_WINDOW,
    ID_VALUE,
    quota_address,
    refused_address,
    report,
    started,
    trigger_crossing,
)
from traffic import Traffic, TriggerTraffic, random_drain, random_payload, uniform_rates
from words import CHANNEL_EVENT, NUM_SLOTS, SERVICE_READBACK

LATENCY = 8
WINDOW = 3
TRIGGERS = 3
QUOTA_COLUMN = 5
QUOTA = 2
# records per column in the crossings from the first trigger on, the last crossing outside every window
RECORDS = [
    {0: 1, 9: 1, 15: 1},
    {QUOTA_COLUMN: 4, 11: 1},
    {2: 1, 7: 1, 12: 2},
    {3: 1, 10: 1},
    {1: 1, 14: 1},
    {8: 1},
]
UPSET_COLUMN = 9
UPSET_BIT = 17
CYCLE_LIMIT = 6000

MIX_LATENCY = 16
MIX_WINDOW = 2
MIX_RATE = 4.0
MIX_TRIGGER_RATE = 0.3
MIX_DRAIN = 0.6
MIX_CROSSINGS = 80
MIX_CYCLE_LIMIT = 8000
QUOTA_RESET = 4096


def known_outputs(env):
    bench = env.bench

    def check():
        if bench.origin is not None and not bench.in_reset:
            for name in CONTROL_OUTPUTS:
                value = getattr(env.dut, name).value
                bench.check(known(value), f"{name} is {value}")

    bench.cycle_hooks.append(check)


def window_records(sent, crossing, window):
    crossings = {(crossing + step) % NUM_SLOTS for step in range(window)}
    return [record for record in sent if record.crossing in crossings]


@cocotb.test()
async def traffic(dut):
    # the pointer copies are not visible in a netlist, so the model bounds the releases itself
    env = await started(dut, "gate_traffic", CYCLE_LIMIT, latency=LATENCY, window=WINDOW,
                        quotas={QUOTA_COLUMN: QUOTA}, observe_expiry=False)
    bench = env.bench
    sent = []
    env.columns.send_listeners.append(sent.append)
    known_outputs(env)

    # records in six crossings
    await bench.wait_phase(1)
    first = env.crossings_since_reset(bench.cycle)
    for index, counts in enumerate(RECORDS):
        if index:
            await bench.wait_crossings(1)
        for column, count in counts.items():
            for _ in range(count):
                env.columns.send(column, random_payload(env.random))

    # one data bit flipped in the stored word of a record of the first crossing
    words = DataWords(dut)
    target = next(record for record in sent if record.column == UPSET_COLUMN)
    flipped = []

    def deposit():
        places = words.find(target.record)
        bench.check(len(places) == 1, f"record {target.record:#012x} held in {places}, expected one data word")
        bank, entry = places[0]
        words.flip(bank, entry, UPSET_BIT)
        flipped.append((bank, entry))
        env.upset(f"data{bank}", entry, (UPSET_BIT,), bank)

    bench.actions.append(deposit)
    await bench.cycles(1)
    bank, entry = flipped[0]
    env.expect_unpredictable([ADDRESS_CORRECTED + 4 * bank],
                             "every read or scrub of the flipped word counts it until the word is rewritten")

    # overlapping windows from three triggers in a row
    for offset in range(TRIGGERS):
        await trigger_crossing(env, first + offset, phase=3)
    await env.drain(3000)

    # the quota admits the first records of its column and refuses the rest of that crossing
    quota_records = [record.record for record in sent if record.column == QUOTA_COLUMN]
    refused = set(quota_records[QUOTA:])
    decisions = [take.decision for take in env.takes if take.column == QUOTA_COLUMN]
    expected = [Decision.REFUSE if record in refused else Decision.ADMIT for record in quota_records]
    bench.check(decisions == expected, f"model decisions {decisions} for the quota column, expected {expected}")

    events = env.events.events
    bench.check(len(events) == TRIGGERS, f"{len(events)} events, expected {TRIGGERS}")
    delivered = set()
    for offset, event in enumerate(events):
        crossing = (first + offset) % NUM_SLOTS
        bench.check(event.header.crossing == crossing and event.header.window == WINDOW,
                    f"event {offset} header crossing {event.header.crossing} window {event.header.window}")
        covered = window_records(sent, crossing, WINDOW)
        truncated = 1 << QUOTA_COLUMN if any(record.record in refused for record in covered) else 0
        bench.check(event.summary.truncated == truncated and not event.summary.uncorrectable,
                    f"event {offset} truncation {event.summary.truncated:#06x} error {event.summary.uncorrectable}")
        expected = sorted((record.column, record.record) for record in covered if record.record not in refused)
        seen = sorted((word.column, word.record) for word, _ in event.records)
        bench.check(seen == expected, f"event {offset} records {seen} differ from sent {expected}")
        bench.check(not any(word.uncorrectable for word, _ in event.records), f"event {offset} flags a record")
        delivered.update(record for _, record in seen)
    bench.check(target.record in delivered, "the record with the flipped bit was not delivered")
    outside = [record for record in sent if record.crossing == (first + len(RECORDS) - 1) % NUM_SLOTS]
    bench.check(outside and not delivered & {record.record for record in outside}, "a record outside every window")

    # register reads and readback replies
    access = await env.read(ADDRESS_ID)
    bench.check(access.read_data == ID_VALUE and not access.error, f"ID read {access.read_data:#x}")
    for address, value in ((ADDRESS_TRIGGERS_ACCEPTED, TRIGGERS), (ADDRESS_EVENTS_SENT, TRIGGERS),
                           (refused_address(QUOTA_COLUMN), len(refused))):
        access = await env.read(address)
        bench.check(access.read_data == value, f"{address:#05x} reads {access.read_data}, expected {value}")
    access = await env.read(ADDRESS_CORRECTED + 4 * bank)
    bench.check(access.read_data >= 1, f"CORRECTED[{bank}] reads {access.read_data} after the flip")
    readbacks = [(ADDRESS_WINDOW, WINDOW), (refused_address(QUOTA_COLUMN), len(refused))]
    for address, _ in readbacks:
        await env.write(ADDRESS_READBACK, address)
    await env.drain(400)
    replies = [(word.address, word.data) for word, _ in env.service.words if word.kind == SERVICE_READBACK]
    bench.check(replies == readbacks, f"readback words {replies}, expected {readbacks}")

    await env.finish()
    records = sum(len(event.records) for event in events)
    report(env, f"{len(sent)} records sent, {len(refused)} refused by the quota, {records} delivered in {len(events)} "
                f"events of window {WINDOW}, data{bank}[{entry}] bit {UPSET_BIT} flipped and its record delivered "
                f"intact, {env.receiver.event.words} event and {env.receiver.service.words} service words and "
                f"{len(env.apb.completed)} APB accesses checked against the model, ready "
                f"{bench.ready_rise - bench.origin} cycles after reset, {bench.cycle} cycles in all")


@cocotb.test()
async def traffic_mix(dut):
    env = await started(dut, "gate_traffic_mix", MIX_CYCLE_LIMIT, latency=MIX_LATENCY, window=MIX_WINDOW,
                        observe_expiry=False)
    bench = env.bench
    sent = []
    env.columns.send_listeners.append(sent.append)
    known_outputs(env)

    # loss-like records and random triggers, with the event channel drained at random
    random_drain(env, CHANNEL_EVENT, MIX_DRAIN)
    traffic = Traffic(env, uniform_rates(MIX_RATE))
    triggers = TriggerTraffic(env, MIX_TRIGGER_RATE)
    traffic.start()
    triggers.start()

    # readback requests spread over the run, so replies meet event words on the link
    readbacks = [(ADDRESS_WINDOW, MIX_WINDOW), (ADDRESS_LATENCY, MIX_LATENCY), (quota_address(0), QUOTA_RESET),
                 (ADDRESS_ID, ID_VALUE)]
    for address, _ in readbacks:
        await bench.wait_crossings(MIX_CROSSINGS // len(readbacks))
        await env.write(ADDRESS_READBACK, address)
    traffic.stop()
    triggers.stop()
    await env.drain(4000)

    # the pool never fills at this rate, so every record of a triggered window is delivered
    refused = [take for take in env.takes if take.decision is not Decision.ADMIT]
    bench.check(not refused, f"the model refuses {len(refused)} records, first {refused[:1]}")
    events = env.events.events
    accepted = (await env.read(ADDRESS_TRIGGERS_ACCEPTED)).read_data
    bench.check(accepted >= MIX_CROSSINGS * MIX_TRIGGER_RATE / 2 and len(events) == accepted,
                f"{len(events)} events for {accepted} accepted triggers")
    for event in events:
        bench.check(event.header.window == MIX_WINDOW and not event.summary.truncated
                    and not event.summary.uncorrectable, f"event tag {event.tag} header {event.header} "
                    f"summary {event.summary}")
        expected = sorted((record.column, record.record)
                          for record in window_records(sent, event.header.crossing, MIX_WINDOW))
        seen = sorted((word.column, word.record) for word, _ in event.records)
        bench.check(seen == expected, f"event tag {event.tag} records {seen} differ from sent {expected}")
    overlaps = sum((later.header.crossing - earlier.header.crossing) % NUM_SLOTS < MIX_WINDOW
                   for earlier, later in zip(events, events[1:]))
    bench.check(overlaps > 0, "no two events with overlapping windows")
    replies = [(word.address, word.data) for word, _ in env.service.words if word.kind == SERVICE_READBACK]
    bench.check(replies == readbacks, f"readback words {replies}, expected {readbacks}")

    await env.finish()
    records = sum(len(event.records) for event in events)
    report(env, f"{len(sent)} records sent, {records} delivered in {len(events)} events of window {MIX_WINDOW} "
                f"({overlaps} overlapping the one before), "
                f"{env.receiver.event.words} event and {env.receiver.service.words} service words and "
                f"{len(env.apb.completed)} APB accesses checked against the model, {bench.cycle} cycles in all")
