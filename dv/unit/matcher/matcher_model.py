NUM_COLUMNS = 16
NUM_BANKS = 4
NUM_SLOTS = 512
BANK_DEPTH = 1024
TRIGGER_DEPTH = 32
EVENT_BUFFER_DEPTH = 256
SLOT_DEADLINE = NUM_SLOTS - 4
HEADER_LIMIT = 48
ALL_COLUMNS = (1 << NUM_COLUMNS) - 1

ENTRY_W = 10
COLUMN_W = 4
RECORD_W = 40
CROSSING_W = 9
LIST_COUNT_W = 10
LIST_W = 2 * ENTRY_W + LIST_COUNT_W
SLOT_COUNT_W = 6
TAG_W = 8
EVENT_COUNT_W = 9

WORD_RECORD = 0
WORD_HEADER = 1
WORD_SUMMARY = 2

COUNT_LSB = NUM_COLUMNS
LIST_LSB = COUNT_LSB + NUM_COLUMNS * SLOT_COUNT_W


RUN_CAPS = (256, 128, 64, 32, 16, 8)


def run_caps(triggers):
    """Cap of every covered crossing, given by the first trigger that covers it."""
    caps = {}
    for trigger in triggers:
        window = range(trigger.crossing, trigger.crossing + trigger.window)
        new = [absolute for absolute in window if absolute not in caps]
        if not new:
            continue
        shared = sum(caps[absolute] for absolute in window if absolute in caps)
        fitting = [
            cap
            for cap in RUN_CAPS
            if cap * trigger.window <= EVENT_BUFFER_DEPTH and shared + cap * len(new) <= EVENT_BUFFER_DEPTH
        ]
        if not fitting:
            raise AssertionError(f"no run cap lets the event of tag {trigger.tag} fit the event buffer")
        for absolute in new:
            caps[absolute] = fitting[0]
    return caps


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def word_type(word):
    return word >> 62


def parse_header(word):
    return {"tag": field(word, 54, TAG_W), "crossing": field(word, 45, CROSSING_W), "window": field(word, 43, 2) + 1}


def parse_summary(word):
    return {
        "tag": field(word, 54, TAG_W),
        "uncorrectable": field(word, 53, 1),
        "trigger_lost": field(word, 52, 1),
        "crossing_lost": field(word, 51, 1),
        "record_count": field(word, NUM_COLUMNS, EVENT_COUNT_W),
        "truncated": field(word, 0, NUM_COLUMNS),
    }


def parse_record(word):
    return {
        "uncorrectable": field(word, 61, 1),
        "column": field(word, 57, COLUMN_W),
        "record": field(word, 0, RECORD_W),
    }


def pack_link(next_entry, column):
    return (next_entry << COLUMN_W) | column


class Record:
    def __init__(self, bank, entry, value, column, data_error=False, link_error=False):
        self.bank = bank
        self.entry = entry
        self.value = value
        self.column = column
        self.data_error = data_error
        self.link_error = link_error


class Crossing:
    """One crossing as the index and the banks hold it."""

    def __init__(self, absolute, records, drop_mask=0):
        self.absolute = absolute
        self.slot = absolute % NUM_SLOTS
        self.records = records
        self.drop_mask = drop_mask
        self.walks = [[record for record in records if record.bank == bank] for bank in range(NUM_BANKS)]
        self.by_value = {record.value: record for record in records}
        self.released = False
        self.held = False
        self.index_reads = 0
        self.bad_lists = set()
        self.bad_heads = {}

    def slot_word(self):
        value = self.drop_mask
        counts = [0] * NUM_COLUMNS
        for record in self.records:
            counts[record.column] += 1
        for column, count in enumerate(counts):
            value |= min(count, 63) << (COUNT_LSB + column * SLOT_COUNT_W)
        for bank, walk in enumerate(self.walks):
            if bank in self.bad_lists:
                # what an uncorrectable list word decodes to, pointing at no live record
                head = self.bad_heads[bank]
                word = (((head << ENTRY_W) | head) << LIST_COUNT_W) | (len(walk) + 3)
                value |= word << (LIST_LSB + bank * LIST_W)
            elif walk:
                word = (((walk[0].entry << ENTRY_W) | walk[-1].entry) << LIST_COUNT_W) | len(walk)
                value |= word << (LIST_LSB + bank * LIST_W)
        return value

    def held_fields(self):
        # lists and column counts that the return of a held crossing carries
        word = self.slot_word()
        lists = [field(word, LIST_LSB + bank * LIST_W, LIST_W) for bank in range(NUM_BANKS)]
        return lists, field(word, COUNT_LSB, NUM_COLUMNS * SLOT_COUNT_W)

    def uncorrectable_word(self):
        return sum(1 << (2 + bank) for bank in self.bad_lists)

    def links(self):
        # each walk goes head to tail, the tail link points anywhere
        words = {}
        for bank, walk in enumerate(self.walks):
            for position, record in enumerate(walk):
                following = walk[position + 1].entry if position + 1 < len(walk) else record.entry ^ 0x2A5
                words[bank, record.entry] = (record, pack_link(following, record.column))
        return words


class Trigger:
    def __init__(self, tag, crossing, window, cycle):
        self.tag = tag
        self.crossing = crossing
        self.window = window
        self.cycle = cycle
        self.words = []
        self.header_cycle = None
        self.summary_cycle = None


def in_order(part, whole):
    position = 0
    for item in part:
        while position < len(whole) and whole[position] is not item:
            position += 1
        if position == len(whole):
            return False
        position += 1
    return True


class EventChecker:
    """Checks received events against the triggers and the crossings."""

    def __init__(self, crossings, triggers):
        self.crossings = crossings
        self.triggers = triggers
        self.copies = {}
        self.caps = run_caps(triggers)

    def check_event(self, trigger):
        words = trigger.words
        where = f"event with tag {trigger.tag} for crossing {trigger.crossing % NUM_SLOTS} window {trigger.window}"
        if len(words) < 2 or word_type(words[0]) != WORD_HEADER or word_type(words[1]) != WORD_SUMMARY:
            raise AssertionError(f"{where}: does not start with header and summary")
        header = parse_header(words[0])
        expected = {"tag": trigger.tag, "crossing": trigger.crossing % NUM_SLOTS, "window": trigger.window}
        if header != expected:
            raise AssertionError(f"{where}: header {header}, expected {expected}")
        summary = parse_summary(words[1])
        records = [parse_record(word) for word in words[2:]]
        if summary["tag"] != trigger.tag:
            raise AssertionError(f"{where}: summary tag {summary['tag']}")
        if any(word_type(word) != WORD_RECORD for word in words[2:]):
            raise AssertionError(f"{where}: a word after the summary is not a record word")
        if summary["record_count"] != len(records):
            raise AssertionError(f"{where}: record count {summary['record_count']} with {len(records)} record words")

        truncated = 0
        uncorrectable = 0
        position = 0
        for absolute in range(trigger.crossing, trigger.crossing + trigger.window):
            crossing = self.crossings[absolute]
            truncated |= crossing.drop_mask
            kept = []
            while position < len(records) and records[position]["record"] in crossing.by_value:
                kept.append(records[position])
                position += 1
            walked = [[] for _ in range(NUM_BANKS)]
            for word in kept:
                record = crossing.by_value[word["record"]]
                if word["column"] != record.column or word["uncorrectable"] != int(record.data_error):
                    raise AssertionError(f"{where}: record {word} of crossing {crossing.slot} altered")
                walked[record.bank].append(record)
                uncorrectable |= int(record.data_error)
            for bank in range(NUM_BANKS):
                if not in_order(walked[bank], crossing.walks[bank]):
                    raise AssertionError(f"{where}: bank {bank} records of crossing {crossing.slot} out of list order")

            values = [word["record"] for word in kept]
            if absolute in self.copies and self.copies[absolute] != values:
                raise AssertionError(f"{where}: crossing {crossing.slot} delivered differently to two events")
            self.copies[absolute] = values

            missing = [record for record in crossing.records if record.value not in values]
            if crossing.bad_lists:
                uncorrectable = 1
                for bank in crossing.bad_lists:
                    if walked[bank]:
                        raise AssertionError(f"{where}: records sent from the uncorrectable list of bank {bank}")
                for bank, walk in enumerate(crossing.walks):
                    if bank not in crossing.bad_lists and len(walked[bank]) != len(walk):
                        raise AssertionError(f"{where}: bank {bank} of crossing {crossing.slot} not copied completely")
            elif any(record.link_error for record in crossing.records):
                # a bank walk stops at an uncorrectable link word, with or without that record
                uncorrectable = 1
                for bank, walk in enumerate(crossing.walks):
                    broken = [position for position, record in enumerate(walk) if record.link_error]
                    allowed = {broken[0], broken[0] + 1} if broken else {len(walk)}
                    if len(walked[bank]) not in allowed:
                        raise AssertionError(
                            f"{where}: bank {bank} of crossing {crossing.slot} gave {len(walked[bank])} records, "
                            f"expected one of {sorted(allowed)}"
                        )
            else:
                expected = min(len(crossing.records), self.caps[absolute])
                if len(kept) != expected:
                    raise AssertionError(
                        f"{where}: crossing {crossing.slot} gave {len(kept)} of {len(crossing.records)} records, "
                        f"expected {expected} under a cap of {self.caps[absolute]}"
                    )
            for record in missing:
                truncated |= 1 << record.column
        if position != len(records):
            raise AssertionError(f"{where}: record {records[position]} is outside the window or out of crossing order")

        got = (summary["truncated"], summary["uncorrectable"], summary["crossing_lost"])
        want = (truncated, uncorrectable, 0)
        if got != want:
            raise AssertionError(f"{where}: truncated/uncorrectable/crossing lost {got}, expected {want}")

    def cap_drops(self):
        drops = 0
        for absolute, values in self.copies.items():
            crossing = self.crossings[absolute]
            if crossing.bad_lists or any(record.link_error for record in crossing.records):
                continue
            drops += len(crossing.records) - len(values)
        return drops


def check_lost_flags(triggers, losses):
    """Every loss is flagged by a later summary, and no summary is flagged without one."""
    flagged = [trigger for trigger in triggers if trigger.words and parse_summary(trigger.words[1])["trigger_lost"]]
    for cycle in losses:
        later = [trigger for trigger in triggers if trigger.summary_cycle is not None and trigger.summary_cycle > cycle]
        if later and not any(trigger in flagged for trigger in later):
            raise AssertionError(f"trigger lost in cycle {cycle} flagged by no later summary")
    for index, trigger in enumerate(flagged):
        position = triggers.index(trigger)
        since = triggers[position - 1].cycle if position else -1
        if not any(since < cycle < trigger.summary_cycle for cycle in losses):
            raise AssertionError(f"summary of tag {trigger.tag} flags a lost trigger that did not happen")
