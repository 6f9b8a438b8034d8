import os
import random
import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from cluster_link import CHANNELS, ApbDriver, LinkError, Receiver, Sender  # noqa: E402
from cluster_scoreboard import difference, record_problems  # noqa: E402
from khb_cluster_model import (  # noqa: E402
    CONTROL_ADDRESS,
    COUNTERS,
    EVENT_CHANNEL,
    Dropped,
    SERVICE_CHANNEL,
    STATUS_ADDRESS,
    Write,
    find_reading,
    run_stream,
)

CLOCK_PERIOD_PS = 3200
APB_LIMIT = 32
BUFFER_WORDS = 8


@dataclass
class Transfer:
    write: bool
    address: int
    data: int = 0
    slverr: bool = None
    cycle: int = None
    item: Write = None
    done: Event = field(default_factory=Event)


@dataclass
class Segment:
    items: list
    words: dict


def run_seed():
    return int(os.environ.get("KHB_SEED", "1"))


def triplicated():
    return os.environ.get("KHB_TRIPLICATE", "1") != "0"


class ClusterEnv:
    def __init__(self, dut, seed=None, limit=200000):
        self.dut = dut
        self.rng = random.Random(run_seed() if seed is None else seed)
        self.limit = limit
        self.cycle = 0
        self.items = []
        self.segments = []
        self.sender = Sender(self.items)
        self.receiver = Receiver(self.items, self.rng)
        self.apb = ApbDriver(self.items)
        self.apb.uncertain = self._write_uncertainty
        self.reset_cycles = 0
        self.in_reset = True
        self.reset_end = None
        self.last_output = 0
        self.ready_before = False
        self.waiters = []
        self.driven = {}
        self.registers = None
        self.status_started = False
        self.reset_plan = []
        self.log = dut._log

    # start and reset

    async def start(self, in_ready=True, reset_cycles=4, ready_delay=0):
        for name, value in (("rst_n", 0), ("in_ready", 0), ("in_valid", 0), ("in_channel", 0), ("in_data", 0)):
            self._drive(name, value)
        for name in ("out_credit_event", "out_credit_service", "psel", "penable", "pwrite", "paddr", "pwdata"):
            self._drive(name, 0)
        self.reset_cycles = reset_cycles
        Clock(self.dut.clk, CLOCK_PERIOD_PS, unit="ps").start()
        cocotb.start_soon(self._loop())
        await self.reset_done()
        if in_ready:
            await self.cycles(ready_delay)
            self.set_in_ready(True)
            await self.cycles(2)

    # the sender is reset with the compressor, as the hit buffer is
    async def reset(self, cycles=4, in_ready=True, ready_delay=2):
        self.reset_cycles = cycles
        await self.cycles(1)
        await self.reset_done()
        if in_ready:
            await self.cycles(ready_delay)
            self.set_in_ready(True)

    async def reset_done(self):
        await self.until(lambda: not self.in_reset and self.reset_cycles == 0, 1000, "end of reset")

    def _new_segment(self):
        self.segments.append(Segment(self.items, self.receiver.words))
        self.items = []
        self.sender.items = self.items
        self.receiver.items = self.items
        self.apb.items = self.items
        self.receiver.words = {channel: [] for channel in CHANNELS}
        self.receiver.word_cycles = {channel: [] for channel in CHANNELS}
        if not self.sender.outside_reset:
            self.sender.clear()
            self.sender.ready_wanted = False

    # cycle loop

    def _drive(self, name, value):
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    def _read(self, name):
        try:
            return int(getattr(self.dut, name).value)
        except ValueError:
            return None

    async def _loop(self):
        reset_before = True
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            cycle = self.cycle

            # inputs of this cycle from what was seen before it
            reset_now = self.reset_cycles > 0
            if reset_now:
                if not self.in_reset:
                    self._new_segment()
                self.reset_cycles -= 1
            elif self.in_reset:
                self.reset_end = cycle
            reset_before = self.in_reset
            self.in_reset = reset_now
            self.sender.drive(cycle, reset_now)
            self.receiver.drive(self.ready_before and not reset_now)
            self.apb.drive()
            if self.reset_plan and not reset_now:
                self._apply_reset_plan(cycle)
            self._drive("rst_n", int(not reset_now))
            self._drive("in_ready", int(self.sender.ready_now))
            self._drive("in_valid", self.sender.drive_valid)
            if self.sender.drive_valid:
                self._drive("in_channel", self.sender.drive_channel)
                self._drive("in_data", self.sender.drive_data)
            self._drive("out_credit_event", self.receiver.drive_credit[EVENT_CHANNEL])
            self._drive("out_credit_service", self.receiver.drive_credit[SERVICE_CHANNEL])
            for name in ("psel", "penable", "pwrite", "paddr", "pwdata"):
                self._drive(name, getattr(self.apb, name))

            # outputs of this cycle
            await FallingEdge(self.dut.clk)
            outputs = {name: self._read(name) for name in ("ready", "in_credit_event", "in_credit_service", "out_valid")}
            apb = {name: self._read(name) for name in ("pready", "pslverr")}
            valid = outputs["out_valid"]
            channel = self._read("out_channel") if valid else None
            data = self._read("out_data") if valid else None
            if reset_now or reset_before:
                for name, value in apb.items():
                    if reset_now and value != 0:
                        raise LinkError(f"cycle {cycle}: {name} is {value} in reset")
                for name, value in outputs.items():
                    if reset_before and value != 0:
                        raise LinkError(f"cycle {cycle}: {name} is {value} in or right after reset")
                if not reset_before:
                    # the first reset cycle still shows the registers of the cycle before
                    outputs = dict.fromkeys(outputs, 0)
                    valid = 0
            else:
                for name, value in list(outputs.items()) + list(apb.items()):
                    if value is None:
                        raise LinkError(f"cycle {cycle}: {name} is not known outside reset")
                if outputs["ready"] != 1:
                    raise LinkError(f"cycle {cycle}: ready low, {self.reset_end} was the first cycle after reset")
                if valid and (channel is None or data is None):
                    raise LinkError(f"cycle {cycle}: out_channel or out_data not known with out_valid")
            if not reset_now and apb["pready"] != 1:
                raise LinkError(f"cycle {cycle}: pready low outside reset")
            if valid:
                self.last_output = cycle
            in_reset = reset_now or reset_before
            self.ready_before = bool(outputs["ready"]) and not in_reset
            self.sender.observe(cycle, in_reset, [outputs["in_credit_event"], outputs["in_credit_service"]])
            self.receiver.observe(cycle, in_reset, outputs["ready"], valid, channel, data)
            if not reset_now:
                prdata = self._read("prdata")
                self.apb.observe(cycle, apb["pready"], prdata, apb["pslverr"])

            if cycle > self.limit:
                raise AssertionError(f"watchdog: the test ran past {self.limit} cycles")
            waiting = []
            for target, event in self.waiters:
                if target <= cycle:
                    event.set()
                else:
                    waiting.append((target, event))
            self.waiters = waiting

    def _apply_reset_plan(self, cycle):
        waiting = []
        for planned in self.reset_plan:
            before, offset, word, credits = planned
            if self.reset_end == before or cycle < self.reset_end + offset:
                waiting.append(planned)
                continue
            if cycle > self.reset_end + offset:
                raise LinkError(f"cycle {cycle}: access planned {offset} cycles after reset was missed")
            if word is not None:
                channel, data = word
                sender = self.sender
                if sender.drive_valid or not sender.ready_now or sender.link_credits[channel]:
                    raise LinkError(f"cycle {cycle}: no room for a word without credit on channel {channel}")
                sender.drive_valid, sender.drive_channel, sender.drive_data = 1, channel, data
                self.items.append(Dropped(channel, data, counted=True))
            for channel in credits:
                self.receiver.drive_credit[channel] = 1
        self.reset_plan = waiting

    async def cycles(self, count=1):
        if count <= 0:
            return
        event = Event()
        self.waiters.append((self.cycle + count, event))
        await event.wait()

    async def until(self, condition, limit, what):
        start = self.cycle
        while not condition():
            if self.cycle - start >= limit:
                raise AssertionError(f"watchdog: {what} not within {limit} cycles (cycle {self.cycle})")
            await self.cycles(1)

    # stimulus

    def send_words(self, words, channel=EVENT_CHANNEL):
        self.sender.queue(channel, words)

    def send_event(self, words):
        self.sender.queue(EVENT_CHANNEL, words)

    def send_service(self, words):
        self.sender.queue(SERVICE_CHANNEL, words)

    # sent after hold cycles without a credit or, with hold 0, in the cycle in_ready rises. Either way the
    # receiver cannot have granted a credit that the sender has not seen.
    def send_without_credit(self, channel, word, hold=16):
        self.sender.queue(channel, [word], forced=True, hold=hold)

    # a word without credit and output credit pulses, offset cycles after the end of the next reset and
    # on top of the sender and receiver. The word needs in_ready high in that cycle.
    def after_reset(self, offset, word=None, credits=()):
        self.reset_plan.append((self.reset_end, offset, word, tuple(credits)))

    def flush_input(self):
        for queue in self.sender.queues.values():
            queue.clear()

    # uncertain markers read as their first choice
    def expected(self):
        return run_stream(self.items)

    def set_in_ready(self, value):
        self.sender.ready_wanted = bool(value)

    def set_policy(self, channel, policy, probability=0.5):
        self.receiver.set_policy(channel, policy, probability)

    def return_extra_credit(self, channel, count=1):
        self.receiver.return_extra(channel, count)

    # one word at a time until the sender has held no credit for stall cycles
    async def feed_until_stalled(self, channel, words, stall=24, limit=20000):
        words = list(words)
        start = self.cycle
        queue = self.sender.queues[channel]
        while self.sender.zero_credit_cycles[channel] < stall or self.sender.credits[channel]:
            if self.cycle - start > limit:
                raise AssertionError(f"watchdog: channel {channel} of the input never stalled")
            if not queue and words:
                self.sender.queue(channel, [words.pop(0)])
            await self.cycles(1)
        unsent = [entry[0] for entry in queue]
        queue.clear()
        return unsent + words

    async def wait_sent(self, limit=20000):
        await self.until(lambda: self.sender.idle, limit, "input words sent")

    # apb

    def _write_uncertainty(self, address):
        # a header popped up to two cycles before the write may still see the new mode
        return self.sender.uncertain(EVENT_CHANNEL, slack=2) if address == CONTROL_ADDRESS else 0

    async def transfer(self, write, address, data=0):
        item = Write(address, data) if write else None
        return await self._transfer(Transfer(write, address, data, item=item))

    async def _transfer(self, transfer):
        self.apb.submit(transfer)
        waited = 0
        while not transfer.done.is_set():
            await self.cycles(1)
            waited += 0 if self.in_reset else 1
            if waited > APB_LIMIT:
                raise AssertionError(f"watchdog: APB transfer to {transfer.address:03x} not done at cycle {self.cycle}")
        return transfer

    async def read(self, address):
        transfer = await self.transfer(False, address)
        return transfer.data, transfer.slverr

    async def write(self, address, data):
        transfer = await self.transfer(True, address, data)
        return transfer.slverr

    async def read_registers(self):
        values = {}
        for name, address in [("STATUS", STATUS_ADDRESS), ("CONTROL", CONTROL_ADDRESS)] + list(COUNTERS.items()):
            transfer = await self.transfer(False, address)
            values[name] = None if transfer.slverr else transfer.data
            if name == "STATUS":
                self.status_started = self.sender.ready_now and self.sender.rise_cycle < transfer.cycle
        return values

    # checks

    def _check_segments(self):
        for number, segment in enumerate(self.segments):
            observed = segment.words
            reading = find_reading(segment.items, observed[EVENT_CHANNEL], observed[SERVICE_CHANNEL], exact=False)
            assert reading.status == "match", f"output before reset {number} is no prefix of the expected output"
        self.segments = []

    async def check(self, limit=None, settle=48, registers=True):
        await self.wait_sent()
        await self.until(lambda: self.apb.idle, APB_LIMIT, "APB idle")
        self._check_segments()
        guess = run_stream(self.items)
        limit = limit or 2000 + 24 * (len(guess.event_words) + len(guess.service_words))
        words = self.receiver.words
        start = self.cycle
        searched = None
        reading = None

        # credits still owed can add credit errors, so the model reads the stream once they are back
        while True:
            quiet = self.cycle - self.last_output >= settle and self.receiver.settled()
            lengths = (len(words[EVENT_CHANNEL]), len(words[SERVICE_CHANNEL]))
            if quiet and lengths != searched:
                searched = lengths
                reading = find_reading(self.items, words[EVENT_CHANNEL], words[SERVICE_CHANNEL])
                if reading.status == "match":
                    break
            if self.cycle - start >= limit:
                break
            await self.cycles(1)

        if reading is None or reading.status != "match":
            seen = f"{len(words[EVENT_CHANNEL])} event and {len(words[SERVICE_CHANNEL])} service words seen"
            if reading is None:
                raise AssertionError(f"watchdog: output not quiet within {limit} cycles, {seen}")
            reports = [
                difference("event", reading.result.event_words, words[EVENT_CHANNEL]),
                difference("service", reading.result.service_words, words[SERVICE_CHANNEL]),
            ]
            cause = "search of the uncertain markers stopped at its limit" if reading.status == "limit" else seen
            raise AssertionError(f"output differs from the model ({cause}): " + " | ".join(r for r in reports if r))
        result = reading.result
        if reading.choices:
            # keep the reading that matched, so later checks start from settled markers
            self.log.info(f"uncertain markers read as {reading.choices}")
            self.items[:] = reading.items

        problems = record_problems(result.events, words[EVENT_CHANNEL])
        assert not problems, "records not recovered from the output: " + " | ".join(problems[:8])

        writes = [item for item in reading.items if isinstance(item, Write)]
        for item, expected in zip(writes, result.write_errors):
            assert item.slverr == expected, f"write of {item.data:x} to {item.address:03x}: pslverr {item.slverr}"

        self.registers = result.registers
        if registers:
            await self.check_registers()
        return result

    async def check_registers(self):
        seen = await self.read_registers()
        wrong = register_differences(self.registers, seen, self.status_started)
        assert not wrong, "registers differ from the model: " + ", ".join(wrong)


# registers read against the model, with the disagreements that deposited flips must have caused
def register_differences(expected, seen, started, votes=0):
    expected.started = started
    wrong = []
    for name, value in seen.items():
        if name == "STATUS":
            want = expected.status()
        elif name == "CONTROL":
            want = expected.control
        elif name == "VOTE_DISAGREEMENTS":
            want = votes
        else:
            want = expected.counters[name]
        if value != want:
            wrong.append(f"{name} {value if value is None else hex(value)} expected {want:#x}")
    return wrong


# words waiting in a receiver buffer, oldest first, read at the places of its state register
def held_words(dut, channel):
    kind = "event" if channel == EVENT_CHANNEL else "service"
    state = int(getattr(dut.u_rx, f"u_{kind}_state").copy[0].value)
    read_place = state >> 8 & 0x7
    count = state >> 4 & 0xF
    buffer = getattr(dut.u_rx, f"{kind}_buffer")
    return [buffer[(read_place + step) % BUFFER_WORDS] for step in range(count)]
