import os
import random
import sys
import zlib
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from khb_cluster_model import find_clusters  # noqa: E402

CLOCK_PERIOD_PS = 3126
CONTEXT_RECORDS = 64
POSITIONS = 9
SEED_POSITION = 8
CONTEXT_SLOTS = CONTEXT_RECORDS * POSITIONS + CONTEXT_RECORDS
RAW_BASE = CONTEXT_RECORDS * POSITIONS
NUM_COLUMNS = 16
REGIONS = 2048
NUM_SLOTS = 512

FILL_HEADER = 0
FILL_SUMMARY = 1
FILL_RECORD = 2
FILL_CLOSE = 3
OP_NAMES = ("header", "summary", "record", "close")

WORD_HEADER = 1
WORD_SUMMARY = 2

# a context may be taken again this many cycles after its done pulse
FREE_GRACE = 2

# packed layouts, most significant field first
RECORD_FIELDS = (("region", 11), ("hit_map", 4), ("tot", 16), ("stamp", 9))
CLUSTER_RECORD_FIELDS = (
    ("error", 1),
    ("raw", 1),
    ("offset", 2),
    ("uncorrectable", 1),
    ("column", 4),
    ("record", 40),
)
STORE_FIELDS = (("parity", 1), ("uncorrectable", 1), ("column", 4), ("record", 40))
SEED_FIELDS = (("parity", 1), ("offset", 2), ("column", 4), ("region", 11), ("mask", 8))
CONTEXT_FIELDS = (
    ("header", 64),
    ("summary", 64),
    ("summary_seen", 1),
    ("error", 1),
    ("overflow", 1),
    ("records", 7),
    ("seeds", 7),
    ("raws", 7),
)
HEADER_FIELDS = (("word_type", 2), ("tag", 8), ("crossing", 9), ("window_less_one", 2), ("reserved", 43))
SUMMARY_FIELDS = (
    ("word_type", 2),
    ("tag", 8),
    ("uncorrectable", 1),
    ("trigger_lost", 1),
    ("crossing_lost", 1),
    ("reserved", 26),
    ("record_count", 9),
    ("truncated", 16),
)

# bits 50 and 49 are set by the compressor, and the descriptor may carry either value
SUMMARY_OWN_BITS = (1 << 50) | (1 << 49)


def pack(fields, **values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < 1 << width, f"{name} = {value} does not fit {width} bits"
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def parity(value):
    return bin(value).count("1") & 1


def named_seed(name):
    return zlib.crc32(name.encode()) ^ int(os.environ.get("KHB_SEED", "1"))


def member_address(context, seed, position):
    return context * CONTEXT_SLOTS + seed * POSITIONS + position


def raw_address(context, raw):
    return context * CONTEXT_SLOTS + RAW_BASE + raw


class Record:
    def __init__(self, column, region, offset, crossing, rng, raw=False, uncorrectable=False, error=False):
        self.column = column
        self.region = region
        self.offset = offset
        self.uncorrectable = uncorrectable
        self.error = error
        self.raw = raw or uncorrectable or error
        self.hit_map = rng.randrange(1, 16)
        self.tot = rng.getrandbits(16)
        self.stamp = (crossing + offset) % NUM_SLOTS

    @property
    def record(self):
        return pack(RECORD_FIELDS, region=self.region, hit_map=self.hit_map, tot=self.tot, stamp=self.stamp)

    def fill_value(self):
        return pack(
            CLUSTER_RECORD_FIELDS,
            error=int(self.error),
            raw=int(self.raw),
            offset=self.offset % 4,
            uncorrectable=int(self.uncorrectable),
            column=self.column,
            record=self.record,
        )

    def store_word(self):
        # a word that failed its receiver check keeps a failed check in the store
        body = pack(STORE_FIELDS, uncorrectable=int(self.uncorrectable), column=self.column, record=self.record)
        return pack(STORE_FIELDS, parity=parity(body) ^ int(self.error)) | body

    def __repr__(self):
        kind = "raw" if self.raw else "rec"
        return f"{kind}(c{self.column} r{self.region} o{self.offset})"


class Request:
    def __init__(self, op, word=0, record=None, last=False, error=False, overflow=False):
        self.op = op
        self.word = word
        self.record = record
        self.last = last
        self.error = error
        self.overflow = overflow

    def __repr__(self):
        return f"{OP_NAMES[self.op]}{' last' if self.last else ''}"


class Event:
    def __init__(self, tag, crossing, window, records, announced=None, summary=True, header_error=False,
                 summary_error=False):
        self.tag = tag
        self.records = records
        self.announced = len(records) if announced is None else announced
        self.summary_sent = summary
        self.cut = not summary or len(records) < min(self.announced, CONTEXT_RECORDS)
        self.header_error = header_error
        self.summary_error = summary_error
        self.header = pack(HEADER_FIELDS, word_type=WORD_HEADER, tag=tag, crossing=crossing,
                           window_less_one=window - 1)
        self.summary = pack(SUMMARY_FIELDS, word_type=WORD_SUMMARY, tag=tag, record_count=self.announced,
                            truncated=(tag * 0x3131) & 0xFFFF)

    @property
    def taken(self):
        return self.records[:CONTEXT_RECORDS] if self.summary_sent else []

    def requests(self):
        requests = [Request(FILL_HEADER, word=self.header, error=self.header_error)]
        if not self.summary_sent:
            requests.append(Request(FILL_CLOSE, last=True, error=True))
            return requests
        requests.append(Request(FILL_SUMMARY, word=self.summary, error=self.summary_error,
                                last=self.announced == 0))
        taken = self.taken
        for index, record in enumerate(taken):
            last = index == len(taken) - 1 and not self.cut
            requests.append(Request(FILL_RECORD, record=record, last=last, error=record.error,
                                    overflow=last and self.announced > CONTEXT_RECORDS))
        if self.cut:
            requests.append(Request(FILL_CLOSE, last=True, error=True))
        return requests

    def expected(self):
        taken = self.taken
        clustered = [record for record in taken if not record.raw]
        raws = [record for record in taken if record.raw]
        clusters = find_clusters([(record.column, record.region, record.offset) for record in clustered])
        seeds = []
        for seed_index, members in clusters:
            seed = clustered[seed_index]
            mask = 0
            for bit, _ in members:
                mask |= 1 << bit
            body = pack(SEED_FIELDS, offset=seed.offset, column=seed.column, region=seed.region, mask=mask)
            seeds.append((pack(SEED_FIELDS, parity=parity(body)) | body, seed,
                          [(bit, clustered[member]) for bit, member in members]))
        error = (self.header_error or self.summary_error or self.cut
                 or any(record.error for record in taken))
        return Context(self, seeds, raws, error)


class Context:
    def __init__(self, event, seeds, raws, error):
        self.event = event
        self.seeds = seeds
        self.raws = raws
        self.error = error

    def check_descriptor(self, bench, value):
        event = self.event
        got = unpack(CONTEXT_FIELDS, value)
        want = {
            "header": event.header,
            "summary_seen": int(event.summary_sent),
            "error": int(self.error),
            "overflow": int(event.summary_sent and event.announced > CONTEXT_RECORDS
                            and len(event.records) >= CONTEXT_RECORDS),
            "records": len(event.taken),
            "seeds": len(self.seeds),
            "raws": len(self.raws),
        }
        for name, expected in want.items():
            bench.check(got[name] == expected,
                        f"event {event.tag}: descriptor {name} {got[name]:#x}, expected {expected:#x}")
        if event.summary_sent:
            bench.check(got["summary"] & ~SUMMARY_OWN_BITS == event.summary,
                        f"event {event.tag}: descriptor summary {got['summary']:#x}, expected {event.summary:#x}")

    def reads(self, context):
        seed_reads = []
        store_reads = []
        for index, (seed_word, seed, members) in enumerate(self.seeds):
            seed_reads.append((index, seed_word, f"seed {index} at {seed}"))
            store_reads.append((member_address(context, index, SEED_POSITION), seed.store_word(),
                                f"seed {index} record {seed}"))
            for bit, member in members:
                store_reads.append((member_address(context, index, bit), member.store_word(),
                                    f"seed {index} member bit {bit} {member}"))
        for index, record in enumerate(self.raws):
            store_reads.append((raw_address(context, index), record.store_word(), f"raw {index} {record}"))
        return seed_reads, store_reads


class Policy:
    def __init__(self, fill=1.0, handover=1.0, read=1.0, done_delay=0):
        self.fill = fill
        self.handover = handover
        self.read = read
        self.done_delay = done_delay


class FinderBench:
    def __init__(self, dut, name, policy=None, cycle_limit=20000):
        self.dut = dut
        self.name = name
        self.random = random.Random(named_seed(name))
        self.policy = policy or Policy()
        self.cycle_limit = cycle_limit
        self.log = dut._log
        self.cycle = 0
        self.reset_remaining = 0
        self.in_reset = True
        self.reset_end = None
        self.tags = 0

        self.requests = deque()
        self.current = None
        self.expected = deque()
        self.headers_taken = 0
        self.dones = []
        self.empty_history = deque(maxlen=FREE_GRACE + 2)
        self.accepted = 0
        self.pause_at = None
        self.refused_headers = 0
        self.first_request_cycle = None
        self.last_request_cycle = None
        self.header_cycles = []

        # parser that takes a header only on header_ready, and an emitter that can hold its done
        self.gate_headers = False
        self.header_ready_before = False
        self.gated_waits = 0
        self.hold_done = False

        self.state = "idle"
        self.seed_reads = deque()
        self.store_reads = deque()
        self.pending_reads = []
        self.done_wait = 0
        self.done_now = False
        self.reading = (0, 0)
        self.offer = None
        self.contexts_checked = 0
        self.records_checked = 0

        dut.rst_n.value = Immediate(0)
        dut.clk.value = Immediate(0)
        for port in ("fill_valid", "handover_ready", "seed_read", "store_read", "done"):
            getattr(dut, port).value = Immediate(0)

    def check(self, condition, message):
        if not condition:
            raise AssertionError(f"{self.name}, cycle {self.cycle}: {message}")

    def read(self, handle, what):
        value = handle.value
        self.check(value.is_resolvable, f"{what} is {value}")
        return int(value)

    # stimulus
    def add(self, event):
        self.requests.extend(event.requests())
        self.expected.append(event.expected())
        return event

    def new_tag(self):
        self.tags += 1
        return self.tags % 256

    async def start(self):
        Clock(self.dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False)
        self.reset_remaining = 4
        cocotb.start_soon(self._run())

    def reset(self, cycles=3):
        self.reset_remaining = cycles

    def idle(self):
        return not self.requests and self.current is None and not self.expected and self.state == "idle"

    async def drain(self, limit=5000):
        end = self.cycle + limit
        while not self.idle():
            self.check(self.cycle < end, f"not drained within {limit} cycles: {len(self.requests)} requests "
                                         f"and {len(self.expected)} contexts left, emitter {self.state}")
            await FallingEdge(self.dut.clk)
        for _ in range(FREE_GRACE + 2):
            await FallingEdge(self.dut.clk)
        self.check(self.read(self.dut.contexts_empty, "contexts_empty") == 1,
                   "contexts_empty low with every context free")
        self.check(self.read(self.dut.handover_valid, "handover_valid") == 0, "hand-over offered with no event")

    # contexts still held
    def held(self):
        settled = sum(1 for cycle in self.dones if cycle <= self.cycle - FREE_GRACE)
        return self.headers_taken - settled

    def _clear(self):
        self.requests.clear()
        self.current = None
        self.expected.clear()
        self.headers_taken = 0
        self.dones = []
        self.state = "idle"
        self.seed_reads.clear()
        self.store_reads.clear()
        self.pending_reads = []
        self.done_now = False
        self.offer = None
        self.empty_history.clear()
        self.header_ready_before = False

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.check(self.cycle < self.cycle_limit, "cycle watchdog expired")

            if self.reset_remaining > 0:
                if not self.in_reset:
                    self._clear()
                self.in_reset = True
                self.reset_remaining -= 1
                dut.rst_n.value = 0
            elif self.in_reset:
                self.in_reset = False
                self.reset_end = self.cycle
                dut.rst_n.value = 1

            self._drive()
            await ReadOnly()
            if not self.in_reset:
                self._sample()
            self.cycle += 1

    def _drive(self):
        dut = self.dut
        policy = self.policy
        rng = self.random

        # fill port, noise while idle
        paused = self.pause_at is not None and self.accepted >= self.pause_at
        if (self.current is None and self.requests and self.gate_headers and not self.in_reset
                and self.requests[0].op == FILL_HEADER and not self.header_ready_before):
            self.gated_waits += 1
            paused = True
        if self.current is None and self.requests and not self.in_reset and not paused and rng.random() < policy.fill:
            self.current = self.requests.popleft()
        request = self.current
        if request is None:
            dut.fill_valid.value = 0
            dut.fill_op.value = rng.getrandbits(2)
            dut.fill_word.value = rng.getrandbits(64)
            dut.fill_record.value = rng.getrandbits(49)
            dut.fill_last.value = rng.getrandbits(1)
            dut.fill_error.value = rng.getrandbits(1)
            dut.fill_overflow.value = rng.getrandbits(1)
        else:
            dut.fill_valid.value = 1
            dut.fill_op.value = request.op
            dut.fill_word.value = request.word if request.op in (FILL_HEADER, FILL_SUMMARY) else rng.getrandbits(64)
            dut.fill_record.value = request.record.fill_value() if request.record else rng.getrandbits(49)
            dut.fill_last.value = int(request.last)
            dut.fill_error.value = int(request.error)
            dut.fill_overflow.value = int(request.overflow)

        # emitter side
        self.done_now = False
        seed_read = store_read = 0
        handover_ready = 0
        if self.in_reset:
            pass
        elif self.state == "idle":
            handover_ready = int(rng.random() < policy.handover)
        elif self.state == "reading":
            if self.seed_reads and rng.random() < policy.read:
                seed_read = 1
            if self.store_reads and rng.random() < policy.read:
                store_read = 1
        elif self.state == "done" and not self.hold_done:
            if self.done_wait == 0:
                self.done_now = True
            else:
                self.done_wait -= 1
        self.reading = (seed_read, store_read)
        dut.handover_ready.value = handover_ready
        dut.seed_read.value = seed_read
        dut.store_read.value = store_read
        dut.seed_index.value = self.seed_reads[0][0] if seed_read else rng.getrandbits(6)
        dut.store_address.value = self.store_reads[0][0] if store_read else rng.randrange(2 * CONTEXT_SLOTS)
        dut.done.value = int(self.done_now)

    def _sample(self):
        dut = self.dut
        first = self.cycle - self.reset_end

        # read data
        for kind, expected, what in self.pending_reads:
            handle = dut.seed if kind == "seed" else dut.store_word
            value = self.read(handle, what)
            self.check(value == expected, f"{what}: read {value:#x}, expected {expected:#x}")
            self.records_checked += kind == "store"
        self.pending_reads = []

        if first >= FREE_GRACE:
            self.check(self.read(dut.vote_disagree, "vote_disagree") == 0, "vote_disagree without an upset")

        # header_ready from the contexts held before this edge and a release at it
        held = self.headers_taken - len(self.dones)
        header_ready = self.read(dut.header_ready, "header_ready")
        expected = int(held < 2 or self.done_now)
        released = ", one released at this edge" if self.done_now else ""
        self.check(header_ready == expected,
                   f"header_ready {header_ready}, expected {expected} with {held} context(s) held{released}")
        self.header_ready_before = header_ready

        # fill handshake
        request = self.current
        if request is not None:
            ready = self.read(dut.fill_ready, "fill_ready")
            if ready:
                self.accepted += 1
                if self.first_request_cycle is None:
                    self.first_request_cycle = self.cycle
                self.last_request_cycle = self.cycle
                if request.op == FILL_HEADER:
                    self.headers_taken += 1
                    self.header_cycles.append(self.cycle)
                self.current = None
            elif request.op != FILL_HEADER:
                self.check(False, f"{request} refused, the finder must take one request every cycle")
            elif self.gate_headers:
                self.check(False, "header refused in the cycle after header_ready")
            else:
                self.refused_headers += 1
                self.check(first < FREE_GRACE or self.held() >= 2,
                           f"header refused with {2 - self.held()} context(s) free")

        # contexts_empty after a steady view
        self.empty_history.append(self.headers_taken - len(self.dones))
        if first >= FREE_GRACE and len(self.empty_history) == self.empty_history.maxlen:
            empty = self.read(dut.contexts_empty, "contexts_empty")
            if all(held == 0 for held in self.empty_history):
                self.check(empty == 1, "contexts_empty low with no context held")
            elif all(held > 0 for held in self.empty_history):
                self.check(empty == 0, "contexts_empty high with a context held")

        # hand-over
        valid = self.read(dut.handover_valid, "handover_valid")
        if valid:
            offer = (self.read(dut.handover_context, "handover_context"), self.read(dut.descriptor, "descriptor"))
            if self.offer is not None:
                self.check(offer == self.offer, "hand-over changed while it waited")
            self.offer = offer
        else:
            self.check(self.offer is None, "handover_valid fell before the hand-over was taken")
        if self.state == "idle" and valid and int(dut.handover_ready.value):
            self.check(bool(self.expected), "hand-over with no event completed")
            context_index, descriptor = self.offer
            self.offer = None
            context = self.expected.popleft()
            context.check_descriptor(self, descriptor)
            seed_reads, store_reads = context.reads(context_index)
            self.seed_reads = deque(seed_reads)
            self.store_reads = deque(store_reads)
            self.state = "reading"
            self.contexts_checked += 1
            return

        # context reads
        if self.state == "reading":
            seed_read, store_read = self.reading
            if seed_read:
                _, expected, what = self.seed_reads.popleft()
                self.pending_reads.append(("seed", expected, what))
            if store_read:
                _, expected, what = self.store_reads.popleft()
                self.pending_reads.append(("store", expected, what))
            if not self.seed_reads and not self.store_reads:
                self.state = "done"
                delay = self.policy.done_delay
                self.done_wait = self.random.randint(0, delay) if delay else 0
        elif self.state == "done" and self.done_now:
            self.dones.append(self.cycle)
            self.state = "idle"


# stimulus helpers
def window_records(rng, crossing, places, raw_share=0.0, error_share=0.0):
    records = []
    for column, region, offset in places:
        raw = rng.random() < raw_share
        error = rng.random() < error_share
        records.append(Record(column, region, offset, crossing, rng, uncorrectable=raw and rng.random() < 0.5,
                              raw=raw, error=error))
    return records


def block_places(rng, count, columns, regions, offsets=1):
    return [(rng.randrange(*columns), rng.randrange(*regions), rng.randrange(offsets)) for _ in range(count)]


async def finish(bench, events):
    await bench.drain()
    bench.check(bench.contexts_checked == events, f"{bench.contexts_checked} hand-overs for {events} events")
    bench.log.info(f"{bench.contexts_checked} contexts and {bench.records_checked} store words checked")


def make_event(bench, places, crossing=100, window=4, **options):
    records = [Record(column, region, offset, crossing, bench.random) for column, region, offset in places]
    return Event(bench.new_tag(), crossing, window, records, **options)


# back-to-back forwarding
@cocotb.test()
async def forward_join(dut):
    bench = FinderBench(dut, "forward_join")
    await bench.start()
    count = 0
    for bit, (dc, dr) in enumerate(((-1, -1), (-1, 0), (-1, 1), (0, -1), (0, 1), (1, -1), (1, 0), (1, 1))):
        # seed, then a member right behind it, then a second member of the same seed
        places = [(7, 500 + bit * 4, 0), (7 + dc, 500 + bit * 4 + dr, 0), (7 - dc, 500 + bit * 4 - dr, 0)]
        bench.add(make_event(bench, places))
        count += 1
    # a chain in which every record joins the seed made two records before
    places = [(3, 40, 1), (3, 41, 1), (4, 40, 1), (2, 39, 1), (4, 41, 1), (3, 39, 1), (2, 40, 1), (2, 41, 1),
              (4, 39, 1)]
    bench.add(make_event(bench, places))
    await finish(bench, count + 1)


@cocotb.test()
async def forward_same_position(dut):
    bench = FinderBench(dut, "forward_same_position")
    await bench.start()
    count = 0
    for dc, dr in ((-1, -1), (0, 1), (1, 0), (1, 1)):
        # the third record finds its position taken and becomes a seed, which the fourth joins
        places = [(8, 300, 2), (8 + dc, 300 + dr, 2), (8 + dc, 300 + dr, 2), (8 + 2 * dc, 300 + 2 * dr, 2)]
        bench.add(make_event(bench, places))
        # same position at another offset is not the same cluster
        places = [(8, 300, 0), (8 + dc, 300 + dr, 1), (8 + dc, 300 + dr, 0), (8 + dc, 300 + dr, 1)]
        bench.add(make_event(bench, places))
        count += 2
    await finish(bench, count)


@cocotb.test()
async def forward_own_position(dut):
    bench = FinderBench(dut, "forward_own_position")
    await bench.start()
    places = [(5, 1000, 0), (5, 1000, 0), (5, 1000, 0), (5, 1001, 0), (5, 1001, 0), (6, 1000, 0)]
    bench.add(make_event(bench, places))
    places = [(0, 0, 3), (0, 0, 3), (1, 1, 3), (1, 1, 3), (0, 1, 3), (1, 0, 3)]
    bench.add(make_event(bench, places))
    await finish(bench, 2)


# dense groups
@cocotb.test()
async def full_clusters(dut):
    bench = FinderBench(dut, "full_clusters")
    await bench.start()
    rng = bench.random
    neighbours = [(dc, dr) for dc in (-1, 0, 1) for dr in (-1, 0, 1) if (dc, dr) != (0, 0)]
    for event in range(4):
        places = []
        for cluster in range(5):
            column, region, offset = 1 + 3 * cluster, 100 + 400 * event + 7 * cluster, cluster % 4
            rng.shuffle(neighbours)
            places.append((column, region, offset))
            places.extend((column + dc, region + dr, offset) for dc, dr in neighbours)
        # two full clusters side by side, in interleaved order
        places.append((6, 1900, 0))
        places.append((8, 1900, 0))
        for dc, dr in neighbours:
            places.append((6 + dc, 1900 + dr, 0))
            places.append((8 + dc, 1900 + dr, 0))
        bench.add(make_event(bench, places[:64]))
    await finish(bench, 4)


@cocotb.test()
async def array_edges(dut):
    bench = FinderBench(dut, "array_edges")
    await bench.start()
    last_region = REGIONS - 1
    corners = [(0, 0), (0, last_region), (15, 0), (15, last_region)]
    for column, region in corners:
        places = [(column, region, 0)]
        for dc in (-1, 0, 1):
            for dr in (-1, 0, 1):
                if 0 <= column + dc < NUM_COLUMNS and 0 <= region + dr < REGIONS and (dc, dr) != (0, 0):
                    places.append((column + dc, region + dr, 0))
        # positions across the end that a wrapped subtraction would call neighbours
        places.append(((column + 1) % NUM_COLUMNS, region, 0))
        places.append((column, (region + 1) % REGIONS, 0))
        places.append(((column - 1) % NUM_COLUMNS, (region - 1) % REGIONS, 0))
        bench.add(make_event(bench, places))
    # seeds on the far side, then records on the near side
    bench.add(make_event(bench, [(15, 10, 1), (0, 10, 1), (0, 11, 1), (15, 11, 1), (8, last_region, 1),
                                 (8, 0, 1), (9, 0, 1), (7, last_region, 1)]))
    await finish(bench, 5)


# context capacity
@cocotb.test()
async def full_contexts(dut):
    bench = FinderBench(dut, "full_contexts")
    await bench.start()
    rng = bench.random
    # 64 seeds, no two neighbours
    places = [(2 * (index % 8), 4 * (index // 8), 0) for index in range(64)]
    bench.add(make_event(bench, places))
    # 64 records in a small block
    bench.add(make_event(bench, block_places(rng, 64, (4, 9), (600, 606), 2)))
    # more announced than a context holds, so the 64th completes the context
    bench.add(make_event(bench, block_places(rng, 64, (0, 16), (0, 20), 4), announced=100))
    bench.add(make_event(bench, block_places(rng, 64, (0, 4), (0, 8), 1), announced=256))
    bench.add(make_event(bench, block_places(rng, 63, (0, 4), (0, 8), 1)))
    bench.add(make_event(bench, block_places(rng, 64, (10, 16), (2040, 2048), 3)))
    await finish(bench, 6)


@cocotb.test()
async def raw_between(dut):
    bench = FinderBench(dut, "raw_between")
    await bench.start()
    rng = bench.random
    crossing = 510
    for event in range(6):
        places = block_places(rng, 8 + 10 * event, (3, 7), (20, 25), 4)
        records = window_records(rng, crossing, places, raw_share=0.3, error_share=0.05 * event)
        # a raw record on a seed's own position and on a neighbour must not join
        records.insert(1, Record(places[0][0], places[0][1], places[0][2], crossing, rng, uncorrectable=True))
        records.insert(2, Record(places[0][0] + 1, places[0][1], places[0][2], crossing, rng, error=True))
        bench.add(Event(bench.new_tag(), crossing, 4, records[:64]))
    # out-of-window stamps arrive with raw set and an offset of no meaning
    records = [Record(5, 5, 0, crossing, rng), Record(5, 6, 0, crossing, rng, raw=True),
               Record(6, 6, 0, crossing, rng), Record(4, 4, 0, crossing, rng, raw=True)]
    records[1].stamp = (crossing + 9) % NUM_SLOTS
    records[1].offset = 9 % 4
    records[3].stamp = (crossing + 4) % NUM_SLOTS
    bench.add(Event(bench.new_tag(), crossing, 4, records))
    # only raw records
    bench.add(Event(bench.new_tag(), crossing, 1, window_records(rng, crossing, places[:10], raw_share=1.0)))
    await finish(bench, 8)


# flow
# a flipped seed key keeps its failed check while members join
@cocotb.test()
async def seed_upsets(dut):
    bench = FinderBench(dut, "seed_upsets")
    await bench.start()
    members = [(4, 99, 0), (6, 101, 0), (5, 101, 0), (6, 100, 0)]
    parity_bit = 25
    # mask bits 2 and 5 stand for positions that no member takes
    for flipped in (parity_bit, 2, 5, parity_bit):
        event = make_event(bench, [(5, 100, 0)] + members)
        bench.add(event)
        seed_word, seed, joined = bench.expected[-1].seeds[0]
        bench.expected[-1].seeds[0] = (seed_word ^ (1 << flipped), seed, joined)

        # hold the fill port behind the seed until its key is written
        bench.pause_at = bench.accepted + 3
        while bench.accepted < bench.pause_at:
            await FallingEdge(dut.clk)
        for _ in range(6):
            await FallingEdge(dut.clk)
        for context in range(2):
            handle = dut.u_finder.seed_table[context][0]
            handle.value = int(handle.value) ^ (1 << flipped)
        bench.pause_at = None
        await bench.drain()
    bench.check(bench.contexts_checked == 4, f"{bench.contexts_checked} hand-overs for 4 events")


@cocotb.test()
async def contexts_busy(dut):
    bench = FinderBench(dut, "contexts_busy", Policy(handover=0.05, done_delay=40))
    await bench.start()
    rng = bench.random
    for size in (0, 5, 64, 1, 0, 30, 2, 64, 0):
        bench.add(make_event(bench, block_places(rng, size, (0, 4), (0, 6), 2)))
    await finish(bench, 9)
    bench.check(bench.refused_headers > 0, "no header ever waited for a context")


@cocotb.test()
async def handover_backpressure(dut):
    bench = FinderBench(dut, "handover_backpressure", Policy(handover=0.3, read=0.6, done_delay=6))
    await bench.start()
    rng = bench.random
    sizes = [rng.choice((0, 1, 2, 9, 33, 64)) for _ in range(16)]
    for size in sizes:
        bench.add(make_event(bench, block_places(rng, size, (6, 10), (1000, 1005), 3)))
    await finish(bench, len(sizes))


@cocotb.test()
async def cut_events(dut):
    bench = FinderBench(dut, "cut_events", Policy(handover=0.5))
    await bench.start()
    rng = bench.random
    # cut before the summary, right after it, and part way through the records
    bench.add(make_event(bench, [], announced=5, summary=False))
    bench.add(make_event(bench, [], announced=5))
    bench.add(make_event(bench, block_places(rng, 3, (0, 3), (0, 3)), announced=10))
    bench.add(make_event(bench, block_places(rng, 40, (0, 3), (0, 3)), announced=200))
    bench.add(make_event(bench, block_places(rng, 63, (0, 3), (0, 3)), announced=64))
    # empty events back to back and flagged words that cut nothing
    bench.add(make_event(bench, [], header_error=True))
    bench.add(make_event(bench, []))
    bench.add(make_event(bench, [], summary=False))
    bench.add(make_event(bench, block_places(rng, 4, (0, 3), (0, 3)), summary_error=True))
    bench.add(make_event(bench, []))
    await finish(bench, 10)


@cocotb.test()
async def reset_mid_event(dut):
    bench = FinderBench(dut, "reset_mid_event", Policy(handover=0.5, read=0.5))
    await bench.start()
    rng = bench.random
    for size in (64, 12, 40):
        bench.add(make_event(bench, block_places(rng, size, (0, 5), (0, 5), 2)))
    while bench.contexts_checked < 1:
        await FallingEdge(dut.clk)
    for _ in range(20):
        await FallingEdge(dut.clk)
    bench.reset(3)
    while not bench.in_reset:
        await FallingEdge(dut.clk)
    # a header offered in the first cycle after reset
    bench.add(make_event(bench, block_places(rng, 20, (0, 5), (0, 5), 2)))
    bench.add(make_event(bench, []))
    checked = bench.contexts_checked
    await bench.drain()
    bench.check(bench.contexts_checked == checked + 2, "events after the reset were not handed over")


# The parser takes a header only on header_ready and offers it in the next cycle. Each round holds
# the drained context's done until the next header has waited, so both contexts are held.
@cocotb.test()
async def header_ready_release(dut):
    bench = FinderBench(dut, "header_ready_release")
    bench.gate_headers = True
    bench.hold_done = True
    await bench.start()
    rng = bench.random
    sizes = (6, 0, 12, 3, 64, 1)
    for size in sizes:
        bench.add(make_event(bench, block_places(rng, size, (2, 6), (700, 705), 2)))

    for round_index in range(len(sizes) - 2):
        end = bench.cycle + 2000
        while not (bench.state == "done" and bench.headers_taken - len(bench.dones) == 2
                   and bench.current is None and bench.requests and bench.requests[0].op == FILL_HEADER):
            bench.check(bench.cycle < end, f"round {round_index}: both contexts never held")
            await FallingEdge(dut.clk)

        for _ in range(8 + round_index):
            await FallingEdge(dut.clk)

        taken = bench.headers_taken
        bench.hold_done = False
        while bench.headers_taken == taken:
            bench.check(bench.cycle < end, f"round {round_index}: waiting header never taken")
            await FallingEdge(dut.clk)
        bench.hold_done = True
        bench.log.info(f"round {round_index}: context released in cycle {bench.dones[-1]}, header taken in cycle "
                       f"{bench.header_cycles[-1]}")

    bench.hold_done = False
    await finish(bench, len(sizes))
    bench.log.info(f"{bench.gated_waits} cycles with a header held back")


async def run_random(dut, name, policy, events):
    bench = FinderBench(dut, name, policy, cycle_limit=60000)
    await bench.start()
    rng = bench.random
    for _ in range(events):
        crossing = rng.randrange(NUM_SLOTS)
        window = rng.randint(1, 4)
        size = rng.choice((0, 1, 2, 3, rng.randint(4, 20), rng.randint(20, 64), 64, rng.randint(65, 90)))
        announced = size
        columns = sorted(rng.sample(range(NUM_COLUMNS + 1), 2))
        start = rng.choice((0, rng.randrange(REGIONS - 8), REGIONS - 8))
        places = block_places(rng, min(size, 64), (columns[0], max(columns[1], columns[0] + 1)),
                              (start, start + rng.randint(2, 8)), window)
        records = window_records(rng, crossing, places, raw_share=rng.choice((0.0, 0.1, 0.4)),
                                 error_share=0.02)
        summary = True
        roll = rng.random()
        if roll < 0.05:
            summary = False
            records = []
        elif roll < 0.12 and records:
            records = records[:rng.randrange(len(records))]
        bench.add(Event(bench.new_tag(), crossing, window, records, announced=announced, summary=summary,
                        header_error=rng.random() < 0.03, summary_error=rng.random() < 0.03))
    await finish(bench, events)


@cocotb.test()
async def random_events_fast(dut):
    await run_random(dut, "random_events_fast", Policy(), 60)


@cocotb.test()
async def random_events_stalls(dut):
    await run_random(dut, "random_events_stalls", Policy(fill=0.7, handover=0.4, read=0.7, done_delay=5), 50)


@cocotb.test()
async def random_dense(dut):
    bench = FinderBench(dut, "random_dense", cycle_limit=40000)
    await bench.start()
    rng = bench.random
    for _ in range(40):
        # one small block and few offsets, so nearly every record meets the one before it
        column = rng.randrange(NUM_COLUMNS - 2)
        region = rng.choice((0, REGIONS - 4, rng.randrange(REGIONS - 4)))
        places = block_places(rng, rng.choice((9, 30, 64)), (column, column + 3), (region, region + 4),
                              rng.choice((1, 2)))
        bench.add(make_event(bench, places))
    await finish(bench, 40)


@cocotb.test()
async def one_per_cycle(dut):
    bench = FinderBench(dut, "one_per_cycle")
    await bench.start()
    rng = bench.random
    sizes = [64] * 6 + [8] * 10 + [1] * 10 + [32, 1] * 4
    for size in sizes:
        bench.add(make_event(bench, block_places(rng, size, (0, 6), (0, 6), 4)))
    await finish(bench, len(sizes))
    span = bench.last_request_cycle - bench.first_request_cycle + 1
    bench.log.info(f"{bench.accepted} requests in {span} cycles, {bench.refused_headers} header waits")
    bench.check(bench.accepted == sum(sizes) + 2 * len(sizes), "requests lost")
