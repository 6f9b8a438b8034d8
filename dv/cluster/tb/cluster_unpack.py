from collections import Counter
from dataclasses import dataclass, field

TYPE_RECORD, TYPE_HEADER, TYPE_SUMMARY, TYPE_SERVICE = 0, 1, 2, 3
PAYLOAD_WIDTH = 62

# member offsets (column, region) in mask bit order
NEIGHBOURS = [(-1, -1), (-1, 0), (-1, 1), (0, -1), (0, 1), (1, -1), (1, 0), (1, 1)]


def bits(value, high, low):
    return value >> low & ((1 << (high - low + 1)) - 1)


@dataclass
class OutputEvent:
    header: int
    summary: int = None
    payload: list = field(default_factory=list)

    @property
    def tag(self):
        return bits(self.header, 61, 54)

    @property
    def crossing(self):
        return bits(self.header, 53, 45)

    @property
    def record_count(self):
        return bits(self.summary, 24, 16) if self.summary is not None else 0

    @property
    def compressed(self):
        return self.summary is not None and bool(bits(self.summary, 50, 50))

    @property
    def error(self):
        return self.summary is not None and bool(bits(self.summary, 49, 49))


def split_events(words):
    events = []
    problems = []
    for index, word in enumerate(words):
        kind = bits(word, 63, 62)
        if kind == TYPE_HEADER:
            events.append(OutputEvent(word))
        elif not events:
            problems.append(f"word {index} ({word:016x}) before any header")
        elif kind == TYPE_SUMMARY:
            if events[-1].summary is not None or events[-1].payload:
                problems.append(f"word {index}: summary out of place")
            events[-1].summary = word
        elif kind == TYPE_RECORD:
            if events[-1].summary is None:
                problems.append(f"word {index}: payload word before the summary")
            events[-1].payload.append(word)
        else:
            problems.append(f"word {index}: service word on the event channel")
    return events, problems


class BitReader:
    def __init__(self, payload):
        self.stream = 0
        for index, word in enumerate(payload):
            self.stream |= bits(word, 61, 0) << (PAYLOAD_WIDTH * index)
        self.length = PAYLOAD_WIDTH * len(payload)
        self.position = 0

    def take(self, width):
        if self.position + width > self.length:
            raise ValueError(f"field runs past the payload at bit {self.position}")
        value = bits(self.stream, self.position + width - 1, self.position)
        self.position += width
        return value

    def rest_is_zero(self):
        return self.stream >> self.position == 0


def read_tots(reader, hit_map):
    tots = [0, 0, 0, 0]
    for pixel in range(4):
        if hit_map >> pixel & 1:
            tots[pixel] = reader.take(4)
    return tots


def read_field(reader):
    kind = reader.take(2)
    error = bool(reader.take(1))
    if kind == 0:
        return {"kind": "empty", "error": error}
    if kind == 1:
        head = {"kind": "head", "error": error, "offset": reader.take(2), "column": reader.take(4)}
        head["region"] = reader.take(11)
        head["mask"] = reader.take(8)
        head["hit_map"] = reader.take(4)
        head["tots"] = read_tots(reader, head["hit_map"])
        return head
    if kind == 2:
        member = {"kind": "member", "error": error, "hit_map": reader.take(4)}
        member["tots"] = read_tots(reader, member["hit_map"])
        return member
    raw = {"kind": "raw", "error": error, "uncorrectable": bool(reader.take(1)), "column": reader.take(4)}
    raw["record"] = reader.take(40)
    return raw


def compose_record(region, hit_map, tots, stamp):
    record = region << 29 | hit_map << 25 | stamp
    for pixel in range(4):
        record |= tots[pixel] << (9 + 4 * pixel)
    return record


def hit_tots_only(record):
    hit_map = bits(record, 28, 25)
    for pixel in range(4):
        if not hit_map >> pixel & 1:
            record &= ~(0xF << (9 + 4 * pixel))
    return record


@dataclass
class UnpackedEvent:
    event: OutputEvent
    fields: list
    records: list
    raw: list
    empty: int
    problems: list


def unpack_event(event):
    problems = []
    reader = BitReader(event.payload)
    fields = []
    records = []
    raw = []
    empty = 0
    members_due = []
    seed = None
    for number in range(event.record_count):
        try:
            item = read_field(reader)
        except ValueError as error:
            problems.append(f"field {number}: {error}")
            break
        fields.append(item)
        if members_due and item["kind"] != "member":
            problems.append(f"field {number}: {item['kind']} where a member of mask bit {members_due[0]} is due")
            members_due = []
        if item["kind"] == "head":
            seed = item
            members_due = [bit for bit in range(8) if item["mask"] >> bit & 1]
            stamp = (event.crossing + item["offset"]) % 512
            record = compose_record(item["region"], item["hit_map"], item["tots"], stamp)
            records.append((item["column"], False, record))
        elif item["kind"] == "member":
            if not members_due:
                problems.append(f"field {number}: member with no mask bit left")
                continue
            column_step, region_step = NEIGHBOURS[members_due.pop(0)]
            column = seed["column"] + column_step
            region = seed["region"] + region_step
            if not (0 <= column < 16 and 0 <= region < 2048):
                problems.append(f"field {number}: member outside the array at column {column}, region {region}")
            stamp = (event.crossing + seed["offset"]) % 512
            record = compose_record(region & 0x7FF, item["hit_map"], item["tots"], stamp)
            records.append((column & 0xF, False, record))
        elif item["kind"] == "raw":
            records.append((item["column"], item["uncorrectable"], item["record"]))
            raw.append(records[-1])
        else:
            empty += 1
    if members_due:
        problems.append(f"event ends with members of mask bits {members_due} missing")
    if not reader.rest_is_zero():
        problems.append("padding after the last field is not zero")
    used = reader.position
    if len(event.payload) != -(-used // PAYLOAD_WIDTH):
        problems.append(f"{len(event.payload)} payload words for {used} bits of fields")
    return UnpackedEvent(event, fields, records, raw, empty, problems)


def record_key(column, uncorrectable, record):
    return (column, bool(uncorrectable), hit_tots_only(record))


def input_record_keys(record_words):
    return Counter(record_key(bits(word, 60, 57), bits(word, 61, 61), bits(word, 39, 0)) for word in record_words)


def output_record_keys(unpacked):
    return Counter(record_key(*record) for record in unpacked.records)


def exact_records(record_words):
    return Counter((bits(word, 60, 57), bool(bits(word, 61, 61)), bits(word, 39, 0)) for word in record_words)
