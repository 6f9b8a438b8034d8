import cocotb

from cluster_env import ClusterEnv, held_words
from cluster_link import LinkError
from cluster_scoreboard import difference, record_problems
from cluster_stimulus import EventSource, clustered_hits, event_stream, event_words, hit, random_hit, service_stream
from cluster_unpack import split_events, unpack_event
from khb_cluster_model import (
    COMPRESSED_BIT,
    CONTEXT_RECORDS,
    CONTROL_ADDRESS,
    COUNTERS,
    EVENT_CHANNEL,
    HEADER,
    KIND_HEAD,
    MASK_STEPS,
    PAYLOAD_BITS,
    RECORD,
    SERVICE,
    SERVICE_CHANNEL,
    STATUS_ADDRESS,
    STATUS_CREDIT,
    STATUS_PARITY,
    STATUS_STARTED,
    SUMMARY,
    SUMMARY_ERROR_BIT,
    UNCORRECTABLE_BIT,
    Dropped,
    Word,
    empty_field,
    encode_event,
    header_tag,
    header_word,
    member_field,
    pack_fields,
    record_hit_map,
    record_region,
    record_tots,
    run_stream,
    service_word,
    summary_count,
    summary_word,
    word_column,
    word_record,
    word_type,
)

CHANNELS = (EVENT_CHANNEL, SERVICE_CHANNEL)
BUFFER_WORDS = 8
WORD_MASK = (1 << 64) - 1
PARITY_BIT = 64


# forced link activity in chosen cycles
class LinkTaps:
    def __init__(self, env):
        self.env = env
        self.words = {}
        self.pops = {}
        self.extra = {}
        self.extra_cycles = []
        self.in_ready = {}
        sender = env.sender
        receiver = env.receiver
        sender_drive = sender.drive
        receiver_drive = receiver.drive

        def drive_sender(cycle, in_reset):
            sender_drive(cycle, in_reset)
            self.in_ready[cycle] = sender.ready_now and not in_reset
            planned = self.words.pop(cycle, None)
            if planned is None:
                return
            channel, word, counted, condition = planned
            if sender.drive_valid:
                raise LinkError(f"cycle {cycle}: the sender already drives a word")
            if not condition(cycle):
                raise LinkError(f"cycle {cycle}: the forced word is not in the cycle it was planned for")
            sender.drive_valid, sender.drive_channel, sender.drive_data = 1, channel, word
            sender.items.append(Dropped(channel, word, counted))

        def drive_receiver(ready):
            receiver_drive(ready)
            cycle = env.cycle
            for channel in self.pops.pop(cycle, ()):
                if not ready or receiver.drive_credit[channel] or not receiver.buffers[channel]:
                    raise LinkError(f"cycle {cycle}: no word to pop for a forced credit on channel {channel}")
                receiver.buffers[channel].popleft()
                receiver.drive_credit[channel] = 1
            for channel in self.extra.pop(cycle, ()):
                if not ready or receiver.drive_credit[channel]:
                    raise LinkError(f"cycle {cycle}: extra credit on channel {channel} cannot be driven")
                receiver.drive_credit[channel] = 1
                self.extra_cycles.append((cycle, channel))

        sender.drive = drive_sender
        receiver.drive = drive_receiver

    def word(self, cycle, channel, word, counted, condition):
        self.words[cycle] = (channel, word, counted, condition)


async def until_cycle(env, cycle):
    await env.cycles(cycle - env.cycle)


async def settle(env, quiet=48, limit=30000):
    await env.wait_sent()
    await env.until(lambda: env.apb.idle, 64, "APB idle")
    start = env.cycle

    def quiet_now():
        popped = not any(env.sender.uncertain(channel) for channel in CHANNELS)
        return popped and env.cycle - max(env.last_output, start) >= quiet and env.receiver.settled()

    await env.until(quiet_now, limit, "output settled")


# the model gets the held word as the receiver will read it
def flip_held(env, channel, choose, bit=PARITY_BIT, skip=0):
    for handle in held_words(env.dut, channel):
        stored = int(handle.value)
        word = stored & WORD_MASK
        if not choose(word):
            continue
        if skip:
            skip -= 1
            continue
        handle.value = stored ^ (1 << bit)
        item = next(
            item for item in reversed(env.items)
            if isinstance(item, Word) and item.channel == channel and item.word == word and not item.parity_error
        )
        item.word = (word ^ (1 << bit)) & WORD_MASK
        item.parity_error = True
        env.log.info(f"held word {word:016x} on channel {channel}: bit {bit} flipped")
        return word
    raise AssertionError(f"no held word on channel {channel} fits, {len(held_words(env.dut, channel))} held")


def of_type(kind):
    return lambda word: word_type(word) == kind


def output_events(env):
    events, problems = split_events(env.receiver.words[EVENT_CHANNEL])
    assert not problems, problems[:4]
    return events


def event_with_tag(env, tag):
    found = [event for event in output_events(env) if event.tag == tag]
    assert len(found) == 1, f"{len(found)} output events with tag {tag}"
    return found[0]


def pulses(env, channel, first, last):
    return [cycle for cycle, pulse_channel, _ in env.sender.pulses if pulse_channel == channel and first <= cycle <= last]


# parity of held event words, compressed


@cocotb.test()
async def probe_parity_compressed(dut):
    env = ClusterEnv(dut, limit=60000)
    await env.start()
    source = EventSource(env.rng)
    parity_errors = 0

    async def stall(sizes):
        env.set_policy(EVENT_CHANNEL, "starved")
        rest = await env.feed_until_stalled(EVENT_CHANNEL, event_stream(source, sizes))
        return rest

    async def release(rest):
        env.send_event(rest)
        env.set_policy(EVENT_CHANNEL, "free")
        return await env.check()

    # record of a filling event
    rest = await stall((40, 40, 30, 30))
    word = flip_held(env, EVENT_CHANNEL, of_type(RECORD), skip=2)
    result = await release(rest)
    parity_errors += 1
    assert result.registers.counters["PARITY_ERRORS"] == parity_errors
    flagged = [field for event in output_events(env) for field in unpack_event(event).fields if field["error"]]
    assert len(flagged) == 1 and flagged[0]["kind"] == "raw", f"fields with their error bit: {flagged}"
    assert flagged[0]["record"] == word_record(word) and flagged[0]["column"] == word >> 57 & 0xF
    errors = [event.tag for event in output_events(env) if event.error]
    assert len(errors) == 1, f"summary error bit on events {errors}"

    # header, then summary
    for kind in (HEADER, SUMMARY):
        before = len(output_events(env))
        rest = await stall((40, 40, 2, 20))
        word = flip_held(env, EVENT_CHANNEL, of_type(kind))
        result = await release(rest)
        parity_errors += 1
        assert result.registers.counters["PARITY_ERRORS"] == parity_errors
        fresh = output_events(env)[before:]
        tag = word >> 54 & 0xFF
        assert [event.tag for event in fresh if event.error] == [tag], f"type {kind}: summary error bits"
        event = event_with_tag(env, tag)
        if kind == HEADER:
            assert event.header == word, "header with a failed check not sent as received"
        else:
            assert event.summary == word | 1 << COMPRESSED_BIT | 1 << SUMMARY_ERROR_BIT
        assert not any(field["error"] for field in unpack_event(event).fields)

    # overflow record after the summary is formed
    before = len(output_events(env))
    long_event = source.event(size=70)
    env.set_policy(EVENT_CHANNEL, "starved")
    rest = await env.feed_until_stalled(EVENT_CHANNEL, long_event + event_stream(source, (10, 10)))
    overflow = long_event[2 + CONTEXT_RECORDS + 1]
    word = flip_held(env, EVENT_CHANNEL, lambda held: held == overflow)
    result = await release(rest)
    parity_errors += 1
    assert result.registers.counters["PARITY_ERRORS"] == parity_errors
    event = output_events(env)[before]
    assert not event.error, "summary error bit for an overflow record taken after the summary was formed"
    fields = unpack_event(event).fields
    assert fields[CONTEXT_RECORDS + 1]["kind"] == "raw" and fields[CONTEXT_RECORDS + 1]["error"]
    assert fields[CONTEXT_RECORDS + 1]["record"] == word_record(word)
    assert sum(field["error"] for field in fields) == 1

    # record read as a header
    format_errors = result.registers.counters["FORMAT_ERRORS"]
    rest = await stall((40, 40, 6, 10))
    flip_held(env, EVENT_CHANNEL, of_type(RECORD), bit=62, skip=1)
    result = await release(rest)
    parity_errors += 1
    assert result.registers.counters["PARITY_ERRORS"] == parity_errors
    assert result.registers.counters["FORMAT_ERRORS"] == format_errors + 1 + 4 + 1


# parity of held event words, bypassed


@cocotb.test()
async def probe_parity_bypass(dut):
    env = ClusterEnv(dut, limit=40000)
    await env.start()
    source = EventSource(env.rng)
    assert not await env.write(CONTROL_ADDRESS, 0)
    env.send_event(source.event(size=2))
    await env.check()

    for round_number, kind in enumerate((RECORD, HEADER, SUMMARY)):
        env.set_policy(EVENT_CHANNEL, "starved")
        rest = await env.feed_until_stalled(EVENT_CHANNEL, event_stream(source, [3] * 12))
        word = flip_held(env, EVENT_CHANNEL, lambda held, kind=kind: word_type(held) == kind and not held >> 61 & 1)
        env.send_event(rest)
        env.set_policy(EVENT_CHANNEL, "free")
        result = await env.check()
        assert result.registers.counters["PARITY_ERRORS"] == round_number + 1
        seen = env.receiver.words[EVENT_CHANNEL]
        if kind == RECORD:
            assert word not in seen and word | 1 << UNCORRECTABLE_BIT in seen, "bypassed record not flagged in bit 61"
        else:
            assert seen.count(word) == 1, f"word of type {kind} with a failed check not passed unchanged"
        assert not any(event.compressed for event in output_events(env))


# headers held in the receiver, for a context and for a mode change


@cocotb.test()
async def probe_header_waits(dut):
    env = ClusterEnv(dut, limit=30000)
    env.set_policy(EVENT_CHANNEL, "starved")
    await env.start()
    source = EventSource(env.rng)

    # both contexts held, so the third header takes no word out of the receiver
    first, second, third = source.event(size=40), source.event(size=40), source.event(size=20)
    rest = await env.feed_until_stalled(EVENT_CHANNEL, first + second + third)
    held = [int(handle.value) & WORD_MASK for handle in held_words(dut, EVENT_CHANNEL)]
    accepted = env.sender.sent[EVENT_CHANNEL]
    env.send_event(rest)
    env.set_policy(EVENT_CHANNEL, "free")
    await env.check()
    problems = []
    if held[:1] != [third[0]] or accepted != len(first) + len(second) + BUFFER_WORDS:
        problems.append(f"no free context: {accepted} words taken in, receiver holds {held[0]:016x} first")

    # a pending mode change holds the next header although a context is free
    env.set_policy(EVENT_CHANNEL, "starved")
    env.send_event(source.event(size=20))
    await env.wait_sent()
    await env.until(lambda: not env.sender.uncertain(EVENT_CHANNEL), 500, "compressed event taken")
    assert not await env.write(CONTROL_ADDRESS, 0)
    first, second = source.event(size=20), source.event(size=20)
    start = env.sender.sent[EVENT_CHANNEL]
    rest = await env.feed_until_stalled(EVENT_CHANNEL, first + second)
    held = [int(handle.value) & WORD_MASK for handle in held_words(dut, EVENT_CHANNEL)]
    accepted = env.sender.sent[EVENT_CHANNEL] - start
    env.send_event(rest)
    env.set_policy(EVENT_CHANNEL, "free")
    result = await env.check()
    assert [event.compressed for event in result.events[-3:]] == [True, False, False]
    if held[:1] != [first[0]] or accepted != BUFFER_WORDS:
        problems.append(f"change to bypass pending: {accepted} words taken in, receiver holds {held[0]:016x} first")

    assert not problems, "; ".join(problems)


# words at the edges of in_ready


@cocotb.test()
async def probe_word_at_in_ready_edges(dut):
    env = ClusterEnv(dut, limit=30000)
    taps = LinkTaps(env)
    await env.start()
    source = EventSource(env.rng)
    env.send_event(event_stream(source, (6, 20)))
    env.send_service(service_stream(0, 3))
    await env.check()

    def falling(cycle):
        return taps.in_ready.get(cycle - 1) and not taps.in_ready[cycle]

    def low(cycle):
        return not taps.in_ready[cycle]

    def first_credit(cycle):
        return env.sender.rise_cycle == cycle - 1

    for round_number, (first, second) in enumerate(((EVENT_CHANNEL, SERVICE_CHANNEL), (SERVICE_CHANNEL, EVENT_CHANNEL))):
        stray = {
            EVENT_CHANNEL: header_word(0xE0 + round_number, 300, 4),
            SERVICE_CHANNEL: service_word(2, 0xF00 + 4 * round_number, 0xDEAD),
        }
        env.set_in_ready(False)
        taps.word(env.cycle + 1, first, stray[first], False, falling)
        await env.cycles(4)
        taps.word(env.cycle + 1, second, stray[second], False, low)
        await env.cycles(4)
        env.set_in_ready(True)
        taps.word(env.cycle + 2, second, stray[second] ^ 1, True, first_credit)
        await env.cycles(12)
        assert not taps.words, "a forced word was not driven"
        for channel in CHANNELS:
            seen = pulses(env, channel, env.sender.rise_cycle, env.cycle)
            assert seen == list(range(env.sender.rise_cycle + 1, env.sender.rise_cycle + 9)), f"credits {seen}"
        env.send_event(event_stream(source, (3, 0, 12)))
        env.send_service(service_stream(10 * round_number + 10, 2))
        result = await env.check()
        assert result.registers.counters["OVERFLOW_ERRORS"] == round_number + 1
        assert result.registers.counters["FORMAT_ERRORS"] == 0
    strays = {header_word(0xE0 + number, 300, 4) ^ low for number in (0, 1) for low in (0, 1)}
    assert not strays & set(env.receiver.words[EVENT_CHANNEL]), "a word without credit was sent"
    assert all(word >> 48 & 0xFFF < 0xF00 for word in env.receiver.words[SERVICE_CHANNEL]), "a stray service word was sent"


# events cut by the fall of in_ready


@cocotb.test()
async def probe_fall_cuts(dut):
    env = ClusterEnv(dut, limit=40000)
    await env.start()
    source = EventSource(env.rng)
    empty_fields = 0

    async def fall():
        await env.wait_sent()
        await env.until(lambda: not env.sender.uncertain(EVENT_CHANNEL), 2000, "words taken")
        env.set_in_ready(False)
        await env.cycles(3)
        env.set_in_ready(True)
        await env.cycles(10)

    for mode in (1, 0):
        assert not await env.write(CONTROL_ADDRESS, mode)
        env.send_event(source.event(size=2))

        # cuts before the summary, mid-event and in the overflow
        header_only = source.event(size=4)[:1]
        env.send_event(header_only)
        await fall()
        env.send_event(source.event(size=5, count=9))
        await fall()
        env.send_event(source.event(size=80, count=90))
        await fall()
        env.send_event(source.event(size=1))
        result = await env.check()
        counters = result.registers.counters
        assert counters["FORMAT_ERRORS"] == 0
        events = output_events(env)
        cut = next(event for event in events if event.header == header_only[0])
        if mode:
            empty_fields += 4 + 10
            assert cut.summary == 2 << 62 | (header_only[0] >> 54 & 0xFF) << 54 | 1 << COMPRESSED_BIT | 1 << SUMMARY_ERROR_BIT
            long_event = events[-2]
            assert long_event.record_count == 90 and not long_event.error
            assert unpack_event(long_event).empty == 10
        else:
            assert cut.summary is None and not cut.payload, "bypassed event cut before its summary gained words"
        assert counters["EMPTY_FIELDS"] == empty_fields


# one-cycle fall during the credit start


@cocotb.test()
async def probe_in_ready_glitch(dut):
    env = ClusterEnv(dut, limit=30000)
    taps = LinkTaps(env)
    await env.start(in_ready=False)
    source = EventSource(env.rng)

    for low_at in (1, 3, 8, 9):
        env.set_in_ready(True)
        await env.cycles(low_at)
        env.set_in_ready(False)
        await env.cycles(1)
        fall = env.cycle
        assert not taps.in_ready[fall] and taps.in_ready[fall - 1]
        env.set_in_ready(True)
        await env.cycles(1)
        rise = env.sender.rise_cycle
        assert rise == fall + 1
        await env.cycles(30)
        for channel in CHANNELS:
            seen = pulses(env, channel, rise, env.cycle)
            assert seen == list(range(rise + 1, rise + 9)), (
                f"in_ready low in cycle {fall} only, {low_at} cycles after it rose: channel {channel} credits in {seen}"
            )
        env.send_event(event_stream(source, (9, 0, 30)))
        env.send_service(service_stream(low_at * 4, 3))
        await env.check()
        env.set_in_ready(False)
        await env.cycles(6)

    # STATUS started bit
    for offset in (0, 1, 2):
        env.set_in_ready(False)
        await env.cycles(5)
        if offset == 2:
            env.set_in_ready(True)
            await env.cycles(1)
        read = cocotb.start_soon(env.transfer(False, STATUS_ADDRESS))
        if offset == 0:
            await env.cycles(1)
        env.set_in_ready(True)
        transfer = await read
        assert transfer.cycle == env.sender.rise_cycle + offset
        rise = env.sender.rise_cycle
        started = bool(transfer.data & STATUS_STARTED)
        assert started == (transfer.cycle >= rise + 1), (
            f"STATUS {transfer.data:#x} read in cycle {transfer.cycle}, in_ready high from cycle {rise}"
        )
        await env.cycles(10)
    env.set_in_ready(False)
    await env.cycles(2)
    fall = max(cycle for cycle, value in taps.in_ready.items() if value) + 1
    transfer = await env.transfer(False, STATUS_ADDRESS)
    assert transfer.cycle > fall and not transfer.data & STATUS_STARTED, f"STATUS {transfer.data:#x} with in_ready low"
    env.set_in_ready(True)
    await env.cycles(10)
    env.send_event(event_stream(source, (4,)))
    await env.check()


# cuts while the other context drains


def compare_loose(env, result, loose_summaries):
    seen = env.receiver.words[EVENT_CHANNEL]
    expected = list(result.event_words)
    loose = 1 << SUMMARY_ERROR_BIT
    masked = [
        word & ~loose if word_type(word) == SUMMARY and word >> 54 & 0xFF in loose_summaries else word
        for word in seen
    ]
    expected = [
        word & ~loose if word_type(word) == SUMMARY and word >> 54 & 0xFF in loose_summaries else word
        for word in expected
    ]
    report = difference("event", expected, masked)
    assert report is None, f"output differs from the model: {report}"
    assert env.receiver.words[SERVICE_CHANNEL] == result.service_words
    problems = record_problems(result.events, seen)
    assert not problems, problems[:6]


@cocotb.test()
async def probe_cut_while_draining(dut):
    env = ClusterEnv(dut, limit=60000)
    await env.start()
    rng = env.rng

    for policy in ("random", "starved"):
        base = 0x10 if policy == "random" else 0x30
        env.set_policy(EVENT_CHANNEL, policy, 0.3)
        crossing = 100

        def event(number, arrived, count, window=4):
            records = clustered_hits(rng, arrived, crossing + 10 * number, window)
            return event_words(base + number, crossing + 10 * number, window, records, count)

        # B is cut by C while A drains, D is cut right after its 64th record, E during its overflow
        env.send_event(event(0, 64, 64))
        env.send_event(event(1, 5, 12))
        env.send_event(event(2, 30, 30))
        env.send_event(event(3, 64, 65))
        env.send_event(event(4, 66, 70))
        env.send_event(event(5, 3, 3))
        env.send_service(service_stream(base, 6))
        if policy == "starved":
            await env.cycles(300)
        else:
            await env.wait_sent()
        env.set_policy(EVENT_CHANNEL, "free")
        await settle(env)

        # the summary of D may carry its error bit or not
        result = run_stream(env.items)
        compare_loose(env, result, {base + 3})
        counters = result.registers.counters
        round_number = 1 if policy == "random" else 2
        assert counters["FORMAT_ERRORS"] == 3 * round_number
        assert counters["EMPTY_FIELDS"] == (7 + 1 + 4) * round_number
        cut_b = event_with_tag(env, base + 1)
        cut_e = event_with_tag(env, base + 4)
        assert cut_b.error and not cut_e.error
        fields = unpack_event(event_with_tag(env, base + 3)).fields
        assert [field["kind"] for field in fields].count("empty") == 1 and not fields[-1]["error"]
        env.registers = result.registers
        await env.check_registers()


# mode change at a cut


@cocotb.test()
async def probe_mode_change_at_cut(dut):
    env = ClusterEnv(dut, limit=60000)
    await env.start()
    source = EventSource(env.rng)

    for policy in ("free", "random"):
        env.set_policy(EVENT_CHANNEL, policy, 0.4)
        for mode, sizes in ((0, (20, 10)), (1, (10, 3)), (0, (100, 70)), (1, (100, 70))):
            arrived, count = sizes[1], sizes[0]
            env.send_event(event_stream(source, (20,)))
            env.send_event(source.event(size=arrived, count=count))
            await env.wait_sent()
            await env.until(lambda: not env.sender.uncertain(EVENT_CHANNEL), 4000, "open event taken")
            assert not await env.write(CONTROL_ADDRESS, mode)
            env.send_event(event_stream(source, (5, 0, 64)))
            await env.wait_sent(limit=6000)
            env.set_policy(EVENT_CHANNEL, "free")
            result = await env.check()
            modes = [event.compressed for event in result.events[-5:]]
            assert modes == [not mode, not mode, mode, mode, mode], f"modes {modes} for a change to {mode}"
            env.set_policy(EVENT_CHANNEL, policy, 0.4)
    assert result.registers.counters["FORMAT_ERRORS"] == 8


# counters read and cleared while counting


@cocotb.test()
async def probe_counters_while_counting(dut):
    env = ClusterEnv(dut, limit=60000)
    await env.start()
    source = EventSource(env.rng)
    env.set_policy(EVENT_CHANNEL, "random", 0.6)
    env.send_event(event_stream(source, [env.rng.choice((0, 1, 5, 30, 64, 70)) for _ in range(30)]))
    names = ("EVENTS", "PAYLOAD_WORDS")
    reads = []
    clears = {}
    for number in range(120):
        if number == 80:
            for name in names:
                transfer = await env.transfer(True, COUNTERS[name], 0)
                assert not transfer.slverr
                clears[name] = transfer.cycle
            continue
        name = names[number % 2]
        transfer = await env.transfer(False, COUNTERS[name])
        reads.append((name, transfer.cycle, transfer.data))
    await env.wait_sent()
    env.set_policy(EVENT_CHANNEL, "free")
    result = await env.check(registers=False)

    # counted from the words seen on out_data, allowing for the register and read delays
    words = env.receiver.words[EVENT_CHANNEL]
    cycles = env.receiver.word_cycles[EVENT_CHANNEL]
    counted = {
        "EVENTS": [cycle for cycle, word in zip(cycles, words) if word_type(word) == HEADER],
        "PAYLOAD_WORDS": [cycle for cycle, word in zip(cycles, words) if word_type(word) == RECORD],
    }
    for name, cycle, value in reads:
        since = 0 if cycle <= clears[name] else clears[name]
        low = sum(since + 2 <= seen <= cycle - 2 for seen in counted[name])
        high = sum(since <= seen <= cycle for seen in counted[name])
        assert low <= value <= high, f"{name} read {value} in cycle {cycle}, between {low} and {high} expected"
    assert any(value for _, _, value in reads), "no counter moved while read"
    final = await env.read_registers()
    for name in names:
        low = sum(seen >= clears[name] + 2 for seen in counted[name])
        high = sum(seen >= clears[name] for seen in counted[name])
        assert low <= final[name] <= high, f"{name} {final[name]} after a clear in cycle {clears[name]}"
    for name in ("RECORDS_IN", "CLUSTERS", "RAW_FIELDS", "OVERFLOW_RECORDS", "EMPTY_FIELDS", "FORMAT_ERRORS"):
        assert final[name] == result.registers.counters[name], f"{name} {final[name]}"


# clears against a timed credit error


@cocotb.test()
async def probe_clear_against_credit_error(dut):
    env = ClusterEnv(dut, limit=40000)
    taps = LinkTaps(env)
    await env.start()
    source = EventSource(env.rng)
    env.send_event(event_stream(source, (4,)))
    await env.check()
    sticky = {}
    counted = {}

    for target in ("status", "counter"):
        for distance in (-3, -1, 0, 1, 2, 4, 6):
            await settle(env)
            assert not await env.write(STATUS_ADDRESS, STATUS_CREDIT)
            assert not await env.write(COUNTERS["CREDIT_ERRORS"], 0)
            credit = env.cycle + 12
            taps.extra[credit] = (EVENT_CHANNEL,)
            await until_cycle(env, credit + distance - 2)
            if target == "status":
                transfer = await env.transfer(True, STATUS_ADDRESS, STATUS_CREDIT)
            else:
                transfer = await env.transfer(True, COUNTERS["CREDIT_ERRORS"], 0)
            await env.cycles(6)
            assert (credit, EVENT_CHANNEL) in taps.extra_cycles and transfer.cycle == credit + distance
            status, _ = await env.read(STATUS_ADDRESS)
            errors, _ = await env.read(COUNTERS["CREDIT_ERRORS"])
            if target == "status":
                sticky[distance] = bool(status & STATUS_CREDIT)
                assert errors == 1
            else:
                counted[distance] = errors
                assert status & STATUS_CREDIT

    env.log.info(f"STATUS bit 2 after the write, by distance: {sticky}; CREDIT_ERRORS after the clear: {counted}")

    # a write before the error never clears it
    assert all(sticky[distance] for distance in sticky if distance <= 0), f"STATUS bit 2 by distance {sticky}"
    assert not any(sticky[distance] for distance in sticky if distance >= 4), f"STATUS bit 2 by distance {sticky}"
    assert all(counted[distance] == 1 for distance in counted if distance < 0), f"CREDIT_ERRORS by distance {counted}"
    assert all(counted[distance] in (0, 1) for distance in counted), f"CREDIT_ERRORS by distance {counted}"
    assert all(counted[distance] == 0 for distance in counted if distance >= 4), f"CREDIT_ERRORS by distance {counted}"
    order = [sticky[distance] for distance in sorted(sticky)]
    assert order == sorted(order, reverse=True), f"STATUS bit 2 by distance {sticky}"
    env.send_event(event_stream(source, (4,)))
    await env.check(registers=False)


# errors of both channels together


@cocotb.test()
async def probe_errors_on_both_channels(dut):
    env = ClusterEnv(dut, limit=40000)
    await env.start()
    source = EventSource(env.rng)
    for channel in CHANNELS:
        env.set_policy(channel, "starved")

    # strays behind stalled overflow records
    long_event = source.event(size=70)
    strays = [summary_word(0x99, 1)] + [hit(1, 10 + number, 0) for number in range(5)]
    event_input = long_event + strays + event_stream(source, (4,))
    bad = [header_word(1, 2, 3), summary_word(4, 5), hit(3, 3, 3)]
    service_input = []
    for number in range(24):
        service_input.append(service_stream(number, 1)[0])
        if number % 2:
            service_input.append(bad[number % 3])
    event_rest = await env.feed_until_stalled(EVENT_CHANNEL, event_input)
    service_rest = await env.feed_until_stalled(SERVICE_CHANNEL, service_input)
    flip_held(env, SERVICE_CHANNEL, of_type(SERVICE))
    flip_held(env, SERVICE_CHANNEL, of_type(SERVICE), skip=1)
    flip_held(env, EVENT_CHANNEL, lambda word: word == long_event[2 + CONTEXT_RECORDS + 2])
    env.send_event(event_rest)
    env.send_service(service_rest)
    for channel in CHANNELS:
        env.set_policy(channel, "free")
    result = await env.check()
    counters = result.registers.counters
    assert counters["FORMAT_ERRORS"] == len(strays) + 12
    assert counters["PARITY_ERRORS"] == 3
    assert len(env.receiver.words[SERVICE_CHANNEL]) == 24 - 2


# no joins across the array edges


@cocotb.test()
async def probe_no_wrap(dut):
    env = ClusterEnv(dut, limit=40000)
    await env.start()
    rng = env.rng
    seeds = [(15, 2047), (0, 0), (15, 0), (0, 2047), (15, 1000), (0, 1000), (7, 2047), (7, 0)]
    pairs = []
    joined = []
    for column, region in seeds:
        for column_step in (-1, 0, 1):
            for region_step in (-1, 0, 1):
                if column_step == region_step == 0:
                    continue
                near_column, near_region = column + column_step, region + region_step
                wrapped = (near_column % 16, near_region % 2048)
                if (near_column, near_region) == wrapped:
                    joined.append(((column, region), wrapped))
                else:
                    pairs.append(((column, region), wrapped))
    tag = 0
    expected = []
    for first, second in pairs + joined:
        for order in ((first, second), (second, first)):
            crossing = rng.randrange(512)
            records = [random_hit(rng, column, region, crossing) for column, region in order]
            env.send_event(event_words(tag, crossing, 1, records))
            expected.append((tag, (first, second) in joined))
            tag = (tag + 1) % 256
    result = await env.check()
    assert result.registers.counters["CLUSTERS"] == 2 * len(pairs) * 2 + len(joined) * 2
    events = output_events(env)
    assert len(events) == len(expected)
    for event, (tag, join) in zip(events, expected):
        heads = [field for field in unpack_event(event).fields if field["kind"] == "head"]
        if join:
            assert len(heads) == 1 and bin(heads[0]["mask"]).count("1") == 1, f"event {tag}: {heads}"
        else:
            assert len(heads) == 2 and not any(head["mask"] for head in heads), f"event {tag} joined across an edge"


# overflow and raw records at the context edge


@cocotb.test()
async def probe_overflow_dense(dut):
    env = ClusterEnv(dut, limit=60000)
    await env.start()
    rng = env.rng
    source = EventSource(rng)

    def dense(count):
        def build(crossing, window):
            return [random_hit(rng, 8 + rng.randint(-1, 1), 500 + rng.randint(-1, 1), crossing) for _ in range(count)]
        return build

    def raw_at(count, positions):
        def build(crossing, window):
            records = clustered_hits(rng, count, crossing, window)
            for position in positions:
                records[position] = hit(rng.randrange(16), rng.randrange(2048), crossing, uncorrectable=True)
            return records
        return build

    env.set_policy(EVENT_CHANNEL, "random", 0.4)
    env.set_policy(SERVICE_CHANNEL, "random", 0.4)
    tags = []
    for build in (dense(80), raw_at(64, (63,)), raw_at(65, (63, 64)), dense(65), raw_at(66, (64,)), dense(64)):
        words = source.event(build=build)
        tags.append(words[0] >> 54 & 0xFF)
        env.send_event(words)
        env.send_service(service_stream(len(tags), 2))
    await env.wait_sent()
    for channel in CHANNELS:
        env.set_policy(channel, "free")
    result = await env.check()
    assert result.registers.counters["OVERFLOW_RECORDS"] == 16 + 1 + 1 + 2
    assert result.registers.counters["RAW_FIELDS"] == 1 + 2 + 1
    for tag, overflow in ((tags[0], 16), (tags[3], 1)):
        fields = unpack_event(event_with_tag(env, tag)).fields
        tail = fields[-overflow:]
        assert all(field["kind"] == "head" and field["mask"] == 0 for field in tail), f"overflow fields {tail}"
    fields = unpack_event(event_with_tag(env, tags[2])).fields
    assert [field["kind"] for field in fields[-2:]] == ["raw", "raw"]


# credits and a word in the fall cycle


@cocotb.test()
async def probe_fall_with_credit_and_word(dut):
    env = ClusterEnv(dut, limit=60000)
    taps = LinkTaps(env)
    await env.start()
    source = EventSource(env.rng)

    def falling(cycle):
        return taps.in_ready.get(cycle - 1) and not taps.in_ready[cycle]

    for round_number in range(2):
        await env.until(env.receiver.settled, 200, "output credits returned")
        for channel in CHANNELS:
            env.set_policy(channel, "starved")
        env.send_event(event_stream(source, (30, 64, 10, 70)))
        env.send_service(service_stream(100 * round_number, 30))
        await env.until(lambda: min(env.sender.zero_credit_cycles) >= 30, 5000, "input stalled")
        assert all(len(env.receiver.buffers[channel]) == BUFFER_WORDS for channel in CHANNELS)
        env.set_in_ready(False)
        fall = env.cycle + 1
        taps.pops[fall] = CHANNELS
        channel = CHANNELS[round_number]
        stray = header_word(0xEF, 1, 4) if channel == EVENT_CHANNEL else service_word(2, 0xFF8, 0xBAD)
        taps.word(fall, channel, stray, False, falling)
        await env.cycles(1)
        env.flush_input()
        await env.cycles(3)
        env.set_in_ready(True)
        await env.cycles(4)
        for channel in CHANNELS:
            env.set_policy(channel, "free")
        env.send_event(event_stream(source, (8, 0, 65)))
        env.send_service(service_stream(100 * round_number + 50, 3))
        result = await env.check()
        counters = result.registers.counters
        assert counters["CREDIT_ERRORS"] == 0 and counters["OVERFLOW_ERRORS"] == 0
    assert not any(word_type(word) == SERVICE and word >> 48 & 0xFFF == 0xFF8 for word in env.receiver.words[1])


# writes first after reset


@cocotb.test()
async def probe_first_access_writes(dut):
    env = ClusterEnv(dut, limit=30000)
    await env.start()
    source = EventSource(env.rng)
    env.send_words([hit(1, 1, 1)])
    env.send_event(event_stream(source, (10, 70)))
    await env.check()

    for address, data in ((STATUS_ADDRESS, 0xFFFFFFFF), (COUNTERS["RECORDS_IN"], 0x1234), (STATUS_ADDRESS, 0)):
        env.send_words([hit(1, 1, 1)])
        env.send_event(event_stream(source, (10, 70)))
        await env.cycles(40)
        reset = cocotb.start_soon(env.reset(cycles=3, ready_delay=0))
        await env.cycles(1)
        write = await env.transfer(True, address, data)
        await reset
        assert write.cycle == env.reset_end and not write.slverr, f"write to {address:03x} after reset"
        env.send_event(event_stream(source, (5,)))
        result = await env.check()
        assert result.registers.counters["FORMAT_ERRORS"] == 0


# records placed so that each one is its own cluster
def apart(rng, count, hit_map=None):
    def build(crossing, window):
        records = []
        for number in range(count):
            column, region = 2 * (number % 8), 200 + 3 * (number // 8)
            stamp = (crossing + rng.randrange(window)) % 512
            chosen = rng.randrange(16) | 1 if hit_map is None else hit_map
            records.append(hit(column, region, stamp, chosen, [rng.randrange(16) for _ in range(4)]))
        return records
    return build


def flip(handle, bit):
    handle.value = int(handle.value) ^ (1 << bit)


# a lost last flag ahead of a mode change

FIELD_PLACES = 3
FRAME_BITS = 19
LAST_BIT = 17


def queued_places(dut):
    state = int(dut.u_emitter.u_queue.copy[0].value)
    read_place, count = state >> 2 & 0x3, state & 0x3
    return [(read_place + step) % FIELD_PLACES for step in range(count)]


@cocotb.test()
async def probe_lost_last_before_mode_change(dut):
    env = ClusterEnv(dut, limit=40000)
    await env.start()
    source = EventSource(env.rng)

    for lose_last in (False, True):

        def catch_last():
            frames = dut.u_emitter.u_frames.copy
            width = len(frames[0].value)
            assert width == FIELD_PLACES * FRAME_BITS, f"field queue framing of {width} bits"
            for place in queued_places(dut):
                bit = place * FRAME_BITS + LAST_BIT
                if int(frames[0].value) >> bit & 1:
                    if lose_last:
                        # the checkers of the field and word framing stop here, as the upset is sent unflagged
                        for checker in (dut.u_emitter.u_checker, dut.u_packer.u_checker, dut.u_link_checker):
                            checker.upset_in_flight.value = 1
                        # the flag is voted, so it is cleared in every copy to stand for a flag lost past the vote
                        for copy in range(len(frames)):
                            frames[copy].value = int(frames[copy].value) & ~(1 << bit)
                        env.log.info(f"last flag of the final field cleared at cycle {env.cycle}")
                    return True
            return False

        # 20 head fields of 36 bits leave the last payload word partly filled
        first = source.event(build=apart(env.rng, 20, hit_map=0b0001))
        encoded = encode_event(first[0], first[1], first[2:])
        assert sum(width for _, width in encoded.fields) % PAYLOAD_BITS, "the last payload word is full"
        env.send_event(first)
        await env.until(catch_last, 2000, "final field of the event in the field queue")
        await settle(env)
        expected = run_stream(env.items).event_words
        seen = env.receiver.words[EVENT_CHANNEL]
        if lose_last:
            report = difference("event", expected[:-1], seen)
            assert report is None, f"before the next header, all but the last payload word expected: {report}"
        else:
            report = difference("event", expected, seen)
            assert report is None, f"event sent without a flip: {report}"

        # the change waits only for whole words
        assert not await env.write(CONTROL_ADDRESS, 0)
        env.send_event(source.event(build=apart(env.rng, 6)))
        await env.wait_sent()
        await env.until(lambda: not env.sender.uncertain(EVENT_CHANNEL), 2000, "header of the bypassed event taken")
        result = await env.check()
        modes = [event.compressed for event in output_events(env)[-2:]]
        assert modes == [True, False], f"compressed flags {modes} across the change to bypass"
        assert [event.compressed for event in result.events[-2:]] == [True, False]

        assert not await env.write(CONTROL_ADDRESS, 1)
        env.send_event(source.event(size=3))
        result = await env.check()
        assert output_events(env)[-1].compressed


# seed key and stored record of one head both failing

SEED_PARITY_BIT = 25
STORE_CONTEXT_SLOTS = 640
STORE_POSITIONS = 9
SEED_POSITION = 8
FIRST_TOT_BIT = 9
FIELD_ERROR_BIT = 2
COMPLETE, DRAINING = 2, 3


def with_head_error(event, head):
    encoded = encode_event(event.header, event.summary, event.records, event.cut, event.header_parity,
                           event.summary_parity)
    fields = list(encoded.fields)
    heads = [index for index, (value, _) in enumerate(fields) if value & 0x3 == KIND_HEAD]
    value, width = fields[heads[head]]
    fields[heads[head]] = (value | 1 << FIELD_ERROR_BIT, width)
    return encoded.words[:2] + pack_fields(fields)


@cocotb.test()
async def probe_head_double_parity(dut):
    env = ClusterEnv(dut, limit=40000)
    env.set_policy(EVENT_CHANNEL, "starved")
    await env.start()
    source = EventSource(env.rng)
    flagged = {}
    added_errors = 0
    seed = 5

    for flip_store in (True, False):

        # the target waits complete while the first event drains
        env.set_policy(EVENT_CHANNEL, "starved")
        draining = source.event(build=apart(env.rng, 40))
        target = source.event(build=apart(env.rng, 8))
        env.send_event(draining + target)
        await env.wait_sent()
        await env.until(lambda: not env.sender.uncertain(EVENT_CHANNEL), 2000, "both events taken")
        await env.cycles(16)
        ownership = int(dut.u_finder.u_ownership.copy[0].value)
        states = [ownership >> (2 * context) & 0x3 for context in range(2)]
        assert sorted(states) == [COMPLETE, DRAINING], f"context states {states} with the output stalled"
        context = states.index(COMPLETE)

        # the store layout puts the seed's own record at position 8
        seed_word = target[2 + seed]
        key = dut.u_finder.seed_table[context][seed]
        stored = dut.u_finder.u_store.memory[context * STORE_CONTEXT_SLOTS + seed * STORE_POSITIONS + SEED_POSITION]
        key_value, stored_value = int(key.value), int(stored.value)
        region = record_region(word_record(seed_word))
        assert (key_value >> 19 & 0xF, key_value >> 8 & 0x7FF) == (word_column(seed_word), region), (
            f"seed key {key_value:07x} is not at seed {seed} of context {context}")
        assert stored_value & ((1 << 44) - 1) == word_column(seed_word) << 40 | word_record(seed_word), (
            f"store word {stored_value:012x} is not the record of seed {seed} of context {context}")

        flip(key, SEED_PARITY_BIT)
        if flip_store:
            # the head carries the stored ToT, so the model gets the flipped record
            flip(stored, FIRST_TOT_BIT)
            item = next(item for item in reversed(env.items) if isinstance(item, Word) and item.word == seed_word)
            item.word ^= 1 << FIRST_TOT_BIT
        added_errors += 2 if flip_store else 1
        tag = header_tag(target[0])
        flagged[tag] = seed
        env.set_policy(EVENT_CHANNEL, "free")
        await settle(env)

        result = run_stream(env.items)
        expected = []
        for event in result.events:
            event_tag = header_tag(event.header)
            expected += with_head_error(event, flagged[event_tag]) if event_tag in flagged else event.words
        report = difference("event", expected, env.receiver.words[EVENT_CHANNEL])
        assert report is None, f"output differs from the model with head {seed} flagged: {report}"
        fields = unpack_event(event_with_tag(env, tag)).fields
        errors = [index for index, field in enumerate(fields) if field["error"]]
        assert errors == [seed], f"fields with their error bit: {errors}"
        result.registers.counters["PARITY_ERRORS"] += added_errors
        result.registers.sticky |= STATUS_PARITY
        env.registers = result.registers
        await env.check_registers()


# overflow records held in the receiver at a fall of in_ready


@cocotb.test()
async def probe_overflow_waits_in_receiver(dut):
    env = ClusterEnv(dut, limit=40000)
    env.set_policy(EVENT_CHANNEL, "starved")
    await env.start()
    source = EventSource(env.rng)
    taken = 2 + CONTEXT_RECORDS

    for size, following in ((80, 0), (66, 10)):
        env.set_policy(EVENT_CHANNEL, "starved")
        long_event = source.event(size=size)
        stream = long_event + (source.event(size=following) if following else [])
        start = env.sender.sent[EVENT_CHANNEL]
        env.send_event(stream)

        def stalled():
            words_in = env.sender.sent[EVENT_CHANNEL] - start
            return words_in >= taken and env.sender.zero_credit_cycles[EVENT_CHANNEL] >= 200

        # words past the 64th record stay in the receiver
        await env.until(stalled, 5000, "input stalled behind the context")
        sent = env.sender.sent[EVENT_CHANNEL] - start
        held = [int(handle.value) & WORD_MASK for handle in held_words(dut, EVENT_CHANNEL)]
        assert sent == taken + BUFFER_WORDS, f"{sent} words of {len(stream)} taken in, {taken + BUFFER_WORDS} expected"
        assert held == stream[taken:taken + BUFFER_WORDS], "the receiver does not hold the words after the 64th record"

        env.flush_input()
        env.set_in_ready(False)
        await env.cycles(4)
        env.set_in_ready(True)
        await env.cycles(12)
        env.set_policy(EVENT_CHANNEL, "free")
        await env.check()
        out = event_with_tag(env, header_tag(long_event[0]))
        unpacked = unpack_event(out)
        assert not unpacked.problems, unpacked.problems[:4]
        assert len(unpacked.fields) == size and not out.error
        tail = unpacked.fields[CONTEXT_RECORDS:]
        assert all(field["kind"] == "empty" and not field["error"] for field in tail), f"fields past the 64th {tail}"
        if following:
            assert not any(event.tag == header_tag(stream[len(long_event)]) for event in output_events(env))

    env.send_event(event_stream(source, (5, 70)))
    await env.check()


# one mask bit of a waiting seed key flipped

MASK_FIELD_SHIFT = 20
STORE_DATA_BITS = 45
UPSET_SEED = 1
UPSET_SEED_MASK = 0b0101_0010

# (column, region, stamp offset), seeds first, so that the seed at (8, 1100) is seed 1 and holds
# members at mask bits 1, 4 and 6
MASK_SEEDS = ((3, 1000, 1), (8, 1100, 2), (12, 1200, 0))
MASK_MEMBERS = ((8, 1101, 2), (4, 1000, 1), (9, 1100, 2), (7, 1100, 2), (13, 1201, 0))
PRIMER_SEEDS = ((10, 700, 0), (2, 600, 0))


def placed(rng, crossing, positions):
    return [random_hit(rng, column, region, (crossing + offset) % 512) for column, region, offset in positions]


def even_parity(value):
    return bin(value).count("1") % 2 == 0


def outline(event):
    return [(field["kind"], field["error"]) for field in unpack_event(event).fields]


def with_mask_upset(event, seed, mask, added):
    encoded = encode_event(event.header, event.summary, event.records, event.cut, event.header_parity,
                           event.summary_parity)
    fields = list(encoded.fields)
    start = [index for index, (value, _) in enumerate(fields) if value & 0x3 == KIND_HEAD][seed]
    value, width = fields[start]
    stored_bits = [bit for bit in range(8) if value >> MASK_FIELD_SHIFT >> bit & 1]
    members = dict(zip(stored_bits, fields[start + 1:start + 1 + len(stored_bits)]))
    members.update(added)
    head = value & ~(0xFF << MASK_FIELD_SHIFT) | mask << MASK_FIELD_SHIFT | 1 << FIELD_ERROR_BIT
    sent = [(head, width)] + [members[bit] for bit in range(8) if mask >> bit & 1]
    fields[start:start + 1 + len(stored_bits)] = sent

    # the emitter stops at the announced count, or fills it with flagged empty fields
    announced = summary_count(event.summary)
    fields = fields[:announced] + [empty_field(error=True)] * (announced - len(fields))
    return encoded.words[:2] + pack_fields(fields)


async def mask_upset(dut, bit, raw):
    env = ClusterEnv(dut, limit=40000)
    await env.start()
    source = EventSource(env.rng)
    rng = env.rng
    added = not UPSET_SEED_MASK >> bit & 1

    async def hold(words):
        env.set_policy(EVENT_CHANNEL, "starved")
        env.send_event(words)
        await env.wait_sent()
        await env.until(lambda: not env.sender.uncertain(EVENT_CHANNEL), 2000, "events taken")
        await env.cycles(16)
        ownership = int(dut.u_finder.u_ownership.copy[0].value)
        states = [ownership >> (2 * context) & 0x3 for context in range(2)]
        assert sorted(states) == [COMPLETE, DRAINING], f"context states {states} with the output stalled"
        return states.index(COMPLETE)

    # both contexts keep a member at the new bit of seed 1, from a seed elsewhere
    stale = None
    if added:
        column_step, region_step = MASK_STEPS[bit]
        column, region, offset = PRIMER_SEEDS[UPSET_SEED]
        crossing = source.take()[1]
        primer = placed(rng, crossing, PRIMER_SEEDS + ((column + column_step, region + region_step, offset),))
        stale = primer[-1]

        # enough heads behind it to fill the output credits, so the second primer waits complete
        primer += apart(rng, 40)(crossing, 4)
        primers = [event_words(source.take()[0], crossing, 4, primer) for _ in range(2)]
        await hold(primers[0] + primers[1])
        env.set_policy(EVENT_CHANNEL, "free")
        await env.check()

    # the target waits complete while the event before it drains
    tag, crossing = source.take()
    records = placed(rng, crossing, MASK_SEEDS + MASK_MEMBERS)
    if raw:
        records.insert(5, hit(5, 300, crossing, uncorrectable=True))
    target = event_words(tag, crossing, 4, records)
    context = await hold(source.event(build=apart(rng, 40)) + target)

    key = dut.u_finder.seed_table[context][UPSET_SEED]
    key_value = int(key.value)
    seed_word = target[2 + UPSET_SEED]
    place = (word_column(seed_word), record_region(word_record(seed_word)), UPSET_SEED_MASK)
    assert (key_value >> 19 & 0xF, key_value >> 8 & 0x7FF, key_value & 0xFF) == place and even_parity(key_value), (
        f"seed key {key_value:07x} of seed {UPSET_SEED} in context {context}, expected at {place}")
    if added:
        address = context * STORE_CONTEXT_SLOTS + UPSET_SEED * STORE_POSITIONS + bit
        slot = int(dut.u_finder.u_store.memory[address].value)
        kept = slot & ((1 << STORE_DATA_BITS) - 1) == word_column(stale) << 40 | word_record(stale)
        assert kept and even_parity(slot), (
            f"store word {slot:012x} at {address} is not the member left there by the earlier event")

    flip(key, bit)
    env.log.info(f"mask bit {bit} of seed {UPSET_SEED} in context {context} flipped at cycle {env.cycle}")
    env.set_policy(EVENT_CHANNEL, "free")
    env.send_event(source.event(size=6))
    await settle(env)

    # expected output
    result = run_stream(env.items)
    mask = UPSET_SEED_MASK ^ 1 << bit
    extra = {}
    if added:
        record = word_record(stale)
        extra[bit] = member_field(record_hit_map(record), record_tots(record), error=True)
    expected = []
    model_payload = 0
    for event in result.events:
        if header_tag(event.header) == tag:
            model_payload = len(event.words) - 2
            target_words = with_mask_upset(event, UPSET_SEED, mask, extra)
            expected += target_words
        else:
            expected += event.words

    problems = []
    seen = event_with_tag(env, tag)
    wanted, _ = split_events(target_words)
    if outline(seen) != outline(wanted[0]):
        problems.append(f"fields (kind, error) {outline(seen)}, expected {outline(wanted[0])}")
    if seen.summary != target_words[1]:
        problems.append(f"summary {seen.summary:016x}, expected {target_words[1]:016x}")
    report = difference("event", expected, env.receiver.words[EVENT_CHANNEL])
    if report:
        problems.append(f"output differs from the model with mask bit {bit} of seed {UPSET_SEED} flipped: {report}")
    assert not problems, "; ".join(problems)

    registers = result.registers
    registers.count("PARITY_ERRORS")
    registers.count("EMPTY_FIELDS", 0 if added else 1)
    registers.counters["PAYLOAD_WORDS"] += len(target_words) - 2 - model_payload
    registers.sticky |= STATUS_PARITY
    env.registers = registers
    await env.check_registers()


@cocotb.test()
async def probe_mask_bit_cleared(dut):
    await mask_upset(dut, 4, raw=True)


@cocotb.test()
async def probe_mask_bit_set(dut):
    await mask_upset(dut, 2, raw=False)
