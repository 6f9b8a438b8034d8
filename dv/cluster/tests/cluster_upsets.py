from pathlib import Path

import cocotb

from cluster_env import ClusterEnv, triplicated
from cluster_stimulus import EventSource, hit, random_hit
from cluster_unpack import BitReader, read_field, split_events
from khb_cluster_model import COUNTERS, EVENT_CHANNEL, SERVICE_CHANNEL, encode_event, run_stream, service_word

SPEC = Path(__file__).resolve().parents[3] / "doc" / "cluster.rst"
PAYLOAD_WIDTH = 62
BUFFER_WORDS = 8
CONTEXT_SLOTS = 640
POSITIONS = 9
RAW_BASE = 576
CONTEXT_RECORDS = 64
SPACING = 200
# a flipped seed key or store word is most likely to be read among the first seeds of a context
LIVE_SEEDS = 16
QUIET_CYCLES = 200
LOOKAHEAD = 4


# registers listed and found
def listed_registers():
    rows = []
    in_table = False
    for line in SPEC.read_text().splitlines():
        if line.startswith("Test access"):
            in_table = True
        elif in_table and line.startswith("u_"):
            path, _, contents = line.partition(" ")
            path = path.strip("`")
            if ".copy" in path:
                rows.append(path.split(".copy")[0])
            elif "khb_tmr_reg" in contents:
                rows.append(path)
    return rows


def resolve(dut, path):
    handles = [("", dut)]
    for part in path.split("."):
        name, _, index = part.partition("[")
        expanded = []
        for prefix, handle in handles:
            child = getattr(handle, name, None)
            if child is None:
                continue
            label = f"{prefix}.{name}" if prefix else name
            if not index:
                expanded.append((label, child))
            elif index.rstrip("]").isdigit():
                expanded.append((f"{label}[{index}", child[int(index.rstrip("]"))]))
            else:
                for number in range(len(child)):
                    expanded.append((f"{label}[{number}]", child[number]))
        handles = expanded
    return handles


def found_registers(handle, path="", depth=0):
    found = []
    if depth > 8:
        return found
    for child in handle:
        name = child._name
        label = f"{path}.{name}" if path else name
        if name == "copy":
            found.append(path)
        elif type(child).__name__ in ("HierarchyObject", "HierarchyArrayObject"):
            found += found_registers(child, label, depth + 1)
    return found


def flip(handle, bit):
    value = int(handle.value)
    handle.value = value ^ (1 << bit)


class Injector:
    def __init__(self, env, kinds, registers=()):
        self.env = env
        self.rng = env.rng
        self.kinds = kinds
        self.copies = [(name, handle, copy) for name, handle in registers
                       for copy in range(len(handle.copy))]
        self.next_copy = 0
        self.counts = dict.fromkeys(("register", "event_buffer", "service_buffer", "store", "seed"), 0)

    def target(self, kind):
        dut = self.env.dut
        rng = self.rng
        if kind == "register":
            name, handle, copy = self.copies[self.next_copy % len(self.copies)]
            self.next_copy += 1
            return f"{name}.copy[{copy}]", handle.copy[copy]
        if kind in ("event_buffer", "service_buffer"):
            place = rng.randrange(BUFFER_WORDS)
            return f"u_rx.{kind}[{place}]", getattr(dut.u_rx, kind)[place]
        context = rng.randrange(2)
        if kind == "seed":
            seed = rng.randrange(LIVE_SEEDS) if rng.random() < 0.8 else rng.randrange(CONTEXT_RECORDS)
            return f"u_finder.seed_table[{context}][{seed}]", dut.u_finder.seed_table[context][seed]
        roll = rng.random()
        if roll < 0.7:
            address = context * CONTEXT_SLOTS + rng.randrange(LIVE_SEEDS) * POSITIONS + rng.randrange(POSITIONS)
        elif roll < 0.9:
            address = context * CONTEXT_SLOTS + RAW_BASE + rng.randrange(8)
        else:
            address = rng.randrange(2 * CONTEXT_SLOTS)
        return f"u_finder.u_store.memory[{address}]", dut.u_finder.u_store.memory[address]

    async def run(self, flips):
        for _ in range(flips):
            await self.env.cycles(self.rng.randint(SPACING - 50, SPACING + 50))
            if not self.kinds:
                continue
            kind = self.rng.choice(self.kinds)
            name, handle = self.target(kind)
            bit = self.rng.randrange(len(handle.value))
            flip(handle, bit)
            self.counts[kind] += 1
            self.env.log.info(f"flip at cycle {self.env.cycle}: {name} bit {bit}")

    @property
    def memory_flips(self):
        return sum(count for kind, count in self.counts.items() if kind != "register")


def traffic(env, source, events):
    rng = env.rng
    for number in range(events):
        size = rng.choice((0, 1, 3, 8, rng.randint(2, 40), rng.randint(40, 64), rng.randint(60, 80)))

        def build(crossing, window, size=size):
            records = [random_hit(rng, rng.randrange(4, 8), rng.randrange(100, 106), crossing + rng.randrange(window))
                       for _ in range(size)]
            for index in rng.sample(range(size), size // 8):
                records[index] = hit(rng.randrange(16), rng.randrange(2048), crossing + window + 3,
                                     uncorrectable=rng.random() < 0.5)
            return records

        env.send_event(source.event(build=build))
        if number % 5 == 0:
            env.send_service([service_word(1, 0x040, number), service_word(2, 0x064, number)])


def structure(out):
    reader = BitReader(out.payload)
    fields = []
    try:
        for _ in range(out.record_count):
            fields.append(read_field(reader))
    except ValueError:
        return fields, False
    exact = reader.rest_is_zero() and len(out.payload) == -(-reader.position // PAYLOAD_WIDTH)
    return fields, exact


def flagged(out, fields):
    return out.error or any(field["error"] for field in fields)


# A flip that turns a record word into SUMMARY drops it as a second summary, and one that turns
# it into HEADER cuts the event there. Past the 64th record the summary has already left, and the
# lost records read as records that never arrived.
def explained_by_type_flip(event, seen):
    records = event.records
    for index in range(len(records)):
        for kept in (records[:index] + records[index + 1:], records[:index]):
            if encode_event(event.header, event.summary, kept, cut=True).words == seen:
                return True
    return False


def compare_events(expected, observed):
    problems = []
    tally = {"exact": 0, "flagged": 0, "dropped": 0, "lost": 0, "extra": 0}
    index = 0
    for number, out in enumerate(observed):
        fields, exact_count = structure(out)
        if out.summary is None or not out.compressed:
            problems.append(f"output event {number} ({out.tag}): no compressed summary")
            continue
        if not exact_count:
            problems.append(f"output event {number} ({out.tag}): payload does not hold exactly "
                            f"{out.record_count} fields")
        ahead = [later for later in range(index, min(index + LOOKAHEAD, len(expected)))
                 if (expected[later].header >> 54) & 0xFF == out.tag]
        seen = [out.header, out.summary] + out.payload
        event = None
        if ahead:
            tally["lost"] += ahead[0] - index
            index = ahead[0]
            event = expected[index]
            index += 1
            if seen == event.words:
                tally["exact"] += 1
                continue
        else:
            tally["extra"] += 1
        if flagged(out, fields):
            tally["flagged"] += 1
        elif event is not None and explained_by_type_flip(event, seen):
            tally["dropped"] += 1
        else:
            problems.append(f"output event {number} (tag {out.tag}) differs from the model with no error flag")
    tally["lost"] += len(expected) - index
    return problems, tally


def subsequence(expected, observed):
    position = 0
    for word in observed:
        while position < len(expected) and expected[position] != word:
            position += 1
        if position == len(expected):
            return False
        position += 1
    return True


async def upset_run(dut, name, kinds, flips, tolerant=True):
    env = ClusterEnv(dut, limit=80000)
    await env.start()

    # slow credit returns keep both receiver buffers partly full
    env.set_policy(EVENT_CHANNEL, "random", 0.8)
    env.set_policy(SERVICE_CHANNEL, "random", 0.15)
    source = EventSource(env.rng)

    registers = []
    missing = []
    if "register" in kinds:
        listed = {label: handle for row in listed_registers() for label, handle in resolve(dut, row)}
        found = set(found_registers(dut))
        missing = sorted(found - set(listed))
        unknown = sorted(set(listed) - found)
        assert not unknown, f"Test access rows with no khb_tmr_reg behind them: {unknown}"
        registers = sorted(listed.items()) + [(label, resolve(dut, label)[0][1]) for label in missing]
        assert registers, "no triplicated register to flip"
        copies = sum(len(handle.copy) for _, handle in registers)
        flips = max(flips, copies)
        if not triplicated():
            # a single copy is never outvoted, and the lite build flips memories only
            assert copies == len(registers), f"{copies} copies of {len(registers)} registers in the lite build"
            kinds = [kind for kind in kinds if kind != "register"]
            env.log.info(f"{name}: lite build, {len(registers)} registers of one copy each are not flipped")

    injector = Injector(env, kinds, registers)
    traffic(env, source, flips * SPACING // 24)
    await injector.run(flips)

    # traffic after the last flip must come out whole
    await env.wait_sent(limit=40000)
    for channel in (EVENT_CHANNEL, SERVICE_CHANNEL):
        env.set_policy(channel, "free")
    env.send_event(source.event(size=12))
    env.send_service([service_word(1, 0x008, 0xABC)])
    if not tolerant:
        await env.check(registers=False)
    else:
        await env.wait_sent(limit=2000)
        await env.until(lambda: env.cycle - env.last_output >= QUIET_CYCLES, 20000, "output to settle")
    counters = await env.read_registers()
    held = [env.sender.uncertain(channel) for channel in (EVENT_CHANNEL, SERVICE_CHANNEL)]

    result = run_stream(env.items)
    observed, framing = split_events(env.receiver.words[EVENT_CHANNEL])
    problems, tally = compare_events(result.events, observed)
    problems = framing + problems
    if any(held):
        problems.append(f"{held} event and service words never popped from the receiver")
    if observed and [observed[-1].header, observed[-1].summary] + observed[-1].payload != result.events[-1].words:
        problems.append("the event sent after the last flip differs from the model")
    service = env.receiver.words[SERVICE_CHANNEL]
    if not subsequence(result.service_words, service):
        problems.append("service words out of order, changed or not sent on the service channel")
    service_lost = len(result.service_words) - len(service)
    if service_lost > injector.counts["service_buffer"]:
        problems.append(f"{service_lost} service words lost for {injector.counts['service_buffer']} flips in "
                        "the service buffer")
    if service and service[-1] != result.service_words[-1]:
        problems.append("the service word sent after the last flip is missing")
    if tally["lost"] + tally["dropped"] > injector.counts["event_buffer"]:
        problems.append(f"{tally['lost']} events lost and {tally['dropped']} records dropped for "
                        f"{injector.counts['event_buffer']} flips in the event buffer")

    # counters
    register_flips = injector.counts["register"]
    if counters["VOTE_DISAGREEMENTS"] != (register_flips if triplicated() else 0):
        problems.append(f"VOTE_DISAGREEMENTS {counters['VOTE_DISAGREEMENTS']} for {register_flips} register flips")
    if counters["PARITY_ERRORS"] > injector.memory_flips:
        problems.append(f"PARITY_ERRORS {counters['PARITY_ERRORS']} for {injector.memory_flips} memory flips")
    noted = counters["PARITY_ERRORS"] + counters["EMPTY_FIELDS"]
    if (tally["flagged"] or tally["lost"] or tally["dropped"] or service_lost) and not noted:
        problems.append("flagged or lost output with PARITY_ERRORS and EMPTY_FIELDS at zero")
    if not tolerant and tally["exact"] != len(result.events):
        problems.append(f"{tally['exact']} of {len(result.events)} events exact with register flips only")

    flips_made = ", ".join(f"{kind} {count}" for kind, count in injector.counts.items() if count)
    env.log.info(f"{name}: flips {flips_made}; events {tally}; service words lost {service_lost}; "
                 f"PARITY_ERRORS {counters['PARITY_ERRORS']}, EMPTY_FIELDS {counters['EMPTY_FIELDS']}, "
                 f"VOTE_DISAGREEMENTS {counters['VOTE_DISAGREEMENTS']}")
    if missing:
        problems.append(f"triplicated registers missing from the Test access table: {missing}")
    assert not problems, "; ".join(problems[:6])


@cocotb.test()
async def upset_registers(dut):
    await upset_run(dut, "upset_registers", ["register"], 0, tolerant=False)


@cocotb.test()
async def upset_buffers(dut):
    await upset_run(dut, "upset_buffers", ["event_buffer", "event_buffer", "service_buffer"], 40)


@cocotb.test()
async def upset_stores(dut):
    await upset_run(dut, "upset_stores", ["store", "store", "seed"], 40)


@cocotb.test()
async def upset_seed_keys(dut):
    await upset_run(dut, "upset_seed_keys", ["seed"], 40)


# region bit 9 of the first seed, flipped at a range of points while its event fills
@cocotb.test()
async def seed_key_while_filling(dut):
    env = ClusterEnv(dut, limit=40000)
    await env.start()
    source = EventSource(env.rng)
    region_bit = 17
    delays = range(3, 15)

    def block(crossing, window):
        return [random_hit(env.rng, env.rng.randrange(4, 7), env.rng.randrange(300, 303), crossing)
                for _ in range(64)]

    for delay in delays:
        start = env.sender.sent[EVENT_CHANNEL]
        env.send_event(source.event(build=block))
        await env.until(lambda: env.sender.sent[EVENT_CHANNEL] >= start + delay, 400, "records of the event sent")
        for context in range(2):
            flip(dut.u_finder.seed_table[context][0], region_bit)
        env.log.info(f"flip at cycle {env.cycle}: seed 0 of both contexts, {delay} words into the event")
        await env.wait_sent()
    env.send_event(source.event(size=10))
    await env.wait_sent()
    await env.until(lambda: env.cycle - env.last_output >= QUIET_CYCLES, 4000, "output to settle")

    result = run_stream(env.items)
    observed, framing = split_events(env.receiver.words[EVENT_CHANNEL])
    problems, tally = compare_events(result.events, observed)
    problems = framing + problems
    env.log.info(f"seed_key_while_filling: events {tally}")
    if tally["exact"] + tally["flagged"] != len(delays) + 1:
        problems.append(f"{len(observed)} events out of {len(delays) + 1}")
    parity_errors, _ = await env.read(COUNTERS["PARITY_ERRORS"])
    if not 1 <= parity_errors <= 2 * len(delays):
        problems.append(f"PARITY_ERRORS {parity_errors} for {2 * len(delays)} seed keys flipped")
    assert not problems, "; ".join(problems)


@cocotb.test()
async def upset_everything(dut):
    await upset_run(dut, "upset_everything", ["register", "event_buffer", "service_buffer", "store", "seed"], 60)
