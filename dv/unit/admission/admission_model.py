NUM_COLUMNS = 16
NUM_BANKS = 4
NUM_SLOTS = 512
BANK_DEPTH = 1024
RESERVE = 64
POOL = NUM_BANKS * BANK_DEPTH - NUM_COLUMNS * RESERVE
SLOT_COUNT_CAP = 63
QUOTA_RESET = NUM_BANKS * BANK_DEPTH
THRESHOLD_UNITY = 4

ENTRY_W = 10
COLUMN_W = 4
RECORD_W = 40
CROSSING_W = 9
LIST_COUNT_W = 10
LIST_W = 2 * ENTRY_W + LIST_COUNT_W
SLOT_COUNT_W = 6

# slot_t bit positions
DROP_LSB = 0
COUNT_LSB = NUM_COLUMNS
LIST_LSB = COUNT_LSB + NUM_COLUMNS * SLOT_COUNT_W
SLOT_W = LIST_LSB + NUM_BANKS * LIST_W

# slot_select_t bit positions
SELECT_DROP = 1 << 0
SELECT_COUNT = 1 << 1
SELECT_ALL = (1 << (NUM_BANKS + 2)) - 1


def select_list(bank):
    return 1 << (2 + bank)


ADMITTED = "admitted"
REFUSED = "refused"
LATE = "late"


def offset(crossing, expiry):
    return (crossing - expiry) % NUM_SLOTS


def is_open(stamp, write, trigger, expiry):
    return offset(trigger, expiry) < offset(stamp, expiry) <= offset(write, expiry)


def threshold_allows(held, free_shared, threshold):
    if free_shared <= 0:
        return False
    if threshold >= THRESHOLD_UNITY:
        return held < (free_shared << (threshold - THRESHOLD_UNITY))
    return (held << (THRESHOLD_UNITY - threshold)) < free_shared


def pack_link(next_entry, column):
    return (next_entry << COLUMN_W) | column


def unpack_link(value):
    return value >> COLUMN_W, value & ((1 << COLUMN_W) - 1)


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def unpack_slot(value):
    lists = []
    for bank in range(NUM_BANKS):
        word = field(value, LIST_LSB + bank * LIST_W, LIST_W)
        head = word >> (ENTRY_W + LIST_COUNT_W)
        lists.append((head, field(word, LIST_COUNT_W, ENTRY_W), field(word, 0, LIST_COUNT_W)))
    counts = [field(value, COUNT_LSB + column * SLOT_COUNT_W, SLOT_COUNT_W) for column in range(NUM_COLUMNS)]
    return lists, counts, field(value, DROP_LSB, NUM_COLUMNS)


class Slot:
    def __init__(self):
        # per bank: (entry, record, column), head first
        self.lists = [[] for _ in range(NUM_BANKS)]
        self.counts = [0] * NUM_COLUMNS
        self.drop_mask = 0
        self.tails = [None] * NUM_BANKS

    def list_word(self, bank):
        members = self.lists[bank]
        if not members:
            return None
        return members[0][0], self.tails[bank], len(members)

    def append(self, bank, entry, record, column):
        if not self.lists[bank]:
            self.tails[bank] = entry
        self.lists[bank].insert(0, (entry, record, column))


class Decision:
    def __init__(self, outcome, column, record, stamp, reason=""):
        self.outcome = outcome
        self.column = column
        self.record = record
        self.stamp = stamp
        self.reason = reason
        self.counts = None
        self.drop_mask = None


class AdmissionModel:
    def __init__(self):
        self.usage = [0] * NUM_COLUMNS
        self.quota = [QUOTA_RESET] * NUM_COLUMNS
        self.threshold = THRESHOLD_UNITY
        self.slots = {}
        self.refused = [0] * NUM_COLUMNS
        self.late = [0] * NUM_COLUMNS
        self.admitted = [0] * NUM_COLUMNS
        self.bad_count_words = set()
        self.bad_drop_words = set()
        self.bad_list_slots = set()

    def slot(self, crossing):
        return self.slots.setdefault(crossing, Slot())

    def shared(self):
        return sum(max(0, usage - RESERVE) for usage in self.usage)

    def pool_refuses(self, column, banks_out, usage=None):
        usage = usage or self.usage
        capacity = max(0, POOL - BANK_DEPTH * banks_out)
        shared = sum(max(0, value - RESERVE) for value in usage)
        held = usage[column] - RESERVE
        return not (shared < capacity and threshold_allows(held, capacity - shared, self.threshold))

    def count_refusal(self, column, usage, banks_out, shared_trusted):
        # the reason the counts refuse the column whatever its slot and entry, or ""
        # a trust of None is not known up to the decision, so the pool gives no reason
        if usage[column] >= self.quota[column]:
            return "quota"
        if usage[column] < RESERVE:
            return ""
        if banks_out * BANK_DEPTH >= POOL:
            return "pool or threshold"
        if shared_trusted is None:
            return ""
        if not shared_trusted:
            return "shared count not trusted"
        if self.pool_refuses(column, banks_out, usage):
            return "pool or threshold"
        return ""

    def decide(self, column, record, pointers, banks_out, any_free, shared_trusted=True):
        write, trigger, expiry = pointers
        stamp = record & ((1 << CROSSING_W) - 1)
        if not is_open(stamp, write, trigger, expiry):
            self.late[column] += 1
            return Decision(LATE, column, record, stamp)

        slot = self.slot(stamp)
        reason = ""
        if stamp in self.bad_count_words:
            reason = "column-count codeword uncorrectable"
        elif stamp in self.bad_list_slots:
            reason = "list codeword uncorrectable"
        elif slot.counts[column] >= SLOT_COUNT_CAP:
            reason = "slot count cap"
        elif counted := self.count_refusal(column, self.usage, banks_out, shared_trusted):
            reason = counted
        elif not any_free:
            reason = "no free entry"

        decision = Decision(REFUSED if reason else ADMITTED, column, record, stamp, reason)
        if reason:
            self.refused[column] += 1
            if stamp not in self.bad_drop_words:
                slot.drop_mask |= 1 << column
        else:
            self.admitted[column] += 1
            self.usage[column] += 1
            slot.counts[column] += 1
        decision.counts = list(slot.counts)
        decision.drop_mask = slot.drop_mask
        return decision

    def give_back(self, column, amount):
        if amount > self.usage[column]:
            raise AssertionError(f"test returns {amount} of column {column} with usage {self.usage[column]}")
        self.usage[column] -= amount

    def release(self, crossing):
        return self.slots.pop(crossing, Slot())
