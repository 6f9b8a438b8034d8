import random

BANKS = 4
DEPTH = 1024
SLOTS = 512
PHASES = 8
SETTLE_PHASE = 5
ENTRY_W = 10
LIST_W = 30
COLUMNS = 16
COUNT_W = 6
DROP_W = 16
COUNTS_W = COLUMNS * COUNT_W
SLOT_W = BANKS * LIST_W + COUNTS_W + DROP_W

def list_select(bank):
    # slot_select_t holds the drop mask and column counts below the four lists
    return 1 << (2 + bank)


EVERY_CODEWORD = (1 << (2 + BANKS)) - 1


def random_slot(rng):
    # lists with zero counts and empty column counts keep the accounting audit quiet
    lists = 0
    for bank in range(BANKS):
        head, tail = rng.getrandbits(ENTRY_W), rng.getrandbits(ENTRY_W)
        lists |= ((head << (2 * ENTRY_W)) | (tail << ENTRY_W)) << (bank * LIST_W)
    return (lists << (COUNTS_W + DROP_W)) | rng.getrandbits(DROP_W)


def offset(crossing, expiry):
    return (crossing - expiry) % SLOTS


class Timebase:
    def __init__(self, latency, steady=False):
        self.latency = latency
        self.steady = steady
        self.phase = 0
        self.write = 0
        self.trigger = SLOTS - 1
        self.expiry = SLOTS - 1
        self.hold_expiry = False

        # steady starts as if the block had run for a while, so that latency + 1 slots hold a crossing
        if steady:
            self.write = latency
            self.trigger = 0
            self.expiry = 0

    def advance(self):
        self.phase = (self.phase + 1) % PHASES
        if self.phase == 0:
            distance = offset(self.write, self.trigger)
            self.write = (self.write + 1) % SLOTS
            if distance >= self.latency:
                self.trigger = (self.trigger + 1) % SLOTS
        # release catches up at two crossings per crossing after a hold
        if self.phase in (1, SETTLE_PHASE) and not self.hold_expiry and self.expiry != self.trigger:
            self.expiry = (self.expiry + 1) % SLOTS

    def holds(self, slot):
        # a slot holds a crossing from its opening until its release
        return offset(slot, self.expiry) <= offset(self.write, self.expiry)

    def passed(self, noted, expiry_then):
        # the noted crossing is released once the expiry pointer has moved beyond it
        return offset(self.expiry, expiry_then) > offset(noted, expiry_then)


class Walker:
    def __init__(self, name, size):
        self.name = name
        self.size = size
        self.next = 0
        self.passes = 0
        self.steps = []

    def step(self, cycle, address):
        if address != self.next:
            raise AssertionError(f"{self.name}: stepped to {address} in cycle {cycle}, expected {self.next}")
        self.steps.append(cycle)
        self.next = (address + 1) % self.size
        if self.next == 0:
            self.passes += 1


class ScrubError(AssertionError):
    pass


def seeded(seed):
    return random.Random(seed)
