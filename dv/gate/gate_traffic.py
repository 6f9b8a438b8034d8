import cocotb

from gate_reset import CONTROL_OUTPUTS, known
from scenario import (
    ADDRESS_EVENTS_SENT,
    ADDRESS_ID,
    ADDRESS_READBACK,
    ADDRESS_TRIGGERS_ACCEPTED,
    ADDRESS_WINDOW,
    ID_VALUE,
    report,
    started,
    trigger_crossing,
)
from traffic import random_payload
from words import NUM_SLOTS, SERVICE_READBACK

LATENCY = 8
WINDOW = 2
# records per column in three crossings, the last one outside the window
RECORDS = [{0: 1, 5: 3, 9: 1, 15: 1}, {2: 2, 5: 1, 11: 2}, {7: 1}]


@cocotb.test()
async def traffic(dut):
    # the pointer copies are not visible in a netlist, so the model bounds the releases itself
    env = await started(dut, "gate_traffic", 4000, latency=LATENCY, window=WINDOW, observe_expiry=False)
    bench = env.bench
    sent = []
    env.columns.send_listeners.append(sent.append)

    # control outputs known in every cycle out of reset, traffic included
    def check_known():
        if bench.origin is not None and not bench.in_reset:
            for name in CONTROL_OUTPUTS:
                value = getattr(dut, name).value
                bench.check(known(value), f"{name} is {value}")

    bench.cycle_hooks.append(check_known)

    # a few records in three crossings
    await bench.wait_phase(1)
    first = env.crossings_since_reset(bench.cycle)
    for index, counts in enumerate(RECORDS):
        if index:
            await bench.wait_crossings(1)
        for column, count in counts.items():
            for _ in range(count):
                env.columns.send(column, random_payload(env.random))

    # one trigger at the first crossing
    await trigger_crossing(env, first, phase=3)
    await env.drain(1500)

    events = env.events.events
    bench.check(len(events) == 1, f"{len(events)} events, expected 1")
    event = events[0]
    bench.check(event.header.crossing == first % NUM_SLOTS and event.header.window == WINDOW,
                f"header crossing {event.header.crossing} window {event.header.window}")
    bench.check(event.summary.truncated == 0 and not event.summary.uncorrectable,
                f"summary truncation {event.summary.truncated:#06x} error {event.summary.uncorrectable}")
    window = {(first + offset) % NUM_SLOTS for offset in range(WINDOW)}
    expected = sorted((record.column, record.record) for record in sent if record.crossing in window)
    seen = sorted((word.column, word.record) for word, _ in event.records)
    bench.check(len(sent) == sum(sum(counts.values()) for counts in RECORDS), f"{len(sent)} records sent")
    bench.check(seen == expected, f"event records {seen} differ from sent {expected}")

    # register reads and a readback reply
    access = await env.read(ADDRESS_ID)
    bench.check(access.read_data == ID_VALUE and not access.error, f"ID read {access.read_data:#x}")
    for address in (ADDRESS_TRIGGERS_ACCEPTED, ADDRESS_EVENTS_SENT):
        access = await env.read(address)
        bench.check(access.read_data == 1, f"{address:#05x} reads {access.read_data}, expected 1")
    await env.write(ADDRESS_READBACK, ADDRESS_WINDOW)
    await env.drain(400)
    replies = [(word.address, word.data) for word, _ in env.service.words if word.kind == SERVICE_READBACK]
    bench.check(replies == [(ADDRESS_WINDOW, WINDOW)], f"readback words {replies}")

    await env.finish()
    report(env, f"{len(seen)} of {len(sent)} records in the window, {env.receiver.event.words} event and "
                f"{env.receiver.service.words} service words and {len(env.apb.completed)} APB accesses checked "
                f"against the model, ready {bench.ready_rise - bench.origin} cycles after reset, "
                f"{bench.cycle} cycles in all")
