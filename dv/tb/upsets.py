def memory_handle(dut, memory, index):
    if memory.startswith("data"):
        return dut.g_bank[int(memory[4:])].u_bank.u_data_ram.memory[index]
    if memory.startswith("link"):
        return dut.g_bank[int(memory[4:])].u_bank.u_link_ram.memory[index]
    if memory.startswith("list"):
        return dut.u_index.g_list[int(memory[4:])].u_list_ram.memory[index]
    if memory == "count":
        return dut.u_index.u_count_ram.memory[index]
    if memory == "drop":
        return dut.u_index.u_drop_ram.memory[index]
    if memory == "event_buffer":
        return dut.u_matcher.u_event_ram.memory[index]
    if memory == "shared":
        return dut.u_admission.u_usage.u_shared.stored
    if memory == "shared_twin":
        return dut.u_admission.u_usage.u_shared_twin.stored
    if memory.startswith("usage_twin"):
        return dut.u_admission.u_usage.g_usage[int(memory[10:])].u_twin.stored
    if memory.startswith("usage"):
        return dut.u_admission.u_usage.g_usage[int(memory[5:])].u_usage.stored
    for register in FREE_LIST_REGISTERS:
        if memory.startswith(register):
            free_list = dut.g_bank[int(memory[len(register):])].u_bank.u_free_list
            return getattr(free_list, f"u_{register}").stored
    raise ValueError(memory)


FREE_LIST_REGISTERS = ("free_head", "free_tail", "free_count")
UPSET_DATA0 = 0
UPSET_LINK0 = 4
UPSET_INDEX = 8
UPSET_EVENT_BUFFER = 9
UPSET_COUNTERS = 11


def upset_source(memory):
    if memory.startswith("data"):
        return UPSET_DATA0 + int(memory[4:])
    if memory.startswith("link"):
        return UPSET_LINK0 + int(memory[4:])
    if memory.startswith("list") or memory in ("count", "drop"):
        return UPSET_INDEX
    if memory == "event_buffer":
        return UPSET_EVENT_BUFFER
    if memory.startswith(("shared", "usage") + FREE_LIST_REGISTERS):
        return UPSET_COUNTERS
    raise ValueError(memory)


def pointer_copy(dut, pointer, copy):
    unit = dut.u_timebase
    return getattr(unit, f"u_{pointer}").copy[copy]


def width(handle):
    return len(handle.value)


def flip(handle, bits):
    value = int(handle.value)
    for bit in bits:
        value ^= 1 << bit
    handle.value = value
    return value


class Upsets:
    def __init__(self, env):
        self.env = env
        self.deposits = []
        self.singles_made = 0

    def deposit(self, memory, index, bits):
        self.env.bench.actions.append(lambda: self._deposit(memory, index, tuple(bits)))

    def _deposit(self, memory, index, bits):
        env = self.env
        flip(memory_handle(env.dut, memory, index), bits)
        self.deposits.append((env.bench.cycle, memory, index, bits))
        env.upset(memory, index, bits, upset_source(memory))

    def single(self, memory, index, bit):
        # runs in a bench action, so that the check and the flip see the same word
        handle = memory_handle(self.env.dut, memory, index)
        if code_of(memory).decode(int(handle.value))[0] != CLEAN:
            return False
        self._deposit(memory, index, (bit,))
        return True

    def singles(self, words, rng):
        """Flips one random bit in every clean word of ``words``, (memory, index) pairs listed by the action.

        A word that still holds an error is skipped, so no word ever holds two flips.
        """
        def action():
            flipped = 0
            for memory, index in words():
                flipped += self.single(memory, index, rng.randrange(code_of(memory).width))
            self.singles_made += flipped

        self.env.bench.actions.append(action)

    def double_in_data(self, memory, index, low=0):
        # a wrong re-encode would also change the contents
        self.deposit(memory, index, (low, low + 1))

    def double_in_check(self, memory, index):
        # the data stays intact but the word is uncorrectable
        size = width(memory_handle(self.env.dut, memory, index))
        self.deposit(memory, index, (size - 1, size - 2))

    def flip_pointer(self, pointer, copy, bit):
        self.env.bench.actions.append(lambda: self._flip_pointer(pointer, copy, bit))

    def _flip_pointer(self, pointer, copy, bit):
        flip(pointer_copy(self.env.dut, pointer, copy), (bit,))
        self.deposits.append((self.env.bench.cycle, pointer, copy, (bit,)))
        self.env.upset("timebase", copy, (bit,), None)


# hsiao secded
CLEAN = 0
SINGLE = 1
DOUBLE = 2


def check_width(data_width):
    check = 2
    while (1 << (check - 1)) < data_width + check:
        check += 1
    return check


class Hsiao:
    # data columns take the odd weights from three up, lowest weight first and then by value
    def __init__(self, data_width):
        self.data_width = data_width
        self.check_width = check_width(data_width)
        self.width = data_width + self.check_width
        self.columns = []
        for weight in range(3, self.check_width + 1, 2):
            for pattern in range(1, 1 << self.check_width):
                if bin(pattern).count("1") == weight and len(self.columns) < data_width:
                    self.columns.append(pattern)
        if len(self.columns) != data_width:
            raise ValueError(f"no hsiao code for {data_width} data bits")
        self.bit_of_syndrome = {column: bit for bit, column in enumerate(self.columns)}
        for bit in range(self.check_width):
            self.bit_of_syndrome[1 << bit] = data_width + bit

        # xor of the columns for every byte value at every byte position
        self.tables = []
        for low in range(0, data_width, 8):
            table = []
            for value in range(256):
                check = 0
                for bit in range(8):
                    if value >> bit & 1 and low + bit < data_width:
                        check ^= self.columns[low + bit]
                table.append(check)
            self.tables.append(table)

    def check_bits(self, data):
        check = 0
        for table in self.tables:
            check ^= table[data & 0xFF]
            data >>= 8
        return check

    def encode(self, data):
        return self.check_bits(data) << self.data_width | data

    def data(self, word):
        return word & ((1 << self.data_width) - 1)

    def decode(self, word):
        """Returns (status, corrected data, bit in error or None)."""
        data = self.data(word)
        syndrome = self.check_bits(data) ^ (word >> self.data_width)
        if syndrome == 0:
            return CLEAN, data, None
        bit = self.bit_of_syndrome.get(syndrome)
        if bit is None:
            return DOUBLE, data, None
        if bit < self.data_width:
            data ^= 1 << bit
        return SINGLE, data, bit


# protected memories, with data width and depth
MEMORY_SHAPES = {"data": (40, 1024), "link": (14, 1024), "list": (30, 512), "count": (96, 512), "drop": (16, 512),
                 "shared": (13, 1), "shared_twin": (13, 1), "usage": (13, 1), "usage_twin": (13, 1),
                 "free_head": (10, 1), "free_tail": (10, 1), "free_count": (11, 1)}
NUM_BANKS = 4
LIST_FIELD_W = 10
LINK_COLUMN_W = 4
CODES = {}


def memory_kind(memory):
    return memory.rstrip("0123456789")


def code_of(memory):
    width = MEMORY_SHAPES[memory_kind(memory)][0]
    if width not in CODES:
        CODES[width] = Hsiao(width)
    return CODES[width]


def memory_depth(memory):
    return MEMORY_SHAPES[memory_kind(memory)][1]


def list_entries(dut, bank, slot):
    """Entries of the list of ``bank`` in index slot ``slot``, head first, followed through corrected links."""
    status, value, _ = code_of(f"list{bank}").decode(int(memory_handle(dut, f"list{bank}", slot).value))
    if status == DOUBLE:
        return []
    head = value >> 2 * LIST_FIELD_W
    count = value & ((1 << LIST_FIELD_W) - 1)
    entries = []
    entry = head
    for _ in range(count):
        entries.append(entry)
        status, link, _ = code_of(f"link{bank}").decode(int(memory_handle(dut, f"link{bank}", entry).value))
        if status == DOUBLE:
            break
        entry = link >> LINK_COLUMN_W
    return entries


def memory_names(kind):
    if kind in ("count", "drop"):
        return [kind]
    return [f"{kind}{bank}" for bank in range(NUM_BANKS)]


TIMEBASE_REGISTERS = {"phase": 3, "write_ptr": 9, "trigger_ptr": 9, "expiry_ptr": 9}


class Word:
    """One deposited word and the flips it still holds."""

    def __init__(self, memory, index, clean):
        self.memory = memory
        self.index = index
        self.clean = clean
        self.flips = []
        self.value = clean
        self.double = False


class Flip:
    def __init__(self, kind, memory, index, bit, cycle, source):
        self.kind = kind
        self.memory = memory
        self.index = index
        self.bit = bit
        self.cycle = cycle
        self.source = source
        self.coincidence = False
        self.end = None
        self.ending = None
        self.record = None
        self.word = None


class RandomFlips:
    """Single-bit flips at random times into the protected memories and the timebase copies."""

    def __init__(self, env, rng, weights, mean_gap=200, poll_interval=8):
        self.env = env
        self.bench = env.bench
        self.rng = rng
        self.kinds = list(weights)
        self.weights = [weights[kind] for kind in self.kinds]
        self.mean_gap = mean_gap
        self.poll_interval = poll_interval
        self.handles = {}
        self.live = {}
        self.flips = []
        self.coincidences = []
        self.expected_coincidences = 0.0
        self.skipped = 0
        self.enabled = False
        self.next_cycle = None
        self.next_poll = None
        self.bench.cycle_hooks.append(self._tick)

    def handle(self, memory, index):
        key = (memory, index)
        if key not in self.handles:
            self.handles[key] = memory_handle(self.env.dut, memory, index)
        return self.handles[key]

    def start(self):
        self.enabled = True
        self._plan()
        self.next_poll = self.bench.cycle + self.poll_interval

    def stop(self):
        self.enabled = False

    def _plan(self):
        # gaps uniform over 1..2*mean-1, so deposits fall on every phase of a crossing
        self.next_cycle = self.bench.cycle + self.rng.randrange(1, 2 * self.mean_gap)

    def _tick(self):
        bench = self.bench
        if bench.in_reset:
            return
        if self.next_poll is not None and bench.cycle >= self.next_poll:
            self.next_poll = bench.cycle + self.poll_interval
            self.poll()
        if self.enabled and bench.cycle + 1 >= self.next_cycle:
            self._plan()
            bench.actions.append(self._deposit)

    # word state
    def read(self, memory, index):
        return int(self.handle(memory, index).value)

    def poll(self):
        """Retires every flip whose word the design has rewritten since the deposit."""
        cycle = self.bench.cycle
        for key, word in list(self.live.items()):
            value = self.read(*key)
            if value == word.value:
                continue
            ending = "restored" if value == word.clean else "rewritten"
            for flip in word.flips:
                flip.end = cycle
                flip.ending = ending
            del self.live[key]

    def outstanding(self, memory=None):
        return [word for word in self.live.values() if memory is None or word.memory == memory]

    # deposits
    def _deposit(self):
        kind = self.rng.choices(self.kinds, self.weights)[0]
        if kind == "timebase":
            self._flip_copy()
            return
        memory = self.rng.choice(memory_names(kind))
        depth = memory_depth(memory)
        code = code_of(memory)

        # chance that this deposit meets a word that still holds a flip
        self.poll()
        self.expected_coincidences += sum(1 for word in self.live.values()
                                          if word.memory == memory and not word.double) / depth

        for _ in range(8):
            index = self.rng.randrange(depth)
            value = self.read(memory, index)
            status, _, bad_bit = code.decode(value)
            known = self.live.get((memory, index))
            if status == DOUBLE or known is not None and known.double:
                self.skipped += 1
                continue
            if status == SINGLE and known is None:
                self.bench.fail(f"{memory}[{index}] = {value:#x} holds a single error that no deposit made")
            if status == CLEAN and known is not None:
                self.bench.fail(f"{memory}[{index}] decodes clean but still holds the flip of cycle "
                                f"{known.flips[0].cycle}")
            break
        else:
            return

        bit = self.rng.randrange(code.width)
        while bit == bad_bit:
            bit = self.rng.randrange(code.width)
        deposit = Flip(kind, memory, index, bit, self.bench.cycle, upset_source(memory))
        if kind == "data":
            deposit.record = code.decode(value)[1]
        if known is None:
            known = Word(memory, index, value)
            self.live[(memory, index)] = known
        else:
            deposit.coincidence = True
            known.double = True
            self.coincidences.append(deposit)
        deposit.word = known
        known.flips.append(deposit)
        known.value = value ^ (1 << bit)
        self.handle(memory, index).value = known.value
        self.flips.append(deposit)

        # the model hears of a coincidence as the double error it makes
        bits = tuple(sorted(item.bit for item in known.flips))
        self.env.upset(memory, index, bits, deposit.source)

    def _flip_copy(self):
        register = self.rng.choice(list(TIMEBASE_REGISTERS))
        copy = self.rng.randrange(3)
        bit = self.rng.randrange(TIMEBASE_REGISTERS[register])
        handle = pointer_copy(self.env.dut, register, copy)
        flip(handle, (bit,))
        record = Flip("timebase", register, copy, bit, self.bench.cycle, None)
        record.end = self.bench.cycle + 1
        record.ending = "voted"
        self.flips.append(record)
        self.env.upset("timebase", copy, (bit,), None)

    # end of run
    def scan(self, kinds):
        """Decodes every word of the memories of ``kinds`` and compares the errors with the live deposits."""
        self.poll()
        problems = []
        found = {SINGLE: 0, DOUBLE: 0}
        for kind in kinds:
            for memory in memory_names(kind):
                code = code_of(memory)
                for index in range(memory_depth(memory)):
                    value = self.read(memory, index)
                    status, _, bit = code.decode(value)
                    if status != CLEAN:
                        found[status] += 1
                    known = self.live.get((memory, index))
                    if known is None:
                        if status != CLEAN:
                            problems.append(f"{memory}[{index}] = {value:#x} holds an error that no live deposit made")
                    elif known.double and status != DOUBLE:
                        problems.append(f"{memory}[{index}] = {value:#x} should hold a double error")
                    elif not known.double and (status != SINGLE or bit != known.flips[0].bit):
                        problems.append(f"{memory}[{index}] = {value:#x} should hold the flip of bit "
                                        f"{known.flips[0].bit}")
        return found, problems

    def by_kind(self):
        counts = {}
        for item in self.flips:
            counts[item.kind] = counts.get(item.kind, 0) + 1
        return counts
