import cocotb

from cluster_env import ClusterEnv, register_differences, triplicated
from cluster_stimulus import EventSource, clustered_hits, hit, random_hit
from cluster_unpack import split_events, unpack_event
from khb_cluster_model import (
    CONTROL_ADDRESS,
    EVENT_CHANNEL,
    SERVICE_CHANNEL,
    SUMMARY,
    header_tag,
    run_stream,
    service_word,
)

# queue and register layouts of the Test access table
FIELD_PLACES = 3
WORD_PLACES = 4
FRAME_BITS = 19
TYPE_ENTRY_BITS = 11
ENTRY_TYPE_LOW = 9
STORAGE_BITS = 62
WORD_BITS = 64
TYPE_LOW = 62
COUNT_LOW = 16
COUNT_BITS = 9
FREE, COMPLETE = 0, 2
CONTEXT_RECORDS = 64

# events without records are left to framing_empty_events
SIZES = (1, 2, 5, 12, 30, 64)
BACKLOG = 160
SPACING = (10, 60)
WAIT_LIMIT = 400
QUIET_CYCLES = 64
CHECK_LIMIT = 6000


def flip(handle, bit):
    handle.value = int(handle.value) ^ (1 << bit)


def find(dut, path):
    handle = dut
    for name in path.split("."):
        handle = getattr(handle, name, None)
        if handle is None:
            return None
    return handle


def bits_of(value, low, width):
    return value >> low & ((1 << width) - 1)


# places of a queue that hold an entry, oldest first
def live_places(state, places, count_width):
    value = int(state.value)
    count = bits_of(value, 0, count_width)
    read = bits_of(value, count_width, 2)
    return [(read + step) % places for step in range(min(count, places))]


def emitter_places(dut):
    return live_places(dut.u_emitter.u_queue.copy[0], FIELD_PLACES, 2)


def packer_places(dut):
    return live_places(dut.u_packer.u_queue.copy[0], WORD_PLACES, 3)


def entry_type(register, place, width):
    return bits_of(int(register.copy[0].value), place * width + ENTRY_TYPE_LOW, 2)


# traffic

def records(rng, size):
    def build(crossing, window):
        words = clustered_hits(rng, size, crossing, window, spread=rng.choice((0.5, 1.0)))
        for index in rng.sample(range(size), size // 6):
            column, region = rng.randrange(16), rng.randrange(2048)
            if rng.random() < 0.5:
                words[index] = hit(column, region, crossing, uncorrectable=True)
            else:
                words[index] = random_hit(rng, column, region, crossing + window + rng.randrange(1, 300))
        return words
    return build


def keep_fed(env, source):
    rng = env.rng
    while len(env.sender.queues[EVENT_CHANNEL]) < BACKLOG:
        size = rng.choice(SIZES + (rng.randint(3, 63), rng.randint(65, 90)))
        env.send_event(source.event(build=records(rng, size)))
        if rng.random() < 0.3:
            number = source.tag
            env.send_service([service_word(1, 0x044, number), service_word(2, 0x06C, number)])


def vary_output(env):
    env.set_policy(EVENT_CHANNEL, "random", env.rng.choice((0.15, 0.4, 0.9)))
    env.set_policy(SERVICE_CHANNEL, "random", env.rng.choice((0.2, 0.8)))


# flip sites, each giving the flips that it can make in this cycle

class VotedFraming:
    def __init__(self, dut, path, places, entry_bits, occupied):
        self.name = path
        self.register = find(dut, path)
        self.places = places
        self.entry_bits = entry_bits
        self.occupied = occupied
        self.dut = dut

    def problems(self):
        if self.register is None:
            return [f"no {self.name} below khb_cluster_top"]
        width = len(self.register.copy[0].value)
        if width != self.places * self.entry_bits:
            return [f"{self.name} copies have {width} bits, the table gives {self.places * self.entry_bits}"]
        return []

    def choices(self, rng):
        copy = rng.randrange(len(self.register.copy))
        live = self.occupied(self.dut)
        if live and rng.random() < 0.8:
            place = rng.choice(live)
            bits = range(place * self.entry_bits, (place + 1) * self.entry_bits)
        else:
            bits = range(self.places * self.entry_bits)
        handle = self.register.copy[copy]
        return [(f"{self.name}.copy[{copy}]", handle, bits, lambda bit: bit // self.entry_bits in live)]


class QueuedSummaries:
    def __init__(self, dut, unit, places, types_path, entry_bits, occupied):
        self.name = f"{unit}.storage"
        self.storage = find(dut, self.name)
        self.types = find(dut, types_path)
        self.types_path = types_path
        self.places = places
        self.entry_bits = entry_bits
        self.occupied = occupied
        self.dut = dut

    def problems(self):
        found = []
        if self.storage is None:
            found.append(f"no {self.name} below khb_cluster_top")
        elif len(self.storage[0].value) != STORAGE_BITS:
            found.append(f"{self.name} entries have {len(self.storage[0].value)} bits, the table gives {STORAGE_BITS}")
        if self.types is None:
            found.append(f"no {self.types_path} to tell the summaries in {self.name}")
        return found

    def choices(self, rng):
        found = []
        for place in self.occupied(self.dut):
            if entry_type(self.types, place, self.entry_bits) == SUMMARY:
                found.append((f"{self.name}[{place}]", self.storage[place], range(COUNT_LOW, COUNT_LOW + COUNT_BITS),
                              lambda bit: True))
        return found


class ContextWords:
    def __init__(self, dut, name):
        self.name = f"u_finder.{name}"
        self.words = find(dut, self.name)
        self.ownership = dut.u_finder.u_ownership

    def problems(self):
        if self.words is None:
            return [f"no {self.name} below khb_cluster_top"]
        if len(self.words[0].value) != WORD_BITS:
            return [f"{self.name} entries have {len(self.words[0].value)} bits, the table gives {WORD_BITS}"]
        return []

    def choices(self, rng):
        states = int(self.ownership.copy[0].value)
        return [(f"{self.name}[{context}]", self.words[context], range(TYPE_LOW, TYPE_LOW + 2), lambda bit: True)
                for context in range(2) if bits_of(states, 2 * context, 2) != FREE]


def voted_sites(dut):
    return [VotedFraming(dut, "u_emitter.u_frames", FIELD_PLACES, FRAME_BITS, emitter_places),
            VotedFraming(dut, "u_packer.u_types", WORD_PLACES, TYPE_ENTRY_BITS, packer_places)]


def packer_summaries(dut):
    return QueuedSummaries(dut, "u_packer", WORD_PLACES, "u_packer.u_types", TYPE_ENTRY_BITS, packer_places)


def queue_sites(dut):
    return [QueuedSummaries(dut, "u_emitter", FIELD_PLACES, "u_emitter.u_frames", FRAME_BITS, emitter_places),
            packer_summaries(dut)]


def context_sites(dut):
    return [ContextWords(dut, "header_word"), ContextWords(dut, "summary_word")]


# The finder's and the record checker's descriptors follow the words taken, so an upset of a held
# word stops them until the next reset and the outcome is judged at the ports.
def stop_descriptor_checks(dut):
    for checker in (dut.u_finder.u_checker, dut.u_record_checker):
        checker.upset_in_flight.value = 1


# checks

# header, summary and exactly the announced fields, event by event
def framing_problems(words, compressed):
    events, problems = split_events(words)
    for number, event in enumerate(events):
        label = f"output event {number} (tag {event.tag})"
        if event.summary is None:
            problems.append(f"{label}: no summary")
            continue
        if header_tag(event.summary) != event.tag:
            problems.append(f"{label}: summary of tag {header_tag(event.summary)}")
        if event.compressed != compressed:
            problems.append(f"{label}: compressed bit {int(event.compressed)}, expected {int(compressed)}")
        if not event.compressed:
            if len(event.payload) != event.record_count:
                problems.append(f"{label}: {len(event.payload)} record words for a count of {event.record_count}")
            continue
        unpacked = unpack_event(event)
        for problem in unpacked.problems:
            problems.append(f"{label}: {problem}")
        if len(unpacked.fields) != event.record_count:
            problems.append(f"{label}: {len(unpacked.fields)} fields read for a count of {event.record_count}")
    return problems


def first_difference(env, flips):
    expected = run_stream(env.items).event_words
    seen = env.receiver.words[EVENT_CHANNEL]
    index = next((number for number, (want, got) in enumerate(zip(expected, seen)) if want != got),
                 min(len(expected), len(seen)))
    if index == len(expected) == len(seen):
        return None
    if index < len(seen):
        cycle = env.receiver.word_cycles[EVENT_CHANNEL][index]
        want = f"{expected[index]:016x}" if index < len(expected) else "nothing"
        report = f"event word {index} at cycle {cycle}: expected {want}, seen {seen[index]:016x}"
    else:
        cycle = env.cycle
        report = f"event word {index}: expected {expected[index]:016x}, nothing seen"
    before = [flipped for flipped in flips if flipped[0] <= cycle][-2:]
    return report + "; flips before it: " + ", ".join(f"{name} bit {bit} at cycle {at}" for at, name, bit in before)


async def framing_run(dut, name, compressed, sites, flips, voted, held_words=False):
    env = ClusterEnv(dut, limit=400000)
    await env.start()
    if held_words:
        stop_descriptor_checks(dut)
    if not compressed:
        assert not await env.write(CONTROL_ADDRESS, 0), "write of bypass mode refused"
    source = EventSource(env.rng)
    rng = env.rng
    problems = [problem for site in sites for problem in site.problems()]
    usable = [site for site in sites if not site.problems()]

    # a single copy is never outvoted, so the lite build sends the same traffic without the flips
    if voted and not triplicated():
        for site in usable:
            copies = len(site.register.copy)
            if copies != 1:
                problems.append(f"{site.name} has {copies} copies in the lite build")
        env.log.info(f"{name}: lite build, the framing registers have one copy and are not flipped")
        usable = []

    made = []
    live = 0
    counts = {site.name: 0 for site in sites}
    missed = dict(counts)
    for number in range(flips):
        keep_fed(env, source)
        if number % 10 == 0:
            vary_output(env)
        await env.cycles(rng.randint(*SPACING))
        if not usable:
            continue

        # wait for a live target of the site in turn
        site = usable[number % len(usable)]
        for _ in range(WAIT_LIMIT):
            choices = site.choices(rng)
            if choices:
                break
            await env.cycles(1)
        if not choices:
            missed[site.name] += 1
            continue
        label, handle, bits, occupied = rng.choice(choices)
        bit = rng.choice(bits)
        live += occupied(bit)
        flip(handle, bit)
        env.log.info(f"flip at cycle {env.cycle}: {label} bit {bit}")
        made.append((env.cycle, label, bit))
        counts[site.name] += 1

    # traffic after the last flip must come out whole
    await env.wait_sent(limit=60000)
    for channel in (EVENT_CHANNEL, SERVICE_CHANNEL):
        env.set_policy(channel, "free")
    env.send_event(source.event(build=records(rng, 20)))
    env.send_service([service_word(1, 0x008, 0x5A)])
    try:
        await env.check(limit=CHECK_LIMIT, settle=QUIET_CYCLES, registers=False)
    except AssertionError as error:
        problems.append(str(error))
        problems.append(first_difference(env, made) or "event words equal the model")
    problems += framing_problems(env.receiver.words[EVENT_CHANNEL], compressed)

    expected = env.registers or run_stream(env.items).registers
    seen = await env.read_registers()
    problems += register_differences(expected, seen, env.status_started, len(made) if voted else 0)

    for site in usable:
        if not counts[site.name]:
            problems.append(f"{site.name}: no live target within {WAIT_LIMIT} cycles, {missed[site.name]} times")
    summary = ", ".join(f"{label} {count}" for label, count in counts.items())
    events = len(split_events(env.receiver.words[EVENT_CHANNEL])[0])
    env.log.info(f"{name}: flips {summary}, {live} of them in live entries; {events} events out; "
                 f"waits without a target {missed}")
    assert not problems, "; ".join(problems[:8])


# one copy of a voted framing register at a time
@cocotb.test()
async def framing_votes_compressed(dut):
    await framing_run(dut, "framing_votes_compressed", True, voted_sites(dut), 400, voted=True)


@cocotb.test()
async def framing_votes_bypass(dut):
    await framing_run(dut, "framing_votes_bypass", False, voted_sites(dut), 300, voted=True)


# Type and count bits that are stored but never sent. Bypassed words pass no context and no field
# queue, so only the word queue holds their summaries.
@cocotb.test()
async def framing_unused_bits_compressed(dut):
    await framing_run(dut, "framing_unused_bits_compressed", True, queue_sites(dut), 400, voted=False)


@cocotb.test()
async def framing_context_type_bits(dut):
    await framing_run(dut, "framing_context_type_bits", True, context_sites(dut), 300, voted=False,
                      held_words=True)


@cocotb.test()
async def framing_unused_bits_bypass(dut):
    await framing_run(dut, "framing_unused_bits_bypass", False, [packer_summaries(dut)], 300, voted=False)


# The context keeps the voted count that came with its summary, so a record count flipped in the held
# summary word of a waiting context changes no event.
@cocotb.test()
async def framing_context_record_count(dut):
    env = ClusterEnv(dut, limit=200000)
    await env.start()
    stop_descriptor_checks(dut)
    source = EventSource(env.rng)
    rng = env.rng
    summaries = ContextWords(dut, "summary_word")
    headers = ContextWords(dut, "header_word")
    problems = summaries.problems() + headers.problems()
    flipped = []
    for number in range(0 if problems else 40):
        keep_fed(env, source)
        if number % 5 == 0:
            vary_output(env)
        await env.cycles(rng.randint(150, 250))

        # a context that waits for the emitter, of an event without overflow records
        for _ in range(WAIT_LIMIT):
            states = int(dut.u_finder.u_ownership.copy[0].value)
            waiting = [context for context in range(2) if bits_of(states, 2 * context, 2) == COMPLETE
                       and bits_of(int(summaries.words[context].value), COUNT_LOW, COUNT_BITS) <= CONTEXT_RECORDS]
            if waiting:
                break
            await env.cycles(1)
        if not waiting:
            continue
        context = rng.choice(waiting)
        header = int(headers.words[context].value)
        if header in [flipped_header for _, flipped_header, _ in flipped]:
            continue
        bit = rng.randrange(COUNT_BITS)
        sent = len(split_events(env.receiver.words[EVENT_CHANNEL])[0])
        flipped.append((sent, header, bit))
        flip(summaries.words[context], COUNT_LOW + bit)
        env.log.info(f"flip at cycle {env.cycle}: u_finder.summary_word[{context}] bit {COUNT_LOW + bit}")

    await env.wait_sent(limit=60000)
    for channel in (EVENT_CHANNEL, SERVICE_CHANNEL):
        env.set_policy(channel, "free")
    env.send_event(source.event(build=records(rng, 20)))
    await env.wait_sent()
    await env.until(lambda: env.cycle - env.last_output >= QUIET_CYCLES and env.receiver.settled(), 20000,
                    "output to settle")

    result = run_stream(env.items)
    expected, _ = split_events(result.event_words)
    observed, _ = split_events(env.receiver.words[EVENT_CHANNEL])
    if len(observed) != len(expected):
        problems.append(f"{len(observed)} events out, {len(expected)} expected")

    # the count held in a context is never sent, so every event equals the model
    for index, (want, seen) in enumerate(zip(expected, observed)):
        if [seen.header, seen.summary] + seen.payload != [want.header, want.summary] + want.payload:
            problems.append(f"output event {index} (tag {want.tag}) differs from the model")
    problems += framing_problems(env.receiver.words[EVENT_CHANNEL], True)
    if result.service_words != env.receiver.words[SERVICE_CHANNEL]:
        problems.append("service words differ from the model")

    counters = await env.read_registers()
    for name in ("EVENTS", "RECORDS_IN", "FORMAT_ERRORS", "PARITY_ERRORS", "OVERFLOW_ERRORS", "CREDIT_ERRORS",
                 "VOTE_DISAGREEMENTS"):
        if counters[name] != result.registers.counters[name]:
            problems.append(f"{name} {counters[name]} expected {result.registers.counters[name]}")
    if not flipped:
        problems.append("no context waited for the emitter with an event of 64 records or fewer")
    env.log.info(f"framing_context_record_count: {len(flipped)} count bits flipped, {len(observed)} events out")
    assert not problems, "; ".join(problems[:8])


# summaries of no records between short events, with the output throttled
@cocotb.test()
async def framing_empty_events(dut):
    env = ClusterEnv(dut, limit=40000)
    await env.start()
    source = EventSource(env.rng)
    problems = []
    for compressed, probability in ((True, 0.15), (True, 0.5), (False, 0.15)):
        if not compressed:
            assert not await env.write(CONTROL_ADDRESS, 0), "write of bypass mode refused"
        first = len(env.receiver.words[EVENT_CHANNEL])
        env.set_policy(EVENT_CHANNEL, "random", probability)
        env.set_policy(SERVICE_CHANNEL, "random", 0.5)
        for number in range(40):
            env.send_event(source.event(build=records(env.rng, env.rng.choice((0, 0, 0, 1, 3)))))
            if number % 8 == 0:
                env.send_service([service_word(1, 0x054, number)])
        await env.wait_sent()
        for channel in (EVENT_CHANNEL, SERVICE_CHANNEL):
            env.set_policy(channel, "free")
        await env.check()
        problems += framing_problems(env.receiver.words[EVENT_CHANNEL][first:], compressed)
    assert not problems, "; ".join(problems[:8])
