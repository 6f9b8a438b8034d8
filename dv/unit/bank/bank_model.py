from collections import deque

BANK_DEPTH = 1024
ENTRY_W = 10
COLUMN_W = 4
RECORD_W = 40
LIST_COUNT_W = 10


def pack_link(next_entry, column):
    return (next_entry << COLUMN_W) | column


def unpack_link(value):
    return value >> COLUMN_W, value & ((1 << COLUMN_W) - 1)


def pack_list(head, tail, count):
    return (((head << ENTRY_W) | tail) << LIST_COUNT_W) | count


class BankModelError(AssertionError):
    pass


class FreeListModel:
    """Ownership of every entry of one bank.

    The free list is a queue: the relink sweep leaves 0..1023 in order, pops
    take the head and a splice puts a whole list behind the tail, so the
    entry offered to the next append is always the oldest free one.
    """

    def __init__(self):
        self.free = deque(range(BANK_DEPTH))
        self.lists = {}
        self.owner = {}
        self.contents = {}

    def owned(self):
        return len(self.owner)

    def head(self, name):
        entries = self.lists.get(name)
        return entries[0] if entries else None

    def append(self, name, entry, record, link):
        if not self.free:
            raise BankModelError(f"entry {entry} handed out while the model has no free entry")
        if entry in self.owner:
            raise BankModelError(f"entry {entry} handed out twice, it is in list {self.owner[entry]}")
        if entry != self.free[0]:
            raise BankModelError(f"entry {entry} handed out, the oldest free entry is {self.free[0]}")
        self.free.popleft()
        self.lists.setdefault(name, []).insert(0, entry)
        self.owner[entry] = name
        self.contents[entry] = (record, link)

    def list_word(self, name):
        entries = self.lists[name]
        return pack_list(entries[0], entries[-1], len(entries))

    def splice(self, name):
        entries = self.lists.pop(name)
        for entry in entries:
            del self.owner[entry]
            self.free.append(entry)
        return entries

    def drop(self, name):
        # a quarantined bank discards splices, so the entries leave the model
        entries = self.lists.pop(name)
        for entry in entries:
            del self.owner[entry]
        return entries

    def check_complete(self):
        if len(self.owner) + len(self.free) != BANK_DEPTH:
            raise BankModelError(
                f"{len(self.owner)} owned and {len(self.free)} free entries do not add up to {BANK_DEPTH}"
            )
        everything = sorted(list(self.owner) + list(self.free))
        if everything != list(range(BANK_DEPTH)):
            raise BankModelError("an entry is missing or appears twice")


DATA_CODE_W = RECORD_W
LINK_CODE_W = ENTRY_W + COLUMN_W


def check_width(width):
    check = 2
    while (1 << (check - 1)) < width + check:
        check += 1
    return check


def hsiao_columns(width):
    # odd weights from three up, lowest weight first and then by value
    check = check_width(width)
    columns = []
    for weight in range(3, check + 1, 2):
        for pattern in range(1, 1 << check):
            if bin(pattern).count("1") == weight and len(columns) < width:
                columns.append(pattern)
    return columns


def check_bits(data, width):
    check = 0
    for index, column in enumerate(hsiao_columns(width)):
        if (data >> index) & 1:
            check ^= column
    return check


def encode(data, width):
    return (check_bits(data, width) << width) | data


def classify(codeword, width):
    """Return (kind, corrected data) with kind "clean", "single" or "double"."""
    data = codeword & ((1 << width) - 1)
    syndrome = check_bits(data, width) ^ (codeword >> width)
    if not syndrome:
        return "clean", data
    if bin(syndrome).count("1") % 2 == 0:
        return "double", data
    columns = hsiao_columns(width)
    if syndrome in columns:
        return "single", data ^ (1 << columns.index(syndrome))
    if bin(syndrome).count("1") == 1:
        return "single", data
    # odd weight that names no column is a multiple error
    return "double", data
