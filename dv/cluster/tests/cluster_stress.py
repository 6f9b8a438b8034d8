import random
import zlib

import cocotb

from cluster_env import ClusterEnv, held_words, register_differences
from cluster_link import LinkError
from cluster_stimulus import EventSource, clustered_hits, event_stream, event_words, hit, random_hit, service_stream
from khb_cluster_model import (
    CONTEXT_RECORDS,
    CONTROL_ADDRESS,
    COUNTERS,
    EVENT_CHANNEL,
    SERVICE_CHANNEL,
    STATUS_ADDRESS,
    STATUS_COMPRESSED,
    STATUS_PENDING,
    Dropped,
    Fall,
    Word,
    candidates,
    header_word,
    run_stream,
    service_word,
    summary_word,
    word_type,
)

CHANNELS = (EVENT_CHANNEL, SERVICE_CHANNEL)
BUFFER_WORDS = 8
WORD_MASK = (1 << 64) - 1
PARITY_BIT = 64
READING_BUDGET = 400

# parser frame states of the overflow path
OVERFLOW_STATES = (3, 5)


def named_seed(name):
    return zlib.crc32(f"cluster_stress/{name}".encode())


def started_env(dut, name, limit):
    seed = named_seed(name)
    env = ClusterEnv(dut, seed=seed, limit=limit)
    return env, random.Random(seed)


def frame_state(dut):
    return int(dut.u_parser.u_frame.copy[0].value) >> 29 & 0x7


def frame_taken(dut):
    return int(dut.u_parser.u_frame.copy[0].value) >> 11 & 0x1FF


def mode_in_force(dut):
    return int(dut.u_parser.u_mode.copy[0].value) & 1


def readings(items):
    total = 1
    for item in items:
        if isinstance(item, Fall):
            total *= (item.uncertain_event + 1) * (item.uncertain_service + 1)
        elif hasattr(item, "uncertain") and item.uncertain:
            total *= item.uncertain + 1
    return total


def grant_cycles(env, channel, since):
    return [cycle for cycle, pulse_channel, _ in env.sender.pulses if pulse_channel == channel and cycle >= since]


def assert_credit_start(env):
    rise = env.sender.rise_cycle
    for channel in CHANNELS:
        seen = grant_cycles(env, channel, rise)[:BUFFER_WORDS]
        expected = list(range(rise + 1, rise + 1 + BUFFER_WORDS))
        assert seen == expected, f"channel {channel} credits in cycles {seen}, in_ready rose in {rise}"


# a word on the input in the cycle in_ready falls, dropped without a count
class FallTap:
    def __init__(self, env):
        self.word = None
        self.driven = 0
        sender = env.sender
        drive = sender.drive

        def drive_with_word(cycle, in_reset):
            before = sender.ready_now
            drive(cycle, in_reset)
            if self.word is None or in_reset or not before or sender.ready_now:
                return
            if sender.drive_valid:
                raise LinkError(f"cycle {cycle}: the sender already drives a word")
            channel, word = self.word
            self.word = None
            sender.drive_valid, sender.drive_channel, sender.drive_data = 1, channel, word
            sender.items.append(Dropped(channel, word, counted=False))
            self.driven += 1

        sender.drive = drive_with_word


async def drop_in_ready(env, tap, low_cycles, word=None):
    tap.word = word
    env.set_in_ready(False)
    await env.cycles(low_cycles)
    assert tap.word is None, "the word planned for the fall cycle was not driven"
    env.set_in_ready(True)
    await env.cycles(2)


async def settle(env, quiet=40, limit=30000):
    for channel in CHANNELS:
        env.set_policy(channel, "free")
    await env.wait_sent(limit=limit)

    def quiet_now():
        popped = not any(env.sender.uncertain(channel) for channel in CHANNELS)
        return popped and env.cycle - env.last_output >= quiet and env.receiver.settled()

    await env.until(quiet_now, limit, "input popped and output settled")


# the model gets the held word as the receiver will read it. The first held word is left alone because
# its pop may already be under way, and a word held twice because the model could not tell the two apart.
def flip_held(env, channel, choose, bit=PARITY_BIT):
    handles = held_words(env.dut, channel)
    held = [int(handle.value) & WORD_MASK for handle in handles]
    for handle in handles[1:]:
        stored = int(handle.value)
        word = stored & WORD_MASK
        if not choose(word) or held.count(word) > 1:
            continue
        item = next(
            (item for item in reversed(env.items)
             if isinstance(item, Word) and item.channel == channel and item.word == word and not item.parity_error),
            None,
        )
        if item is None:
            continue
        handle.value = stored ^ (1 << bit)
        item.word = (word ^ (1 << bit)) & WORD_MASK
        item.parity_error = True
        return word
    return None


# A word dropped at a fall and a malformed word taken and dropped by the format checks leave the same
# output, so the counters decide between the readings of the markers that give the observed output.
async def check_readings(env):
    open_items = list(env.items)
    result = await env.check(registers=False)
    seen = await env.read_registers()
    wrong = register_differences(result.registers, seen, env.status_started)
    if not wrong:
        return result
    observed = (env.receiver.words[EVENT_CHANNEL], env.receiver.words[SERVICE_CHANNEL])
    for choices, items in candidates(open_items):
        other = run_stream(items)
        if (other.event_words, other.service_words) != observed:
            continue
        if not register_differences(other.registers, seen, env.status_started):
            env.log.info(f"uncertain markers read again as {choices} for the counters")
            env.items[:] = items
            return other
    raise AssertionError("registers differ from the model: " + ", ".join(wrong))


# in_ready falls while a mode change waits for the contexts to empty


@cocotb.test()
async def stress_fall_pending_switch(dut):
    env, rng = started_env(dut, "stress_fall_pending_switch", 120000)
    tap = FallTap(env)
    await env.start()
    source = EventSource(rng)
    mode = 1
    headers = 0

    for round_number in range(16):
        env.set_policy(EVENT_CHANNEL, "starved")
        sizes = [rng.choice((20, 40, 64, 70, 130)) for _ in range(2)] + [rng.choice((5, 9, 64, 100))] * 3
        rest = await env.feed_until_stalled(EVENT_CHANNEL, event_stream(source, sizes))
        mode ^= 1
        assert not await env.write(CONTROL_ADDRESS, mode)
        await env.cycles(rng.randint(1, 30))
        data, _ = await env.read(STATUS_ADDRESS)
        assert data & STATUS_PENDING, f"round {round_number}: STATUS {data:#x} with the change held by two contexts"

        # the waiting header and the words behind it are dropped, a header at the fall among them
        word = (EVENT_CHANNEL, header_word(0xD0 + round_number, 7, 4)) if round_number % 2 else None
        headers += int(word is not None)
        await drop_in_ready(env, tap, rng.randint(1, 12), word)
        data, _ = await env.read(STATUS_ADDRESS)
        assert data & STATUS_PENDING, f"round {round_number}: STATUS {data:#x}, the change was lost with the fall"
        assert mode_in_force(dut) != mode

        # a slowed output with the rest of the broken stream, then a second fall while the change lands
        env.set_policy(EVENT_CHANNEL, "random", rng.uniform(0.2, 0.8))
        env.send_event(rest)
        env.send_service(service_stream(round_number * 8, 4))
        env.send_event(event_stream(source, (3, 0, 66)))
        if round_number % 3 == 2:
            await env.until(lambda: mode_in_force(dut) == mode, 20000, "mode change applied")
            await drop_in_ready(env, tap, rng.randint(1, 5), (EVENT_CHANNEL, header_word(0xC0, 9, 2)))
            headers += 1
            env.send_event(event_stream(source, (2,)))
        await settle(env)
        result = await env.check()
        assert result.events[-1].compressed == bool(mode), f"round {round_number}: last event not in mode {mode}"
    assert tap.driven == headers


# in_ready falls while the records past 64 wait or pass


@cocotb.test()
async def stress_fall_overflow(dut):
    env, rng = started_env(dut, "stress_fall_overflow", 150000)
    tap = FallTap(env)
    await env.start()
    source = EventSource(rng)
    falls = {"waiting": 0, "passing": 0}

    for round_number in range(30):
        size = rng.choice((65, 70, 128, 200, 256))
        count = size + rng.choice((0, 0, 3))
        policy = ("free", "random", "starved")[round_number % 3]
        env.set_policy(EVENT_CHANNEL, policy, 0.3)
        env.set_policy(SERVICE_CHANNEL, "random", 0.5)
        env.send_event(source.event(size=size, count=count))
        env.send_event(event_stream(source, (rng.choice((0, 1, 64)), 5)))
        env.send_service(service_stream(round_number * 10, 6))
        await env.until(lambda: frame_state(dut) in OVERFLOW_STATES, 5000, "overflow records expected")
        await env.cycles(rng.randint(0, 40 if policy != "starved" else 200))
        falls["waiting" if policy == "starved" else "passing"] += 1

        # every other fall has a header of the next event in its cycle
        word = (EVENT_CHANNEL, header_word(0xA0 + round_number, 100, 4)) if round_number % 2 else None
        await drop_in_ready(env, tap, rng.randint(1, 10), word)
        env.flush_input()
        env.set_policy(EVENT_CHANNEL, "random", 0.6)
        env.send_event(event_stream(source, (rng.choice((1, 65, 256)), 2)))
        await settle(env)
        await env.check()
    env.log.info(f"falls in the overflow: {falls}")


# reset in mid-traffic, an access in the first cycle after it, and the two output channels starved in turn

FIRST_ACCESSES = (
    (False, STATUS_ADDRESS, 0),
    (True, CONTROL_ADDRESS, 0),
    (False, COUNTERS["RECORDS_IN"], 0),
    (True, STATUS_ADDRESS, 0xFFFFFFFF),
    (True, CONTROL_ADDRESS, 1),
    (True, COUNTERS["EVENTS"], 0),
)


@cocotb.test()
async def stress_reset_starved_apart(dut):
    env, rng = started_env(dut, "stress_reset_starved_apart", 150000)
    await env.start()
    source = EventSource(rng)
    plans = [
        ("starved", "free", "free", "starved"),
        ("free", "starved", "starved", "free"),
        ("starved", "random", "random", "starved"),
        ("random", "starved", "starved", "starved"),
        ("starved", "starved", "free", "random"),
        ("random", "random", "starved", "free"),
    ]
    for round_number, (event_before, service_before, event_after, service_after) in enumerate(plans * 2):
        env.set_policy(EVENT_CHANNEL, event_before, 0.3)
        env.set_policy(SERVICE_CHANNEL, service_before, 0.3)
        env.send_event(event_stream(source, (30, 256, 0, 1, 70, 12)))
        env.send_service(service_stream(round_number * 40, 30))
        await env.cycles(rng.randint(60, 500))

        reset = cocotb.start_soon(env.reset(cycles=rng.randint(2, 6), ready_delay=rng.choice((0, 0, 3))))
        await env.cycles(1)
        write, address, data = FIRST_ACCESSES[round_number % len(FIRST_ACCESSES)]
        first = await env.transfer(write, address, data)
        env.set_policy(EVENT_CHANNEL, event_after, 0.3)
        env.set_policy(SERVICE_CHANNEL, service_after, 0.3)
        await reset
        assert first.cycle == env.reset_end, f"access done in cycle {first.cycle}, reset ended in {env.reset_end}"
        assert not first.slverr
        if not write:
            want = STATUS_COMPRESSED if address == STATUS_ADDRESS else 0
            assert first.data == want, f"{address:03x} reads {first.data:#x} in the first cycle after reset"

        # new traffic meets the credit start on both links
        env.send_event(event_stream(source, (1, 0, 256, 3)))
        env.send_service(service_stream(round_number * 40 + 30, 12))
        await env.cycles(40)
        assert_credit_start(env)
        await env.cycles(rng.randint(100, 400))
        for channel, policy in ((EVENT_CHANNEL, event_after), (SERVICE_CHANNEL, service_after)):
            if policy == "starved":
                sent = len(env.receiver.words[channel])
                assert sent == 0, f"round {round_number}: {sent} words on starved channel {channel} after reset"
        for channel, policy in ((EVENT_CHANNEL, event_after), (SERVICE_CHANNEL, service_after)):
            if policy == "free":
                assert env.receiver.words[channel], f"round {round_number}: nothing on free channel {channel}"

        # the starved channel is released later than the other one
        if "starved" in (event_after, service_after) and event_after != service_after:
            for channel in CHANNELS:
                if env.receiver.policy[channel][0] != "starved":
                    env.set_policy(channel, "free")
            await env.cycles(rng.randint(50, 300))
        await settle(env)
        await env.check()


# empty, one-record and 256-record events back to back behind a flood of service words


@cocotb.test()
async def stress_sizes_service_flood(dut):
    env, rng = started_env(dut, "stress_sizes_service_flood", 150000)
    await env.start()
    source = EventSource(rng)
    policies = (("free", "free"), ("random", "free"), ("free", "random"), ("random", "random"))
    for round_number, (event_policy, service_policy) in enumerate(policies):
        env.set_policy(EVENT_CHANNEL, event_policy, 0.5)
        env.set_policy(SERVICE_CHANNEL, service_policy, 0.5)
        sizes = [rng.choice((0, 0, 1, 1, 256)) for _ in range(24)] + [256, 0, 256, 1, 0, 0, 1]
        env.send_service(service_stream(round_number * 1000, 300))
        env.send_event(event_stream(source, sizes))
        await env.wait_sent(limit=60000)
        await settle(env)
        result = await env.check()
        assert result.registers.counters["OVERFLOW_RECORDS"] > 0

    # every service word of the floods left
    assert len(env.receiver.words[SERVICE_CHANNEL]) == 4 * 300


@cocotb.test()
async def stress_sizes_back_to_back(dut):
    env, rng = started_env(dut, "stress_sizes_back_to_back", 100000)
    await env.start()
    source = EventSource(rng)
    for policy in ("free", "random"):
        env.set_policy(EVENT_CHANNEL, policy, 0.5)
        sizes = [rng.choice((0, 0, 1, 1, 256)) for _ in range(24)] + [256, 0, 256, 1, 0, 0, 1]
        env.send_event(event_stream(source, sizes))
        await settle(env)
        await env.check()


# malformed input at a hand-over and among the overflow records

# words to insert at the chosen point of the event stream, and the service words sent there
def malformed_words(kind, rng, source):
    if kind == "stray_record":
        return [hit(rng.randrange(16), rng.randrange(2048), 0)], []
    if kind == "stray_summary":
        return [summary_word(0x5A, rng.randint(0, 3))], []
    if kind == "service_on_event":
        return [service_word(1, 0x100, 0xFEED)], []
    if kind == "header_only":
        return source.event(size=2)[:1], []
    if kind == "record_before_summary":
        words = source.event(size=4)
        return words[:1] + words[2:3] + words[1:2] + words[3:], []
    if kind == "event_on_service":
        return [], [header_word(0x11, 2, 3), summary_word(0x11, 1), hit(1, 1, 1)]
    raise ValueError(kind)


MALFORMED = ("stray_record", "stray_summary", "service_on_event", "header_only", "record_before_summary",
             "event_on_service")


async def send_with_insert(env, words, position, inserted, service_inserted):
    env.send_event(words[:position])
    if service_inserted:
        await env.until(lambda: len(env.sender.queues[EVENT_CHANNEL]) <= 1, 20000, "insert point")
        env.send_service(service_inserted)
    env.send_event(inserted + words[position:])


@cocotb.test()
async def stress_malformed_at_handover(dut):
    env, rng = started_env(dut, "stress_malformed_at_handover", 150000)
    await env.start()
    source = EventSource(rng)

    for policy in ("free", "random"):
        for kind in MALFORMED:
            for last in (1, 40, 64):
                env.set_policy(EVENT_CHANNEL, policy, 0.4)

                # the emitter is busy with a full context when the next one is complete
                busy = source.event(size=64)
                subject = source.event(size=last)
                after = event_stream(source, (rng.choice((0, 3, 64)),))
                inserted, service_inserted = malformed_words(kind, rng, source)
                stream = busy + subject + after
                await send_with_insert(env, stream, len(busy) + len(subject), inserted, service_inserted)
                await settle(env)
                await env.check()

        # a cut and a count short of the records at the same point
        for last in (1, 40, 63, 65, 130):
            env.set_policy(EVENT_CHANNEL, policy, 0.4)
            env.send_event(source.event(size=64))
            env.send_event(source.event(size=last, count=last + rng.randint(1, 3)))
            env.send_event(source.event(size=last, count=max(0, last - rng.randint(1, 3))))
            env.send_event(event_stream(source, (2,)))
            await settle(env)
            await env.check()


@cocotb.test()
async def stress_malformed_in_overflow(dut):
    env, rng = started_env(dut, "stress_malformed_in_overflow", 150000)
    await env.start()
    source = EventSource(rng)

    for policy in ("free", "random"):
        for kind in MALFORMED + ("record_past_count",):
            for point in (CONTEXT_RECORDS + 1, CONTEXT_RECORDS + 9, 199):
                env.set_policy(EVENT_CHANNEL, policy, 0.4)
                env.set_policy(SERVICE_CHANNEL, "random", 0.5)
                long_event = source.event(size=200)
                if kind == "record_past_count":
                    inserted, service_inserted = [hit(3, 3, 3)], []
                else:
                    inserted, service_inserted = malformed_words(kind, rng, source)
                stream = long_event + event_stream(source, (5,))
                env.send_service(service_stream(point, 3))
                await send_with_insert(env, stream, 2 + point, inserted, service_inserted)
                await settle(env)
                await env.check()

    # held overflow records and a held header behind them fail their parity check
    for target, size in (("overflow", 90), ("header", 66)):
        env.set_policy(EVENT_CHANNEL, "starved")
        long_event = source.event(size=size)
        next_event = source.event(size=4)
        rest = await env.feed_until_stalled(EVENT_CHANNEL, long_event + next_event + event_stream(source, (7,)))
        if target == "overflow":
            flipped = flip_held(env, EVENT_CHANNEL, lambda word: word in long_event[2 + CONTEXT_RECORDS:])
        else:
            flipped = flip_held(env, EVENT_CHANNEL, lambda word: word == next_event[0])
        assert flipped is not None, f"no {target} word held in the receiver"
        env.send_event(rest)
        await settle(env)
        result = await env.check()
    assert result.registers.counters["PARITY_ERRORS"] == 2


# random streams with every knob at once


class Storm:
    def __init__(self, env, rng, tap):
        self.env = env
        self.rng = rng
        self.tap = tap
        self.source = EventSource(rng)
        self.mode = 1
        self.seen = dict.fromkeys(
            ("fall", "fall_overflow", "fall_pending", "fall_header", "switch", "parity", "no_credit",
             "malformed", "starved"), 0)

    def records(self, crossing, window, size):
        rng = self.rng
        records = clustered_hits(rng, size, crossing, window, spread=rng.choice((0.5, 1.0)))
        for index in range(size):
            if rng.random() < 0.05:
                column, region = rng.randrange(16), rng.randrange(2048)
                if rng.random() < 0.5:
                    records[index] = hit(column, region, crossing, uncorrectable=True)
                else:
                    records[index] = random_hit(rng, column, region, crossing + window + rng.randrange(1, 400))
        return records

    def event(self):
        rng = self.rng
        size = rng.choice((0, 0, 1, 1, 2, 7, 30, 63, 64, 65, 100, 256))
        self.source.window = rng.randint(1, 4)
        count = None
        kind = rng.random()

        # a cut or a count short of the records, never a cut at exactly 64 records taken
        if kind < 0.06 and size != CONTEXT_RECORDS:
            count = size + rng.randint(1, 3)
        elif kind < 0.1 and size:
            count = size - rng.randint(1, min(size, 3))
        words = self.source.event(build=lambda crossing, window: self.records(crossing, window, size), count=count)
        if count is not None:
            self.seen["malformed"] += 1
        if rng.random() < 0.08:
            kind = rng.choice(MALFORMED[:5])
            inserted, _ = malformed_words(kind, rng, self.source)
            place = rng.randint(0, len(words))
            if kind in ("header_only", "record_before_summary") and place == 2 + CONTEXT_RECORDS < len(words):
                place += 1
            words[place:place] = inserted
            self.seen["malformed"] += 1
        return words

    def service(self):
        rng = self.rng
        words = [service_word(rng.choice((1, 2)), rng.randrange(0, 0x400, 4), rng.getrandbits(32))
                 for _ in range(rng.randint(1, 6))]
        if rng.random() < 0.1:
            words.insert(rng.randrange(len(words) + 1), rng.choice((header_word(1, 2, 3), summary_word(2, 1))))
            self.seen["malformed"] += 1
        return words

    async def feed(self, channel, words, gap_chance):
        env = self.env
        rng = self.rng
        queue = env.sender.queues[channel]
        while words:
            burst = rng.randint(1, 24)
            env.sender.queue(channel, words[:burst])
            del words[:burst]
            while len(queue) > 1:
                await env.cycles(1)
            if rng.random() < gap_chance:
                await env.cycles(rng.randint(1, 20))

    def budget(self, factor):
        return readings(self.env.items) * factor <= READING_BUDGET

    async def fall(self, trigger):
        env = self.env
        rng = self.rng
        dut = env.dut
        # past the 65th record the context has certainly left, so the cut reaches only the overflow
        if trigger == "overflow":
            try:
                await env.until(lambda: frame_state(dut) in OVERFLOW_STATES and frame_taken(dut) > CONTEXT_RECORDS,
                                3000, "overflow")
            except AssertionError:
                return
        sender = env.sender
        factor = (sender.uncertain(EVENT_CHANNEL) + 3) * (sender.uncertain(SERVICE_CHANNEL) + 3)
        if not self.budget(factor):
            return
        pending = mode_in_force(dut) != self.mode
        overflow = frame_state(dut) in OVERFLOW_STATES
        word = None
        if rng.random() < 0.5:
            word = (EVENT_CHANNEL, header_word(0xE0 | rng.randrange(16), rng.randrange(512), 4))
            self.seen["fall_header"] += 1
        await drop_in_ready(env, self.tap, rng.randint(1, 15), word)
        self.seen["fall"] += 1
        self.seen["fall_pending"] += int(pending)
        self.seen["fall_overflow"] += int(overflow)

    async def switch(self):
        env = self.env
        if not self.budget(env.sender.uncertain(EVENT_CHANNEL, slack=2) + 4):
            return
        self.mode ^= 1
        assert not await env.write(CONTROL_ADDRESS, self.mode)
        self.seen["switch"] += 1

    async def stalled(self, channel, limit):
        env = self.env
        start = env.cycle
        while env.cycle - start < limit:
            if env.sender.credits[channel] == 0 and env.sender.zero_credit_cycles[channel] >= 20:
                return True
            await env.cycles(1)
        return False

    async def parity(self):
        env = self.env
        rng = self.rng
        starved = [channel for channel in CHANNELS if env.receiver.policy[channel][0] == "starved"]
        channel = rng.choice(starved or CHANNELS)
        if not await self.stalled(channel, 400):
            return
        kind = rng.choice((0, 1, 2, 3))
        if self.rng.random() < 0.5:
            flipped = flip_held(env, channel, lambda word: word_type(word) == kind)
        else:
            flipped = flip_held(env, channel, lambda word: True, bit=rng.randrange(65))
        self.seen["parity"] += int(flipped is not None)

    async def no_credit(self):
        env = self.env
        channel = self.rng.choice(CHANNELS)
        if not await self.stalled(channel, 400):
            return
        word = header_word(0xBB, 1, 1) if channel == EVENT_CHANNEL else service_word(2, 0xFFC, 0xBAD)
        entry = (word, True, 16)
        queue = env.sender.queues[channel]
        queue.appendleft(entry)
        await env.cycles(3)

        # a credit in the same cycle leaves the word unsent, and it is taken back
        if entry in queue:
            queue.remove(entry)
            return
        self.seen["no_credit"] += 1

    async def phase(self):
        env = self.env
        rng = self.rng
        policies = []
        for channel in CHANNELS:
            policy = rng.choice(("free", "random", "random", "starved"))
            env.set_policy(channel, policy, rng.uniform(0.1, 0.9))
            policies.append(policy)
        self.seen["starved"] += int("starved" in policies)
        events = []
        for _ in range(rng.randint(6, 18)):
            events += self.event()
        services = []
        for _ in range(rng.randint(0, 8)):
            services += self.service()
        gap_chance = rng.choice((0.0, 0.2, 0.6))
        feeders = [cocotb.start_soon(self.feed(EVENT_CHANNEL, events, gap_chance)),
                   cocotb.start_soon(self.feed(SERVICE_CHANNEL, services, gap_chance))]

        # actions in a random order, each at a random time
        actions = ["switch"] * int(rng.random() < 0.6) + ["fall"] * int(rng.random() < 0.8)
        actions += ["parity"] * int(rng.random() < 0.6) + ["no_credit"] * int(rng.random() < 0.4)
        rng.shuffle(actions)
        for action in actions:
            await env.cycles(rng.randint(10, 250))
            if action == "switch":
                await self.switch()
            elif action == "fall":
                await self.fall(rng.choice(("any", "overflow", "overflow")))
            elif action == "parity":
                await self.parity()
            else:
                await self.no_credit()

            # a pending change is the moment for a fall
            if action == "switch" and rng.random() < 0.5:
                await env.cycles(rng.randint(0, 20))
                await self.fall("any")

        # starved channels get their credits back before the phase ends
        await env.cycles(rng.randint(0, 300))
        for channel in CHANNELS:
            if env.receiver.policy[channel][0] == "starved":
                env.set_policy(channel, "random", 0.5)
        for feeder in feeders:
            await feeder
        await settle(env)
        return await check_readings(env)

    async def run(self, phases):
        for _ in range(phases):
            result = await self.phase()
        self.env.log.info(f"storm: {self.seen}, {len(result.events)} events")
        thin = [name for name, count in self.seen.items() if count < 2]
        assert not thin, f"combinations reached fewer than twice: {thin} of {self.seen}"


async def storm(dut, name, phases):
    env, rng = started_env(dut, name, 400000)
    tap = FallTap(env)
    await env.start()
    await Storm(env, rng, tap).run(phases)


@cocotb.test()
async def stress_storm_fir(dut):
    await storm(dut, "stress_storm_fir", 40)


@cocotb.test()
async def stress_storm_gum(dut):
    await storm(dut, "stress_storm_gum", 40)


@cocotb.test()
async def stress_storm_hazel(dut):
    await storm(dut, "stress_storm_hazel", 40)
