import cocotb

from scenario import (
    ADDRESS_CORRECTED,
    ADDRESS_STATUS,
    ADDRESS_UNCORRECTABLE,
    UPSET_EVENT_BUFFER,
    UPSET_INDEX,
    refused_address,
    report,
    started,
    trigger_crossing,
)
from traffic import Traffic, random_payload
from upsets import Upsets
from words import CHANNEL_EVENT, NUM_COLUMNS, NUM_SLOTS, PHASES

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

    # double errors in the list codeword of bank 1 and in the column counts of a future crossing
    target = env.crossings_since_reset(bench.cycle) + 4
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
