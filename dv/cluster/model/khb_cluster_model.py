import itertools
from dataclasses import dataclass, field

PAYLOAD_BITS = 62
CONTEXT_RECORDS = 64
STAMP_MODULUS = 512
COUNTER_MAX = 0xFFFF

RECORD, HEADER, SUMMARY, SERVICE = range(4)
EVENT_CHANNEL, SERVICE_CHANNEL = 0, 1

KIND_EMPTY, KIND_HEAD, KIND_MEMBER, KIND_RAW = range(4)

# (column step, region step) of every mask bit
MASK_STEPS = ((-1, -1), (-1, 0), (-1, 1), (0, -1), (0, 1), (1, -1), (1, 0), (1, 1))
MASK_BIT = {step: bit for bit, step in enumerate(MASK_STEPS)}

UNCORRECTABLE_BIT = 61
COMPRESSED_BIT = 50
SUMMARY_ERROR_BIT = 49

ID_VALUE = 0x4B484301
ID_ADDRESS = 0x000
STATUS_ADDRESS = 0x004
CONTROL_ADDRESS = 0x008
COUNTERS = {
    "EVENTS": 0x040,
    "RECORDS_IN": 0x044,
    "CLUSTERS": 0x048,
    "RAW_FIELDS": 0x04C,
    "OVERFLOW_RECORDS": 0x050,
    "EMPTY_FIELDS": 0x054,
    "PAYLOAD_WORDS": 0x058,
    "FORMAT_ERRORS": 0x05C,
    "OVERFLOW_ERRORS": 0x060,
    "PARITY_ERRORS": 0x064,
    "CREDIT_ERRORS": 0x068,
    "VOTE_DISAGREEMENTS": 0x06C,
}
COUNTER_NAMES = {address: name for name, address in COUNTERS.items()}

STATUS_READY = 1 << 0
STATUS_OVERFLOW = 1 << 1
STATUS_CREDIT = 1 << 2
STATUS_FORMAT = 1 << 3
STATUS_PARITY = 1 << 4
STATUS_STARTED = 1 << 5
STATUS_COMPRESSED = 1 << 6
STATUS_PENDING = 1 << 7
STATUS_STICKY = STATUS_OVERFLOW | STATUS_CREDIT | STATUS_FORMAT | STATUS_PARITY


# input words


def make_record(region, hit_map, tots, stamp):
    value = (region & 0x7FF) << 29 | (hit_map & 0xF) << 25 | (stamp & 0x1FF)
    for pixel, tot in enumerate(tots):
        value |= (tot & 0xF) << (9 + 4 * pixel)
    return value


def record_region(record):
    return record >> 29 & 0x7FF


def record_hit_map(record):
    return record >> 25 & 0xF


def record_tots(record):
    return [record >> (9 + 4 * pixel) & 0xF for pixel in range(4)]


def record_stamp(record):
    return record & 0x1FF


def header_word(tag, crossing, window):
    return HEADER << 62 | (tag & 0xFF) << 54 | (crossing & 0x1FF) << 45 | ((window - 1) & 0x3) << 43


def summary_word(tag, record_count, truncated=0, uncorrectable=False, trigger_lost=False, crossing_lost=False):
    return (
        SUMMARY << 62
        | (tag & 0xFF) << 54
        | int(uncorrectable) << 53
        | int(trigger_lost) << 52
        | int(crossing_lost) << 51
        | (record_count & 0x1FF) << 16
        | (truncated & 0xFFFF)
    )


def record_word(record, column, uncorrectable=False):
    return RECORD << 62 | int(uncorrectable) << UNCORRECTABLE_BIT | (column & 0xF) << 57 | (record & ((1 << 40) - 1))


def service_word(kind, address, data):
    return SERVICE << 62 | (kind & 0x3) << 60 | (address & 0xFFF) << 48 | (data & 0xFFFFFFFF)


def word_type(word):
    return word >> 62 & 0x3


def header_tag(word):
    return word >> 54 & 0xFF


def header_crossing(word):
    return word >> 45 & 0x1FF


def header_window(word):
    return (word >> 43 & 0x3) + 1


def summary_count(word):
    return word >> 16 & 0x1FF


def word_column(word):
    return word >> 57 & 0xF


def word_uncorrectable(word):
    return bool(word >> UNCORRECTABLE_BIT & 1)


def word_record(word):
    return word & ((1 << 40) - 1)


def stamp_offset(stamp, crossing):
    return (stamp - crossing) % STAMP_MODULUS


# cluster rule


def find_clusters(positions):
    seeds = []
    for index, (column, region, offset) in enumerate(positions):
        for seed in seeds:
            if seed["offset"] != offset:
                continue
            bit = MASK_BIT.get((column - seed["column"], region - seed["region"]))
            if bit is None or bit in seed["members"]:
                continue
            seed["members"][bit] = index
            break
        else:
            seeds.append({"index": index, "column": column, "region": region, "offset": offset, "members": {}})
    return [(seed["index"], sorted(seed["members"].items())) for seed in seeds]


# fields


def _tot_bits(hit_map, tots):
    value = 0
    width = 0
    for pixel in range(4):
        if hit_map >> pixel & 1:
            value |= (tots[pixel] & 0xF) << width
            width += 4
    return value, width


def head_field(offset, column, region, mask, hit_map, tots, error=False):
    tot_value, tot_width = _tot_bits(hit_map, tots)
    value = (
        KIND_HEAD
        | int(error) << 2
        | (offset & 0x3) << 3
        | (column & 0xF) << 5
        | (region & 0x7FF) << 9
        | (mask & 0xFF) << 20
        | (hit_map & 0xF) << 28
        | tot_value << 32
    )
    return value, 32 + tot_width


def member_field(hit_map, tots, error=False):
    tot_value, tot_width = _tot_bits(hit_map, tots)
    return KIND_MEMBER | int(error) << 2 | (hit_map & 0xF) << 3 | tot_value << 7, 7 + tot_width


def raw_field(word, error=False):
    value = KIND_RAW | int(error) << 2 | int(word_uncorrectable(word)) << 3 | word_column(word) << 4 | word_record(word) << 8
    return value, 48


def empty_field(error=False):
    return KIND_EMPTY | int(error) << 2, 3


def pack_fields(fields):
    stream = 0
    length = 0
    for value, width in fields:
        stream |= value << length
        length += width
    count = -(-length // PAYLOAD_BITS)
    return [RECORD << 62 | (stream >> (PAYLOAD_BITS * index) & ((1 << PAYLOAD_BITS) - 1)) for index in range(count)]


# events


@dataclass
class Taken:
    word: int
    parity_error: bool = False


@dataclass
class EncodedEvent:
    words: list
    fields: list
    clusters: int = 0
    raw_fields: int = 0
    overflow_records: int = 0
    empty_fields: int = 0
    summary_error: bool = False


def _taken(records):
    return [record if isinstance(record, Taken) else Taken(record) for record in records]


def cut_summary(header):
    return SUMMARY << 62 | header_tag(header) << 54 | 1 << COMPRESSED_BIT | 1 << SUMMARY_ERROR_BIT


def record_is_raw(taken, header):
    if taken.parity_error or word_uncorrectable(taken.word):
        return True
    offset = stamp_offset(record_stamp(word_record(taken.word)), header_crossing(header))
    return offset >= header_window(header)


def _record_head(taken, header, mask=0):
    record = word_record(taken.word)
    return head_field(
        stamp_offset(record_stamp(record), header_crossing(header)),
        word_column(taken.word),
        record_region(record),
        mask,
        record_hit_map(record),
        record_tots(record),
    )


def encode_fields(header, records, announced):
    records = _taken(records)
    context = records[:CONTEXT_RECORDS]
    overflow = records[CONTEXT_RECORDS:]
    result = EncodedEvent(words=[], fields=[], overflow_records=len(overflow))

    # clusters of the context
    clustered = [taken for taken in context if not record_is_raw(taken, header)]
    positions = []
    for taken in clustered:
        record = word_record(taken.word)
        offset = stamp_offset(record_stamp(record), header_crossing(header))
        positions.append((word_column(taken.word), record_region(record), offset))
    for seed_index, members in find_clusters(positions):
        mask = 0
        for bit, _ in members:
            mask |= 1 << bit
        result.fields.append(_record_head(clustered[seed_index], header, mask))
        for _, member_index in members:
            record = word_record(clustered[member_index].word)
            result.fields.append(member_field(record_hit_map(record), record_tots(record)))
        result.clusters += 1

    # raw records of the context
    for taken in context:
        if record_is_raw(taken, header):
            result.fields.append(raw_field(taken.word, taken.parity_error))
            result.raw_fields += 1

    # overflow records, never merged
    for taken in overflow:
        if record_is_raw(taken, header):
            result.fields.append(raw_field(taken.word, taken.parity_error))
            result.raw_fields += 1
        else:
            result.fields.append(_record_head(taken, header))
            result.clusters += 1

    # records that never arrived
    for _ in range(announced - len(records)):
        result.fields.append(empty_field())
        result.empty_fields += 1
    return result


def encode_event(header, summary, records, cut=False, header_parity=False, summary_parity=False):
    records = _taken(records)
    if summary is None:
        return EncodedEvent(words=[header, cut_summary(header)], fields=[], summary_error=True)
    announced = summary_count(summary)

    # the context of a longer event is taken to leave at its 64th record, before any cut. This holds
    # only when the emitter is free by then, so tests that cut such an event leave it time to drain.
    handed_at_64 = announced > CONTEXT_RECORDS and len(records) >= CONTEXT_RECORDS
    error = header_parity or summary_parity or any(taken.parity_error for taken in records[:CONTEXT_RECORDS])
    error = error or (cut and not handed_at_64)

    result = encode_fields(header, records, announced)
    result.summary_error = error
    summary_out = summary & ~(1 << SUMMARY_ERROR_BIT) | 1 << COMPRESSED_BIT | int(error) << SUMMARY_ERROR_BIT
    result.words = [header, summary_out] + pack_fields(result.fields)
    return result


def bypass_words(header, summary, records):
    words = [header]
    if summary is not None:
        words.append(summary)
    for taken in _taken(records):
        words.append(taken.word | (1 << UNCORRECTABLE_BIT if taken.parity_error else 0))
    return words


# stream items


@dataclass
class Word:
    channel: int
    word: int
    parity_error: bool = False


@dataclass
class Dropped:
    channel: int
    word: int
    counted: bool


@dataclass
class Fall:
    uncertain_event: int = 0
    uncertain_service: int = 0


@dataclass
class Write:
    address: int
    data: int
    uncertain: int = 0
    slverr: bool = None


@dataclass
class CreditError:
    channel: int


@dataclass
class EventRecord:
    compressed: bool
    header: int
    summary: int = None
    records: list = field(default_factory=list)
    header_parity: bool = False
    summary_parity: bool = False
    cut: bool = False
    words: list = field(default_factory=list)

    @property
    def announced(self):
        return summary_count(self.summary) if self.summary is not None else 0

    @property
    def expects_words(self):
        return self.summary is None or len(self.records) < self.announced


class Registers:
    def __init__(self):
        self.counters = dict.fromkeys(COUNTERS, 0)
        self.sticky = 0
        self.control = 1
        self.compressed = True
        self.started = True

    def count(self, name, amount=1):
        self.counters[name] = min(COUNTER_MAX, self.counters[name] + amount)

    @property
    def pending(self):
        return bool(self.control & 1) != self.compressed

    def status(self):
        value = STATUS_READY | self.sticky
        value |= STATUS_STARTED if self.started else 0
        value |= STATUS_COMPRESSED if self.compressed else 0
        value |= STATUS_PENDING if self.pending else 0
        return value

    def read(self, address):
        if address == ID_ADDRESS:
            return ID_VALUE, False
        if address == STATUS_ADDRESS:
            return self.status(), False
        if address == CONTROL_ADDRESS:
            return self.control, False
        if address in COUNTER_NAMES:
            return self.counters[COUNTER_NAMES[address]], False
        return None, True

    def write(self, address, data):
        if address == STATUS_ADDRESS:
            self.sticky &= ~(data & STATUS_STICKY)
            return False
        if address == CONTROL_ADDRESS:
            if data & ~1:
                return True
            self.control = data
            return False
        if address in COUNTER_NAMES:
            self.counters[COUNTER_NAMES[address]] = 0
            return False
        return True


class ClusterModel:
    def __init__(self):
        self.registers = Registers()
        self.event_words = []
        self.service_words = []
        self.events = []
        self.write_errors = []
        self.open = None

    def _format_error(self):
        self.registers.count("FORMAT_ERRORS")
        self.registers.sticky |= STATUS_FORMAT

    def _parity_error(self):
        self.registers.count("PARITY_ERRORS")
        self.registers.sticky |= STATUS_PARITY

    # event channel

    def _send(self, words):
        self.event_words += words
        self.registers.count("EVENTS", sum(word_type(word) == HEADER for word in words))
        self.registers.count("PAYLOAD_WORDS", sum(word_type(word) == RECORD for word in words))

    def _close(self, cut):
        event = self.open
        self.open = None
        event.cut = cut
        self.events.append(event)
        if not event.compressed:
            return
        encoded = encode_event(
            event.header, event.summary, event.records, cut, event.header_parity, event.summary_parity
        )
        self.registers.count("CLUSTERS", encoded.clusters)
        self.registers.count("RAW_FIELDS", encoded.raw_fields)
        self.registers.count("EMPTY_FIELDS", encoded.empty_fields)
        event.words = encoded.words
        self._send(event.words)

    def _pass(self, word):
        # bypassed words leave as they come
        self.open.words.append(word)
        self._send([word])

    def _event_word(self, word, parity_error):
        if parity_error:
            self._parity_error()
        kind = word_type(word)
        if kind == HEADER:
            if self.open is not None:
                self._format_error()
                self._close(cut=True)
            self.registers.compressed = bool(self.registers.control & 1)
            self.open = EventRecord(compressed=self.registers.compressed, header=word, header_parity=parity_error)
            if not self.open.compressed:
                self._pass(word)
        elif kind == SUMMARY:
            if self.open is None or self.open.summary is not None:
                self._format_error()
                return
            self.open.summary = word
            self.open.summary_parity = parity_error
            if not self.open.compressed:
                self._pass(word)
            if self.open.announced == 0:
                self._close(cut=False)
        elif kind == RECORD:
            if self.open is None or not self.open.expects_words or self.open.summary is None:
                self._format_error()
                return
            self.open.records.append(Taken(word, parity_error))
            self.registers.count("RECORDS_IN")
            if self.open.compressed and len(self.open.records) > CONTEXT_RECORDS:
                self.registers.count("OVERFLOW_RECORDS")
            if not self.open.compressed:
                self._pass(word | (1 << UNCORRECTABLE_BIT if parity_error else 0))
            if not self.open.expects_words:
                self._close(cut=False)
        else:
            self._format_error()

    # service channel

    def _service_word(self, word, parity_error):
        if parity_error:
            self._parity_error()
        elif word_type(word) != SERVICE:
            self._format_error()
        else:
            self.service_words.append(word)

    def feed(self, item):
        if isinstance(item, Word):
            if item.channel == EVENT_CHANNEL:
                self._event_word(item.word, item.parity_error)
            else:
                self._service_word(item.word, item.parity_error)
        elif isinstance(item, Dropped):
            if item.counted:
                self.registers.count("OVERFLOW_ERRORS")
                self.registers.sticky |= STATUS_OVERFLOW
        elif isinstance(item, Fall):
            if self.open is not None:
                self._close(cut=True)
        elif isinstance(item, Write):
            self.write_errors.append(self.registers.write(item.address, item.data))
        elif isinstance(item, CreditError):
            self.registers.count("CREDIT_ERRORS")
            self.registers.sticky |= STATUS_CREDIT
        else:
            raise TypeError(f"unknown stream item {item!r}")

    def flush_open(self):
        # an open event of more than 64 records has sent its context and the overflow fields taken so far
        event = self.open
        if event is None or not event.compressed or event.summary is None:
            return
        if event.announced <= CONTEXT_RECORDS or len(event.records) < CONTEXT_RECORDS:
            return
        encoded = encode_fields(event.header, event.records, len(event.records))
        parity = any(taken.parity_error for taken in event.records[:CONTEXT_RECORDS])
        error = event.header_parity or event.summary_parity or parity
        summary = event.summary & ~(1 << SUMMARY_ERROR_BIT) | 1 << COMPRESSED_BIT | int(error) << SUMMARY_ERROR_BIT
        length = sum(width for _, width in encoded.fields)
        self.registers.count("CLUSTERS", encoded.clusters)
        self.registers.count("RAW_FIELDS", encoded.raw_fields)
        self._send([event.header, summary] + pack_fields(encoded.fields)[: length // PAYLOAD_BITS])


@dataclass
class StreamResult:
    event_words: list
    service_words: list
    events: list
    registers: Registers
    write_errors: list
    open_event: EventRecord = None


def run_stream(items):
    model = ClusterModel()
    for item in items:
        model.feed(item)
    model.flush_open()
    return StreamResult(
        model.event_words, model.service_words, model.events, model.registers, model.write_errors, model.open
    )


# uncertain markers


def _uncertain(item):
    if isinstance(item, Fall):
        return bool(item.uncertain_event or item.uncertain_service)
    return isinstance(item, Write) and item.uncertain > 0


def _drop_before(tagged, index, channel, count):
    cursor = index - 1
    while count and cursor >= 0:
        position, item = tagged[cursor]
        if isinstance(item, Word) and item.channel == channel:
            tagged[cursor] = (position, Dropped(channel, item.word, counted=False))
            count -= 1
        cursor -= 1


def _resolve_tagged(items, choices):
    # every item keeps its position in items, and a moved write takes one just before its new neighbour
    tagged = list(enumerate(items))
    markers = [item for item in items if _uncertain(item)]
    for marker, choice in zip(markers, choices):
        index = next(number for number, (_, item) in enumerate(tagged) if item is marker)
        position = tagged[index][0]
        if isinstance(marker, Fall):
            _drop_before(tagged, index, EVENT_CHANNEL, choice[0])
            _drop_before(tagged, index, SERVICE_CHANNEL, choice[1])
            tagged[index] = (position, Fall())
            continue
        tagged.pop(index)
        count = choice[0]
        while count and index > 0:
            index -= 1
            item = tagged[index][1]
            if isinstance(item, Word) and item.channel == EVENT_CHANNEL:
                count -= 1
        if count == 0 and choice[0]:
            position = tagged[index][0] - 0.5
        tagged.insert(index, (position, Write(marker.address, marker.data, 0, marker.slverr)))
    return tagged


def _resolve(items, choices):
    return [item for _, item in _resolve_tagged(items, choices)]


def candidates(items, limit=4096):
    ranges = []
    for item in items:
        if not _uncertain(item):
            continue
        if isinstance(item, Fall):
            ranges.append(list(itertools.product(range(item.uncertain_event + 1), range(item.uncertain_service + 1))))
        else:
            ranges.append([(count,) for count in range(item.uncertain + 1)])
    total = 1
    for choice_range in ranges:
        total *= len(choice_range)
    if total > limit:
        raise ValueError(f"{total} readings of the uncertain markers, more than {limit}")
    for choices in itertools.product(*ranges):
        yield choices, _resolve(items, choices)


def _choice_range(item):
    if isinstance(item, Fall):
        return list(itertools.product(range(item.uncertain_event + 1), range(item.uncertain_service + 1)))
    return [(count,) for count in range(item.uncertain + 1)]


def _window_start(tagged, index):
    # a fall still open can drop words in the way, which moves the start further back
    item = tagged[index][1]
    if isinstance(item, Fall):
        counts = {EVENT_CHANNEL: item.uncertain_event, SERVICE_CHANNEL: item.uncertain_service}
    else:
        counts = {EVENT_CHANNEL: item.uncertain}
    start = tagged[index][0]
    for channel, count in counts.items():
        cursor = index
        while count and cursor > 0:
            cursor -= 1
            other = tagged[cursor][1]
            if isinstance(other, Fall):
                count += other.uncertain_event if channel == EVENT_CHANNEL else other.uncertain_service
            elif isinstance(other, Word) and other.channel == channel:
                count -= 1
        start = min(start, tagged[cursor][0])
    return start


def _agreement(result, observed):
    length = 0
    agree = True
    for expected, seen in zip((result.event_words, result.service_words), observed):
        common = min(len(expected), len(seen))
        same = next((position for position in range(common) if expected[position] != seen[position]), common)
        length += same
        agree = agree and same == common
    return agree, length


@dataclass
class Reading:
    choices: tuple
    items: list
    result: StreamResult
    status: str


# the search settles the markers in order and drops a branch as soon as its output disagrees with the
# observed one. A miss can walk the whole tree, so the search gives up after limit partial readings.
def find_reading(items, event_words, service_words, exact=True, limit=4000):
    observed = (event_words, service_words)
    markers = [item for item in items if _uncertain(item)]
    ranges = [_choice_range(item) for item in markers]
    best = (-1, ())
    stack = [()]
    nodes = 0
    status = "differs"
    while stack:
        choices = stack.pop()
        nodes += 1
        if nodes > limit:
            status = "limit"
            break
        depth = len(choices)
        tagged = _resolve_tagged(items, choices)

        # items before the cut are changed by no marker that is still open
        cut = len(items)
        for number, (_, item) in enumerate(tagged):
            if _uncertain(item):
                cut = min(cut, _window_start(tagged, number))
        resolved = [item for position, item in tagged if position < cut]
        result = run_stream(resolved)
        agree, length = _agreement(result, observed)
        if length > best[0]:
            best = (length, choices)
        if depth == len(markers):
            outputs = (result.event_words, result.service_words)
            prefix = all(expected[: len(seen)] == seen for expected, seen in zip(outputs, observed))
            if outputs == observed or (prefix and not exact):
                return Reading(choices, resolved, result, "match")
        elif agree:
            stack += [choices + (choice,) for choice in reversed(ranges[depth])]

    # the closest reading, completed with first choices, for the report
    choices = best[1] + tuple(choice_range[0] for choice_range in ranges[len(best[1]) :])
    resolved = _resolve(items, choices)
    return Reading(choices, resolved, run_stream(resolved), status)
