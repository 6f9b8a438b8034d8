import os
import random
import re
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time
from cocotb_tools.runner import get_results, get_runner

REPOSITORY = Path(__file__).resolve().parents[3]
CLOCK_NS = 4
SEED = 20261
WIDTHS = (40, 14, 96)
CLEAN_WORDS = 256
SINGLE_WORDS = 8
DOUBLE_ERRORS = 300
SECDED_CYCLES = 4 * (CLEAN_WORDS + 2 + SINGLE_WORDS * 104 + DOUBLE_ERRORS) + 100
COUNTER_CYCLES = 2000
BLOCK_CYCLES = 3000
CODED_W = 24
CODED_RESET = 0x400
CROSSING_SLOTS = 512
TILE_CYCLES = 6000
MEETING_ADDRESS = 5
COMMON_TESTS = [
    "secded_codes",
    "tmr_upset_repaired",
    "coded_register_scrubs",
    "fifo_order",
    "arbiter_round_robin",
    "ram_wrappers",
]
BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal"]


def check_width(data_width):
    check = 2
    while (1 << (check - 1)) < data_width + check:
        check += 1
    return check


def hsiao_columns(data_width):
    # odd weights of three and up, lowest weight first, then by value
    check = check_width(data_width)
    columns = []
    for weight in range(3, check + 1, 2):
        for pattern in range(1, 1 << check):
            if bin(pattern).count("1") == weight and len(columns) < data_width:
                columns.append(pattern)
    assert len(columns) == data_width
    return columns


def model_encode(data, data_width):
    check = 0
    for index, column in enumerate(hsiao_columns(data_width)):
        if (data >> index) & 1:
            check ^= column
    return (check << data_width) | data


def ports(dut, width):
    return (
        getattr(dut, f"data_{width}"),
        getattr(dut, f"flip_{width}"),
        getattr(dut, f"codeword_{width}"),
        getattr(dut, f"decoded_{width}"),
        getattr(dut, f"corrected_{width}"),
        getattr(dut, f"uncorrectable_{width}"),
    )


async def start(dut):
    dut.rst_n.value = 0
    Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
    dut.counter_enable.value = 0
    for name in ("coded_load", "coded_next", "fifo_push", "fifo_push_data", "fifo_pop",
                 "arbiter_request", "arbiter_advance", "ram_enable", "ram_write", "ram_address",
                 "ram_write_data", "regfile_read_enable", "regfile_read_address",
                 "regfile_write_enable", "regfile_write_address", "regfile_write_data"):
        getattr(dut, name).value = 0
    for width in WIDTHS:
        data, flip, *_ = ports(dut, width)
        data.value = 0
        flip.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1


async def apply(dut, width, data_value, flip_value):
    data, flip, codeword, decoded, corrected, uncorrectable = ports(dut, width)
    await RisingEdge(dut.clk)
    data.value = data_value
    flip.value = flip_value
    await ReadOnly()
    return (
        int(codeword.value),
        int(decoded.value),
        int(corrected.value),
        int(uncorrectable.value),
    )


@cocotb.test(timeout_time=SECDED_CYCLES * len(WIDTHS) * CLOCK_NS, timeout_unit="ns")
async def secded_codes(dut):
    await start(dut)
    rng = random.Random(SEED)

    for width in WIDTHS:
        code_width = width + check_width(width)
        mask = (1 << width) - 1

        # clean words
        words = [0, mask] + [rng.getrandbits(width) for _ in range(CLEAN_WORDS)]
        for word in words:
            codeword, decoded, corrected, uncorrectable = await apply(dut, width, word, 0)
            assert codeword == model_encode(word, width), f"width {width} data {word:#x}"
            assert decoded == word, f"width {width} clean {word:#x} read {decoded:#x}"
            assert (corrected, uncorrectable) == (0, 0), f"width {width} clean {word:#x} flagged"

        # every single-bit error
        for _ in range(SINGLE_WORDS):
            word = rng.getrandbits(width)
            for position in range(code_width):
                _, decoded, corrected, uncorrectable = await apply(dut, width, word, 1 << position)
                assert decoded == word, f"width {width} bit {position} data {word:#x} read {decoded:#x}"
                assert corrected == 1, f"width {width} bit {position} not flagged corrected"
                assert uncorrectable == 0, f"width {width} bit {position} flagged uncorrectable"

        # random double errors
        for _ in range(DOUBLE_ERRORS):
            word = rng.getrandbits(width)
            first, second = rng.sample(range(code_width), 2)
            flip = (1 << first) | (1 << second)
            _, decoded, corrected, uncorrectable = await apply(dut, width, word, flip)
            assert uncorrectable == 1, f"width {width} bits {first},{second} not flagged"
            assert corrected == 0, f"width {width} bits {first},{second} flagged corrected"
            raw = word ^ (flip & mask)
            assert decoded == raw, f"width {width} bits {first},{second} data changed"


@cocotb.test(timeout_time=COUNTER_CYCLES * CLOCK_NS, timeout_unit="ns")
async def tmr_upset_repaired(dut):
    await start(dut)
    rng = random.Random(SEED + 1)
    copies = [dut.u_counter.copy[index] for index in range(3)]

    await ReadOnly()
    assert int(dut.counter_value.value) == CROSSING_SLOTS - 1
    await RisingEdge(dut.clk)
    dut.counter_enable.value = 1
    expected = CROSSING_SLOTS - 1
    upsets = 0

    for cycle in range(COUNTER_CYCLES - 100):
        await RisingEdge(dut.clk)
        expected = (expected + 1) % CROSSING_SLOTS
        upset = cycle % 7 == 3
        if upset:
            victim = rng.randrange(3)
            flip = 1 << rng.randrange(9)
            copies[victim].value = expected ^ flip
            upsets += 1
        await ReadOnly()
        assert int(dut.counter_value.value) == expected, f"cycle {cycle} voted value wrong"
        assert int(dut.single_value.value) == expected, f"cycle {cycle} single copy wrong"
        assert int(dut.single_disagree.value) == 0, f"cycle {cycle} single copy disagrees"
        assert int(dut.counter_disagree.value) == int(upset), f"cycle {cycle} disagree"
        if not upset:
            for index, copy in enumerate(copies):
                assert int(copy.value) == expected, f"cycle {cycle} copy {index} not repaired"

    assert upsets > 200


@cocotb.test(timeout_time=BLOCK_CYCLES * CLOCK_NS, timeout_unit="ns")
async def coded_register_scrubs(dut):
    await start(dut)
    rng = random.Random(SEED + 2)
    code_width = CODED_W + check_width(CODED_W)
    await ReadOnly()
    assert int(dut.coded_value.value) == CODED_RESET
    expected = CODED_RESET
    upset = None

    for cycle in range(BLOCK_CYCLES - 100):
        await RisingEdge(dut.clk)
        choice = rng.random()
        load = choice < 0.3
        dut.coded_load.value = int(load)
        next_value = rng.getrandbits(CODED_W)
        dut.coded_next.value = next_value
        flips = 0
        if upset is None and choice > 0.8:
            flips = 1 if choice < 0.95 else 2
            positions = rng.sample(range(code_width), flips)
            stored = model_encode(expected, CODED_W)
            for position in positions:
                stored ^= 1 << position
            dut.u_coded.stored.value = stored
            upset = flips
        elif upset is not None and upset == 1:
            upset = None
        await ReadOnly()
        value = int(dut.coded_value.value)
        corrected = int(dut.coded_corrected.value)
        uncorrectable = int(dut.coded_uncorrectable.value)
        if flips == 1:
            assert (value, corrected, uncorrectable) == (expected, 1, 0), f"cycle {cycle} single"
        elif upset == 2:
            assert (corrected, uncorrectable) == (0, 1), f"cycle {cycle} double not flagged"
        else:
            assert (value, corrected, uncorrectable) == (expected, 0, 0), f"cycle {cycle} clean"
            assert int(dut.u_coded.stored.value) == model_encode(expected, CODED_W), f"cycle {cycle} stored"
        if load:
            expected = next_value
            upset = None


@cocotb.test(timeout_time=BLOCK_CYCLES * CLOCK_NS, timeout_unit="ns")
async def fifo_order(dut):
    await start(dut)
    rng = random.Random(SEED + 3)
    model = []
    pushed = 0

    for cycle in range(BLOCK_CYCLES - 100):
        await RisingEdge(dut.clk)
        push = len(model) < 4 and rng.random() < 0.5
        pop = len(model) > 0 and rng.random() < 0.5
        data = rng.getrandbits(8)
        dut.fifo_push.value = int(push)
        dut.fifo_push_data.value = data
        dut.fifo_pop.value = int(pop)
        await ReadOnly()
        assert int(dut.fifo_count.value) == len(model), f"cycle {cycle} count"
        assert int(dut.fifo_empty.value) == int(not model), f"cycle {cycle} empty"
        assert int(dut.fifo_full.value) == int(len(model) == 4), f"cycle {cycle} full"
        if model:
            assert int(dut.fifo_pop_data.value) == model[0], f"cycle {cycle} head"
        if pop:
            model.pop(0)
        if push:
            model.append(data)
            pushed += 1

    assert pushed > 1000


@cocotb.test(timeout_time=BLOCK_CYCLES * CLOCK_NS, timeout_unit="ns")
async def arbiter_round_robin(dut):
    await start(dut)
    rng = random.Random(SEED + 4)
    pointer = 0
    grants = [0] * 16

    for cycle in range(BLOCK_CYCLES - 100):
        await RisingEdge(dut.clk)
        request = rng.getrandbits(16) & rng.getrandbits(16)
        advance = rng.random() < 0.7
        dut.arbiter_request.value = request
        dut.arbiter_advance.value = int(advance)
        await ReadOnly()
        order = list(range(pointer, 16)) + list(range(pointer))
        winner = next((index for index in order if (request >> index) & 1), None)
        assert int(dut.arbiter_any.value) == int(winner is not None), f"cycle {cycle} any"
        if winner is not None:
            assert int(dut.arbiter_grant.value) == 1 << winner, f"cycle {cycle} grant"
            assert int(dut.arbiter_grant_index.value) == winner, f"cycle {cycle} index"
            if advance:
                pointer = (winner + 1) % 16
                grants[winner] += 1
        else:
            assert int(dut.arbiter_grant.value) == 0, f"cycle {cycle} grant without request"

    assert min(grants) > 20


@cocotb.test(timeout_time=BLOCK_CYCLES * CLOCK_NS, timeout_unit="ns")
async def ram_wrappers(dut):
    await start(dut)
    rng = random.Random(SEED + 5)
    single = [None] * 16
    dual = [None] * 16
    single_expected = None
    dual_expected = None

    for cycle in range(BLOCK_CYCLES - 100):
        await RisingEdge(dut.clk)
        enable = cycle < 16 or rng.random() < 0.7
        write = cycle < 16 or rng.random() < 0.4
        address = cycle % 16 if cycle < 16 else rng.randrange(16)
        data = rng.getrandbits(8)
        dut.ram_enable.value = int(enable)
        dut.ram_write.value = int(write)
        dut.ram_address.value = address
        dut.ram_write_data.value = data
        read_enable = cycle >= 16 and rng.random() < 0.7
        read_address = rng.randrange(16)
        write_enable = cycle < 16 or rng.random() < 0.5
        write_address = cycle % 16 if cycle < 16 else (read_address if rng.random() < 0.3 else rng.randrange(16))
        if read_enable and write_enable and write_address == read_address:
            write_address = (read_address + rng.randrange(1, 16)) % 16
        write_data = rng.getrandbits(8)
        dut.regfile_read_enable.value = int(read_enable)
        dut.regfile_read_address.value = read_address
        dut.regfile_write_enable.value = int(write_enable)
        dut.regfile_write_address.value = write_address
        dut.regfile_write_data.value = write_data
        await ReadOnly()
        if single_expected is not None:
            assert int(dut.ram_read_data.value) == single_expected, f"cycle {cycle} one-port read"
        if dual_expected is not None:
            assert int(dut.regfile_read_data.value) == dual_expected, f"cycle {cycle} 1r1w read"
        if enable and not write and single[address] is not None:
            single_expected = single[address]
        if enable and write:
            single[address] = data
        if read_enable:
            dual_expected = dual[read_address]
        if write_enable:
            dual[write_address] = write_data


class OnePortModel:
    def __init__(self, dut, name, depth, width, rng):
        self.port = {field: getattr(dut, f"{name}_{field}") for field in
                     ("enable", "write", "address", "write_data", "read_data")}
        self.depth = depth
        self.width = width
        self.rng = rng
        self.memory = {}
        self.expected = None
        self.idle_left = 0
        self.checks = 0

    def drive(self, cycle):
        filling = cycle < self.depth
        if filling:
            enable, write, address = True, True, cycle
        elif self.idle_left > 0:
            self.idle_left -= 1
            enable, write, address = False, False, self.rng.randrange(self.depth)
        else:
            if self.rng.random() < 0.05:
                self.idle_left = self.rng.randrange(1, 8)
            enable = self.rng.random() < 0.7
            write = self.rng.random() < 0.4
            address = self.rng.randrange(self.depth)
        data = self.rng.getrandbits(self.width)
        self.port["enable"].value = int(enable)
        self.port["write"].value = int(write)
        self.port["address"].value = address
        self.port["write_data"].value = data
        return enable, write, address, data

    def check(self, cycle, operation):
        if self.expected is not None:
            seen = int(self.port["read_data"].value)
            assert seen == self.expected, f"cycle {cycle} one-port read {seen:#x}, expected {self.expected:#x}"
            self.checks += 1
        enable, write, address, data = operation
        if enable and write:
            self.memory[address] = data
        elif enable:
            self.expected = self.memory[address]


class ReadWriteModel:
    def __init__(self, dut, name, depth, width, rng):
        self.port = {field: getattr(dut, f"{name}_{field}") for field in
                     ("read_enable", "read_address", "read_data", "write_enable", "write_address", "write_data")}
        self.depth = depth
        self.width = width
        self.rng = rng
        self.memory = {}
        self.expected = None
        self.idle_left = 0
        self.checks = 0
        self.last_write = None
        self.follows = 0

    def drive(self, cycle):
        filling = cycle < self.depth
        read_address = self.rng.randrange(self.depth)
        if filling:
            read_enable, write_enable, write_address = False, True, cycle
        elif self.idle_left > 0:
            self.idle_left -= 1
            read_enable, write_enable, write_address = False, False, read_address
        else:
            if self.rng.random() < 0.05:
                self.idle_left = self.rng.randrange(1, 8)
            read_enable = self.rng.random() < 0.6
            write_enable = self.rng.random() < 0.5
            if self.last_write is not None and self.rng.random() < 0.3:
                read_address = self.last_write
            write_address = self.rng.randrange(self.depth)
            # the ports never meet on one address, so the write moves to a neighbour
            if read_enable and write_enable and write_address == read_address:
                write_address = (read_address + 1) % self.depth
        data = self.rng.getrandbits(self.width)
        self.port["read_enable"].value = int(read_enable)
        self.port["read_address"].value = read_address
        self.port["write_enable"].value = int(write_enable)
        self.port["write_address"].value = write_address
        self.port["write_data"].value = data
        return read_enable, read_address, write_enable, write_address, data

    def check(self, cycle, operation):
        if self.expected is not None:
            seen = int(self.port["read_data"].value)
            assert seen == self.expected, f"cycle {cycle} 1r1w read {seen:#x}, expected {self.expected:#x}"
            self.checks += 1
        read_enable, read_address, write_enable, write_address, data = operation
        if read_enable:
            self.expected = self.memory[read_address]
            if read_address == self.last_write:
                self.follows += 1
        if write_enable:
            self.memory[write_address] = data
        self.last_write = write_address if write_enable else None


async def ram_reset(dut):
    Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False)
    dut.rst_n.value = 0
    for name in ("large", "small"):
        getattr(dut, f"{name}_enable").value = 0
    for name in ("wide", "narrow"):
        getattr(dut, f"{name}_read_enable").value = 0
        getattr(dut, f"{name}_write_enable").value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test(timeout_time=TILE_CYCLES * CLOCK_NS, timeout_unit="ns")
async def ram_tiles(dut):
    await ram_reset(dut)
    rng = random.Random(SEED + 6)
    models = [
        OnePortModel(dut, "large", 1024, 47, rng),
        OnePortModel(dut, "small", 16, 8, rng),
        ReadWriteModel(dut, "wide", 512, 104, rng),
        ReadWriteModel(dut, "narrow", 16, 8, rng),
    ]

    for cycle in range(TILE_CYCLES - 100):
        await RisingEdge(dut.clk)
        operations = [model.drive(cycle) for model in models]
        await ReadOnly()
        for model, operation in zip(models, operations):
            model.check(cycle, operation)

    assert all(model.checks > 2000 for model in models)
    assert all(model.follows > 100 for model in models[2:])


@cocotb.test(timeout_time=200 * CLOCK_NS, timeout_unit="ns")
async def ram_ports_meet(dut):
    # word 5 is written, read back, and then read and written in one cycle
    await ram_reset(dut)
    port = {field: getattr(dut, f"wide_{field}") for field in
            ("read_enable", "read_address", "write_enable", "write_address", "write_data")}
    steps = [(False, True), (True, False), (False, False), (True, True), (False, False), (False, False)]
    for read_enable, write_enable in steps:
        await RisingEdge(dut.clk)
        if read_enable and write_enable:
            dut._log.info("ports meet at the edge of %d ps", get_sim_time("ps") + CLOCK_NS * 1000)
        port["read_enable"].value = int(read_enable)
        port["read_address"].value = MEETING_ADDRESS
        port["write_enable"].value = int(write_enable)
        port["write_address"].value = MEETING_ADDRESS
        port["write_data"].value = 0x5A5A
    await RisingEdge(dut.clk)


def test_common():
    build_dir = Path(os.environ.get("KHB_BUILD_DIR", "build")) / "unit_common"
    sources = [
        REPOSITORY / "rtl/common/khb_pkg.sv",
        REPOSITORY / "rtl/common/khb_secded_encode.sv",
        REPOSITORY / "rtl/common/khb_secded_decode.sv",
        REPOSITORY / "rtl/common/khb_tmr_reg.sv",
        REPOSITORY / "rtl/common/khb_coded_reg.sv",
        REPOSITORY / "rtl/common/khb_fifo.sv",
        REPOSITORY / "rtl/common/khb_rr_arbiter.sv",
        REPOSITORY / "rtl/common/khb_ram_1p.sv",
        REPOSITORY / "rtl/common/khb_ram_1r1w.sv",
        REPOSITORY / "rtl/checkers/khb_fifo_checker.sv",
        REPOSITORY / "rtl/checkers/khb_ram_checker.sv",
        Path(__file__).resolve().parent / "khb_common_harness.sv",
    ]
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="khb_common_harness",
        build_args=BUILD_ARGS,
        build_dir=build_dir,
    )
    results = runner.test(
        hdl_toplevel="khb_common_harness",
        test_module="test_common",
        testcase=COMMON_TESTS,
        test_dir=build_dir,
        build_dir=build_dir,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
    )
    tests, failed = get_results(results)
    assert tests == 6 and failed == 0


def ram_harness(macros, name):
    build_dir = (Path(os.environ.get("KHB_BUILD_DIR", "build")) / name).resolve()
    sources = [
        REPOSITORY / "rtl/common/khb_ram_1p.sv",
        REPOSITORY / "rtl/common/khb_ram_1r1w.sv",
        REPOSITORY / "rtl/checkers/khb_ram_checker.sv",
        Path(__file__).resolve().parent / "khb_ram_harness.sv",
    ]
    if macros:
        sources += [
            REPOSITORY / "rtl/common/fakeram_256x64.sv",
            REPOSITORY / "rtl/common/fakeregfile_128x64.sv",
        ]
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="khb_ram_harness",
        defines={"KHB_FAKERAM": 1} if macros else {},
        build_args=BUILD_ARGS,
        build_dir=build_dir,
    )
    return runner, build_dir


@pytest.mark.parametrize("macros", [False, True], ids=["model", "fakeram"])
def test_ram_tiles(macros):
    # The macro branch of the wrappers is what synthesis sees, so it runs here on the
    # platform macro models against the same reference as the simulation model.
    runner, build_dir = ram_harness(macros, "unit_common_ram_fakeram" if macros else "unit_common_ram_model")
    results = runner.test(
        hdl_toplevel="khb_ram_harness",
        test_module="test_common",
        testcase="ram_tiles",
        test_dir=build_dir,
        build_dir=build_dir,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
    )
    tests, failed = get_results(results)
    assert tests == 1 and failed == 0


@pytest.mark.parametrize("macros", [False, True], ids=["model", "fakeram"])
def test_ram_ports_meet(macros):
    # The bound checker must stop a simulation in which the two ports meet.
    runner, build_dir = ram_harness(macros, "unit_common_meet_fakeram" if macros else "unit_common_meet_model")
    log = build_dir / "meet.log"
    results = build_dir / "meet.xml"
    results.unlink(missing_ok=True)
    try:
        runner.test(
            hdl_toplevel="khb_ram_harness",
            test_module="test_common",
            testcase="ram_ports_meet",
            test_dir=build_dir,
            build_dir=build_dir,
            results_xml=str(results),
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
            log_file=log,
        )
    except (SystemExit, RuntimeError):
        pass
    text = log.read_text(errors="replace")
    meeting = re.search(r"ports meet at the edge of (\d+) ps", text)
    assert meeting, f"the test did not reach the meeting, see {log}"
    failures = re.findall(r"\[(\d+)\] %Error: .*Assertion failed in (\S+)", text)
    assert failures == [(meeting.group(1), "khb_ram_harness.u_wide.u_checker.ports_never_meet:")], failures
