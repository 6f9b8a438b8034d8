import zlib

import cocotb

from cluster_env import ClusterEnv, triplicated
from cluster_stimulus import clustered_hits, event_words, hit
from cluster_unpack import BitReader, read_field, split_events
from khb_cluster_model import (
    CONTEXT_RECORDS,
    COUNTERS,
    EVENT_CHANNEL,
    KIND_HEAD,
    KIND_MEMBER,
    SERVICE_CHANNEL,
    encode_event,
    header_tag,
    run_stream,
    service_word,
)

PAYLOAD_WIDTH = 62
COUNT_WIDTH = 9
TALLY_WIDTH = 48
COUNT_SHIFTS = {"announced": 39, "sent": 30, "context": 21}
UPSET_EVENTS = 4
WINDOW = 4
QUIET_CYCLES = 200
EVENT_LIMIT = 8000


def case_seed(name):
    return zlib.crc32(f"cluster_counts/{name}".encode())


def tally(dut):
    handle = dut.u_emitter.u_tally.copy[0]
    assert len(handle.value) == TALLY_WIDTH, f"u_emitter.u_tally copy of {len(handle.value)} bits"
    value = int(handle.value)
    return {name: value >> shift & ((1 << COUNT_WIDTH) - 1) for name, shift in COUNT_SHIFTS.items()}


def flip_count(dut, count, bit):
    handle = dut.u_emitter.u_tally.copy[0]
    handle.value = int(handle.value) ^ (1 << (COUNT_SHIFTS[count] + bit))


# traffic

class Traffic:
    def __init__(self, rng):
        self.rng = rng
        self.tag = 0
        self.crossing = 0

    def take(self):
        tag, crossing = self.tag, self.crossing
        self.tag = (self.tag + 1) % 256
        self.crossing = (self.crossing + self.rng.randint(5, 60)) % 512
        return tag, crossing

    def raw_record(self, crossing):
        if self.rng.random() < 0.5:
            return hit(self.rng.randrange(16), self.rng.randrange(2048), crossing, uncorrectable=True)
        return hit(self.rng.randrange(16), self.rng.randrange(2048), crossing + WINDOW + 2)

    def event(self, size, raws=0):
        tag, crossing = self.take()
        records = clustered_hits(self.rng, size - raws, crossing, WINDOW)
        for _ in range(raws):
            records.insert(self.rng.randrange(len(records) + 1), self.raw_record(crossing))
        return event_words(tag, crossing, WINDOW, records)


def fields_of(words):
    encoded = encode_event(words[0], words[1], words[2:])
    return [value & 0x3 for value, _ in encoded.fields]


# where in the event the count is hit, as a field number, and the event that gets there
def upset_point(traffic, phase):
    rng = traffic.rng
    if phase.startswith("overflow"):
        size = rng.randint(CONTEXT_RECORDS + 1, 256)
        words = traffic.event(size, raws=rng.randint(0, size // 8))
        first, last = CONTEXT_RECORDS, size - 1
        target = {"overflow_start": first + 1, "overflow_middle": (first + last) // 2, "overflow_end": last}[phase]
        return words, target
    size = rng.randint(30, CONTEXT_RECORDS)
    words = traffic.event(size, raws=rng.randint(size // 4, size // 3))
    kinds = fields_of(words)
    if phase == "clusters":
        cluster_fields = [index for index, kind in enumerate(kinds) if kind in (KIND_HEAD, KIND_MEMBER)]
        return words, cluster_fields[len(cluster_fields) // 2]
    raw_fields = [index for index, kind in enumerate(kinds) if kind not in (KIND_HEAD, KIND_MEMBER)]
    return words, raw_fields[len(raw_fields) // 2]


# reading an event as a receiver does

def read_event(out):
    reader = BitReader(out.payload)
    fields = []
    try:
        for _ in range(out.record_count):
            fields.append(read_field(reader))
    except ValueError as error:
        return fields, str(error)
    if not reader.rest_is_zero():
        return fields, "bits after the last announced field are not zero"
    if len(out.payload) != -(-reader.position // PAYLOAD_WIDTH):
        return fields, f"{len(out.payload)} payload words for {reader.position} bits of fields"
    return fields, None


async def settle(env, limit=EVENT_LIMIT):
    await env.wait_sent(limit=limit)

    def quiet():
        popped = not any(env.sender.uncertain(channel) for channel in (EVENT_CHANNEL, SERVICE_CHANNEL))
        return popped and env.cycle - env.last_output >= QUIET_CYCLES and env.receiver.settled()

    await env.until(quiet, limit, "input words popped and output drained")


class Judge:
    def __init__(self, env):
        self.env = env
        self.upsets = {}
        self.judged = 0
        self.problems = []
        self.empty_fields = 0
        self.heads = {"seen": 0, "model": 0}
        self.raws = {"seen": 0, "model": 0}

    def fail(self, problem):
        self.env.log.warning(problem)
        self.problems.append(problem)

    # the events that came out since the last call, and EMPTY_FIELDS as read after them
    def events(self, empty_counter):
        env = self.env
        result = run_stream(env.items)
        observed, framing = split_events(env.receiver.words[EVENT_CHANNEL])
        for problem in framing:
            self.fail(problem)
        expected = result.events
        tags = [out.tag for out in observed[self.judged:]]
        wanted = [header_tag(event.header) for event in expected[self.judged:len(observed)]]
        if tags != wanted:
            self.fail(f"tags {tags} on the output, {wanted} expected")
        missing = [header_tag(event.header) for event in expected[len(observed):]]
        if missing:
            self.fail(f"events {missing} taken in but not sent {QUIET_CYCLES} cycles after the last output word")
        headers = [cycle for word, cycle in zip(env.receiver.words[EVENT_CHANNEL],
                                                env.receiver.word_cycles[EVENT_CHANNEL]) if word >> 62 == 1]
        self.env.log.info(f"headers of tags {[out.tag for out in observed]} at cycles {headers}")
        empty_before = self.empty_fields
        for out, event in list(zip(observed, expected))[self.judged:]:
            self.event(out, event)
        self.judged = len(observed)
        if not triplicated() and empty_counter != self.empty_fields:
            self.fail(f"EMPTY_FIELDS {empty_counter} after the last events, {self.empty_fields} expected "
                      f"({self.empty_fields - empty_before} in them)")
        return result, observed

    def event(self, out, event):
        tag = header_tag(event.header)
        encoded = encode_event(event.header, event.summary, event.records)
        seen = [out.header, out.summary] + out.payload
        if tag not in self.upsets or triplicated():
            if seen != event.words:
                self.fail(f"event {tag} differs from the model")
            self.empty_fields += encoded.empty_fields
            return

        count_name, bit, before = self.upsets[tag]
        label = f"event {tag} ({count_name} bit {bit} at sent {before['sent']} of {before['announced']})"
        if seen[:2] != event.words[:2]:
            self.fail(f"{label}: header or summary differs from the model")
        fields, fault = read_event(out)
        if fault:
            self.fail(f"{label}: {len(fields)} of {out.record_count} fields read, {fault}")
        empty = [field for field in fields if field["kind"] == "empty"]
        if any(not field["error"] for field in empty):
            self.fail(f"{label}: empty field with its error bit clear, but every record was taken")
        if any(field["error"] for field in fields if field["kind"] != "empty"):
            self.fail(f"{label}: field error bit with no failed parity check")
        self.empty_fields += len(empty)
        self.heads["seen"] += sum(field["kind"] == "head" for field in fields)
        self.heads["model"] += encoded.clusters
        self.raws["seen"] += sum(field["kind"] == "raw" for field in fields)
        self.raws["model"] += encoded.raw_fields
        self.env.log.info(f"{label}: {len(out.payload)} payload words, {len(fields)} fields read, "
                          f"{len(empty)} empty, {len(event.words) - 2} payload words in the model")


async def count_upset(dut, name, count, phase):
    env = ClusterEnv(dut, seed=case_seed(name), limit=200000)
    await env.start()
    rng = env.rng
    traffic = Traffic(rng)
    judge = Judge(env)
    env.set_policy(EVENT_CHANNEL, "random", 0.7)
    flips = 0

    for number in range(UPSET_EVENTS):
        env.send_event(traffic.event(rng.randint(1, 20)))
        words, target = upset_point(traffic, phase)
        announced = len(words) - 2
        env.send_event(words)
        if number % 2:
            env.send_service([service_word(1, 0x040, number)])

        def reached():
            state = tally(dut)
            return state["announced"] == announced and target <= state["sent"] <= announced

        await env.until(reached, EVENT_LIMIT, f"field {target} of the event of {announced} records")
        before = tally(dut)
        value = before[count]

        # raise and lower the count in turn
        raising = number % 2 == 0
        bits = [bit for bit in range(COUNT_WIDTH) if bool(value >> bit & 1) != raising]
        bit = rng.choice(bits or range(COUNT_WIDTH))
        flip_count(dut, count, bit)
        flips += 1
        judge.upsets[header_tag(words[0])] = (count, bit, before)
        env.log.info(f"cycle {env.cycle}: {count} count bit {bit} flipped, tally {before}, "
                     f"tag {header_tag(words[0])}")

        # one copy is not outvoted, so the field, word and record checkers are stopped until the next reset and
        # the outcome is judged at the ports, together with every event after it
        if not triplicated():
            for checker in (dut.u_emitter.u_checker, dut.u_packer.u_checker, dut.u_link_checker,
                            dut.u_record_checker):
                checker.upset_in_flight.value = 1

        # the compressor must drain and take the next event
        env.send_event(traffic.event(rng.randint(1, 20)))
        await settle(env)
        empty_fields, _ = await env.read(COUNTERS["EMPTY_FIELDS"])
        judge.events(empty_fields)

    env.set_policy(EVENT_CHANNEL, "free")
    last_event = traffic.event(12)
    env.send_event(last_event)
    env.send_service([service_word(2, 0x008, 0x5A5)])
    await settle(env)
    counters = await env.read_registers()
    result, observed = judge.events(counters["EMPTY_FIELDS"])
    if not observed or observed[-1].tag != header_tag(last_event[0]):
        judge.fail("the event sent after the last upset did not come out")
    if env.receiver.words[SERVICE_CHANNEL] != result.service_words:
        judge.fail("service words differ from the model")

    # counters
    wanted = dict(result.registers.counters)
    wanted["VOTE_DISAGREEMENTS"] = flips if triplicated() else 0
    if not triplicated():
        words = env.receiver.words[EVENT_CHANNEL]
        wanted["EVENTS"] = sum(word >> 62 == 1 for word in words)
        wanted["PAYLOAD_WORDS"] = sum(word >> 62 == 0 for word in words)
        del wanted["EMPTY_FIELDS"]

        # every head or raw field on the output was formed, and one cut at the count may be counted or not
        for counter, tally_of in (("CLUSTERS", judge.heads), ("RAW_FIELDS", judge.raws)):
            least = wanted.pop(counter) - tally_of["model"] + tally_of["seen"]
            if counters[counter] is None or counters[counter] < least:
                judge.fail(f"{counter} {counters[counter]}, at least {least} from the fields sent")
    for counter, value in wanted.items():
        if counters[counter] != value:
            judge.fail(f"{counter} {counters[counter]}, expected {value}")
    if counters["STATUS"] != result.registers.status():
        judge.fail(f"STATUS {counters['STATUS']:#x}, expected {result.registers.status():#x}")

    env.log.info(f"{name}: {flips} flips, EMPTY_FIELDS {counters['EMPTY_FIELDS']}, "
                 f"CLUSTERS {counters['CLUSTERS']}, RAW_FIELDS {counters['RAW_FIELDS']}")
    assert not judge.problems, "; ".join(judge.problems[:8])


@cocotb.test()
async def counts_announced_overflow_start(dut):
    await count_upset(dut, "counts_announced_overflow_start", "announced", "overflow_start")


@cocotb.test()
async def counts_announced_overflow_middle(dut):
    await count_upset(dut, "counts_announced_overflow_middle", "announced", "overflow_middle")


@cocotb.test()
async def counts_announced_overflow_end(dut):
    await count_upset(dut, "counts_announced_overflow_end", "announced", "overflow_end")


@cocotb.test()
async def counts_sent_overflow_start(dut):
    await count_upset(dut, "counts_sent_overflow_start", "sent", "overflow_start")


@cocotb.test()
async def counts_sent_overflow_middle(dut):
    await count_upset(dut, "counts_sent_overflow_middle", "sent", "overflow_middle")


@cocotb.test()
async def counts_sent_overflow_end(dut):
    await count_upset(dut, "counts_sent_overflow_end", "sent", "overflow_end")


@cocotb.test()
async def counts_context_overflow_start(dut):
    await count_upset(dut, "counts_context_overflow_start", "context", "overflow_start")


@cocotb.test()
async def counts_context_overflow_middle(dut):
    await count_upset(dut, "counts_context_overflow_middle", "context", "overflow_middle")


@cocotb.test()
async def counts_context_overflow_end(dut):
    await count_upset(dut, "counts_context_overflow_end", "context", "overflow_end")


@cocotb.test()
async def counts_announced_clusters(dut):
    await count_upset(dut, "counts_announced_clusters", "announced", "clusters")


@cocotb.test()
async def counts_sent_clusters(dut):
    await count_upset(dut, "counts_sent_clusters", "sent", "clusters")


@cocotb.test()
async def counts_context_clusters(dut):
    await count_upset(dut, "counts_context_clusters", "context", "clusters")


@cocotb.test()
async def counts_announced_raws(dut):
    await count_upset(dut, "counts_announced_raws", "announced", "raws")


@cocotb.test()
async def counts_sent_raws(dut):
    await count_upset(dut, "counts_sent_raws", "sent", "raws")


@cocotb.test()
async def counts_context_raws(dut):
    await count_upset(dut, "counts_context_raws", "context", "raws")
