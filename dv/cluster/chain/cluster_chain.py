import cocotb
from apb import ApbDriver
from bench import Bench, Component, Port
from cluster_link import CHANNELS, Receiver
from cluster_scoreboard import difference, record_problems
from cluster_unpack import input_record_keys, output_record_keys, split_events, unpack_event
from columns import ColumnSenders
from khb_cluster_model import (
    CONTROL_ADDRESS,
    COUNTERS,
    EVENT_CHANNEL,
    SERVICE_CHANNEL,
    STATUS_ADDRESS,
    Word,
    make_record,
    record_word,
    run_stream,
)
from triggers import TriggerSource

LATENCY = 6
WINDOW = 2
LINK_CREDITS = 8
PHASES = 8
CYCLE_LIMIT = 12000
# no word on either link for this long, while output is still due, means the chain has stopped
STALL_LIMIT = 1500
SETTLE_CYCLES = 64

# hit buffer registers
HIT_BUFFER_LATENCY = 0x010
HIT_BUFFER_WINDOW = 0x014
HIT_BUFFER_READBACK = 0x020
HIT_BUFFER_REPORT = 0x024
HIT_BUFFER_REFUSED = 0x080
HIT_BUFFER_LATE = 0x0C0
HIT_BUFFER_COUNTERS = {
    0x100: "PROTOCOL_ERRORS",
    0x104: "TRIGGERS_ACCEPTED",
    0x108: "TRIGGERS_LOST",
    0x10C: "EVENTS_SENT",
    0x110: "RUN_CAP_DROPS",
    0x114: "CROSSINGS_LOST",
    0x118: "CREDIT_ERRORS",
}
REPORT_WORDS = 25

# records by crossing offset as (column, region, hit map), at most two per column in a crossing
TRAFFIC = {
    0: [(4, 100, 0b0011), (5, 100, 0b0001), (4, 101, 0b1000), (5, 101, 0b0110), (12, 7, 0b1111)],
    1: [(9, 500, 0b0101), (10, 501, 0b0001), (10, 499, 0b1110), (0, 0, 0b0001)],
    2: [(4, 101, 0b0010), (15, 2047, 0b1001), (14, 2046, 0b0100)],
    4: [(0, 0, 0b0001), (0, 1, 0b0010), (1, 0, 0b0100), (1, 1, 0b1000), (2, 2, 0b1100), (2, 1, 0b0011)],
    5: [(7, 300, 0b0001), (8, 300, 0b0010)],
}
# first crossing offset of each trigger window, so offset 5 lies in none
TRIGGERED = [0, 1, 3, 6]


class PrefixedPorts:
    def __init__(self, dut, prefix, names):
        for name in names:
            setattr(self, name, getattr(dut, prefix + name))


class LinkMonitor(Component):
    def __init__(self, dut, items):
        self.dut = dut
        self.items = items
        self.held = [0, 0]
        self.grants = {channel: [] for channel in CHANNELS}
        self.words = {channel: [] for channel in CHANNELS}
        self.last_word = None

    def sample(self):
        bench = self.bench
        dut = self.dut
        credit = [int(dut.link_credit_event.value), int(dut.link_credit_service.value)]
        valid = int(dut.link_valid.value)
        if bench.in_reset:
            if valid or any(credit):
                bench.fail(f"link active in reset: valid {valid}, credits {credit}")
            return

        # a credit is usable from the cycle after its pulse
        if valid:
            channel = int(dut.link_channel.value)
            data = int(dut.link_data.value)
            if self.held[channel] == 0:
                bench.fail(f"hit buffer sent a word on channel {channel} without a credit")
            self.held[channel] -= 1
            self.words[channel].append(data)
            self.items.append(Word(channel, data))
            self.last_word = bench.cycle
        for channel in CHANNELS:
            if not credit[channel]:
                continue
            if bench.ready_rise is None or bench.cycle <= bench.ready_rise:
                bench.fail(f"compressor granted a credit on channel {channel} before the hit buffer was ready")
            self.grants[channel].append(bench.cycle)
            self.held[channel] += 1
            if self.held[channel] > LINK_CREDITS:
                bench.fail(f"hit buffer holds {self.held[channel]} credits on channel {channel}")


class OutputLink(Component):
    def __init__(self, dut, items, rng):
        self.dut = dut
        self.receiver = Receiver(items, rng)
        self.credits = [Port(dut.cluster_out_credit_event, 0), Port(dut.cluster_out_credit_service, 0)]
        self.ready_before = False
        self.last_word = None

    def on_reset(self):
        self.ready_before = False

    def drive(self):
        self.receiver.drive(self.ready_before and not self.bench.in_reset)
        for channel in CHANNELS:
            self.credits[channel].set(self.receiver.drive_credit[channel])

    def sample(self):
        bench = self.bench
        dut = self.dut
        ready = int(dut.cluster_ready.value)
        valid = int(dut.cluster_out_valid.value)
        if bench.in_reset and (ready or valid):
            bench.fail(f"compressor ready {ready}, out_valid {valid} in reset")
        if not bench.in_reset:
            since_reset = bench.cycle - bench.origin
            if ready != int(since_reset >= 1):
                bench.fail(f"compressor ready is {ready} in cycle {since_reset} after reset")
        channel = int(dut.cluster_out_channel.value) if valid else None
        data = int(dut.cluster_out_data.value) if valid else None
        self.receiver.observe(bench.cycle, bench.in_reset, ready, valid, channel, data)
        if valid:
            self.last_word = bench.cycle
        self.ready_before = bool(ready) and not bench.in_reset


class Chain:
    def __init__(self, dut):
        self.dut = dut
        self.bench = Bench(dut, "cluster_chain", CYCLE_LIMIT)
        self.items = []
        self.columns = self.bench.add(ColumnSenders(dut))
        self.triggers = self.bench.add(TriggerSource(dut))
        self.apb = self.bench.add(ApbDriver(dut))
        apb_names = ("psel", "penable", "pwrite", "paddr", "pwdata", "prdata", "pready", "pslverr")
        self.cluster_apb = self.bench.add(
            ApbDriver(PrefixedPorts(dut, "cluster_", apb_names), hit_buffer_waits=False)
        )
        self.link = self.bench.add(LinkMonitor(dut, self.items))
        self.output = self.bench.add(OutputLink(dut, self.items, self.bench.random))
        self.sent = []
        self.columns.send_listeners.append(self.sent.append)
        self.traffic_start = None

    @property
    def crossing_count(self):
        return self.bench.crossings_since_reset()

    async def until_crossing(self, crossing):
        bench = self.bench
        limit = max(crossing - self.crossing_count + 2, 2) * PHASES
        await bench.wait_until(lambda: self.crossing_count >= crossing and bench.phase == 0, limit,
                               f"crossing {crossing}")

    async def write(self, driver, address, data):
        access = await driver.write(address, data)
        if access.error:
            self.bench.fail(f"write of {data:#x} to {address:#05x} completed with PSLVERR")

    async def read(self, driver, address):
        access = await driver.read(address)
        if access.error:
            self.bench.fail(f"read of {address:#05x} completed with PSLVERR")
        return access.read_data

    # stimulus
    async def send_records(self, first):
        rng = self.bench.random
        for offset in sorted(TRAFFIC):
            await self.until_crossing(first + offset)
            for column, region, hit_map in TRAFFIC[offset]:
                tots = [rng.randrange(16) for _ in range(4)]
                self.columns.send(column, make_record(region, hit_map, tots, 0))

    async def fire_triggers(self, first):
        for number, offset in enumerate(TRIGGERED):
            await self.until_crossing(first + offset + LATENCY)
            self.triggers.fire(tag=0x40 + number, phase=3)

    async def request_service(self, first):
        await self.until_crossing(first + 2)
        self.apb.submit(True, HIT_BUFFER_READBACK, HIT_BUFFER_LATENCY)
        self.apb.submit(True, HIT_BUFFER_REPORT, 0)

    def output_due(self):
        expected = run_stream(self.items)
        words = self.output.receiver.words
        return (len(expected.event_words) > len(words[EVENT_CHANNEL])
                or len(expected.service_words) > len(words[SERVICE_CHANNEL]))

    async def drain(self):
        bench = self.bench
        while True:
            await bench.cycles(16)
            events = sum(1 for data in self.output.receiver.words[EVENT_CHANNEL] if data >> 62 == 1)
            busy = (not self.columns.idle() or self.triggers.pending() or self.apb.busy()
                    or events < len(TRIGGERED) or self.output_due())
            if not busy:
                break
            progress = max(cycle for cycle in (self.traffic_start, self.link.last_word, self.output.last_word)
                           if cycle is not None)
            if bench.cycle - progress > STALL_LIMIT:
                bench.fail(f"watchdog: no word on either link for {bench.cycle - progress} cycles, "
                           f"{events} of {len(TRIGGERED)} events out")
        await bench.cycles(SETTLE_CYCLES)

    # checks
    def check_link_start(self):
        rise = self.bench.ready_rise
        expected = list(range(rise + 1, rise + 1 + LINK_CREDITS))
        for channel in CHANNELS:
            start = self.link.grants[channel][:LINK_CREDITS]
            assert start == expected, (f"link channel {channel} credits in cycles {start}, "
                                       f"expected {expected} after ready rose in cycle {rise}")

    def check_against_model(self):
        result = run_stream(self.items)
        words = self.output.receiver.words
        reports = [
            difference("event", result.event_words, words[EVENT_CHANNEL]),
            difference("service", result.service_words, words[SERVICE_CHANNEL]),
        ]
        reports = [report for report in reports if report]
        assert not reports, "compressor output differs from the model of the linked words: " + " | ".join(reports)
        problems = record_problems(result.events, words[EVENT_CHANNEL])
        assert not problems, "records not recovered from the output: " + " | ".join(problems[:8])
        return result

    def check_windows(self, fired):
        events, problems = split_events(self.output.receiver.words[EVENT_CHANNEL])
        assert not problems, "output framing: " + " | ".join(problems[:8])
        by_tag = {event.tag: event for event in events}
        assert len(by_tag) == len(events) == len(fired), f"{len(events)} events out for {len(fired)} triggers"
        clusters = 0
        for trigger in fired:
            crossing = (trigger.crossing - LATENCY) % 512
            window = {(crossing + step) % 512 for step in range(WINDOW)}
            taken = [sent for sent in self.sent if (sent.record & 0x1FF) in window]
            event = by_tag.get(trigger.tag)
            assert event is not None, f"no event of tag {trigger.tag:#x}"
            assert event.crossing == crossing, (f"event {trigger.tag:#x} at crossing {event.crossing}, "
                                                f"expected {crossing}")
            assert event.compressed and not event.error, f"event {trigger.tag:#x} summary {event.summary:016x}"
            assert event.summary & 0xFFFF == 0, f"event {trigger.tag:#x} truncated bits {event.summary & 0xFFFF:#06x}"
            assert event.record_count == len(taken), (f"event {trigger.tag:#x} announces {event.record_count} records, "
                                                      f"{len(taken)} were sent in its window")
            unpacked = unpack_event(event)
            assert not unpacked.problems, f"event {trigger.tag:#x}: " + " | ".join(unpacked.problems)
            expected = input_record_keys(record_word(sent.record, sent.column) for sent in taken)
            recovered = output_record_keys(unpacked)
            lost = sorted((expected - recovered).elements())
            added = sorted((recovered - expected).elements())
            assert not lost and not added, f"event {trigger.tag:#x}: records lost {lost}, records added {added}"
            clusters += sum(1 for field in unpacked.fields if field["kind"] == "head" and field["mask"])
        assert clusters, "no cluster of more than one record was formed"
        return clusters

    async def check_registers(self, result):
        expected = result.registers
        wrong = []
        seen = {"STATUS": await self.read(self.cluster_apb, STATUS_ADDRESS)}
        seen["CONTROL"] = await self.read(self.cluster_apb, CONTROL_ADDRESS)
        for name, address in COUNTERS.items():
            seen[name] = await self.read(self.cluster_apb, address)
        for name in ("OVERFLOW_ERRORS", "CREDIT_ERRORS", "FORMAT_ERRORS", "PARITY_ERRORS"):
            assert seen[name] == 0, f"{name} of the compressor is {seen[name]}"
        want = dict(expected.counters, STATUS=expected.status(), CONTROL=expected.control, VOTE_DISAGREEMENTS=0)
        for name, value in seen.items():
            if value != want[name]:
                wrong.append(f"{name} {value:#x} expected {want[name]:#x}")
        assert not wrong, "compressor registers differ from the model: " + ", ".join(wrong)

        # hit buffer counters, each from its own specification
        hit_buffer = {name: await self.read(self.apb, address) for address, name in HIT_BUFFER_COUNTERS.items()}
        for column in sorted({sent.column for sent in self.sent}):
            hit_buffer[f"REFUSED[{column}]"] = await self.read(self.apb, HIT_BUFFER_REFUSED + 4 * column)
            hit_buffer[f"LATE[{column}]"] = await self.read(self.apb, HIT_BUFFER_LATE + 4 * column)
        triggers = len(TRIGGERED)
        want = dict.fromkeys(hit_buffer, 0)
        want.update(TRIGGERS_ACCEPTED=triggers, EVENTS_SENT=triggers)
        wrong = [f"{name} {value} expected {want[name]}" for name, value in hit_buffer.items() if value != want[name]]
        assert not wrong, "hit buffer registers: " + ", ".join(wrong)
        return seen


@cocotb.test()
async def hit_buffer_feeds_compressor(dut):
    chain = Chain(dut)
    bench = chain.bench

    # common reset, configuration while the hit buffer is still sweeping
    await bench.start(reset_cycles=4, wait_ready=False)
    await chain.write(chain.apb, HIT_BUFFER_LATENCY, LATENCY)
    await chain.write(chain.apb, HIT_BUFFER_WINDOW, WINDOW)
    await bench.wait_ready(4000)
    await bench.cycles(2 * LINK_CREDITS)
    chain.check_link_start()

    # records, triggers and service requests
    chain.traffic_start = bench.cycle
    first = chain.crossing_count + 2
    tasks = [
        cocotb.start_soon(chain.send_records(first)),
        cocotb.start_soon(chain.fire_triggers(first)),
        cocotb.start_soon(chain.request_service(first)),
    ]
    for task in tasks:
        await task
    await chain.drain()

    # checks
    assert all(sent.with_credit for sent in chain.sent), "a record was sent without a column credit"
    assert len(chain.sent) == sum(len(records) for records in TRAFFIC.values())
    assert len(chain.triggers.fired) == len(TRIGGERED)
    for access in chain.apb.completed:
        assert not access.error, f"hit buffer access to {access.address:#05x} completed with PSLVERR"
    result = chain.check_against_model()
    clusters = chain.check_windows(chain.triggers.fired)
    service_words = chain.output.receiver.words[SERVICE_CHANNEL]
    assert len(service_words) == 1 + REPORT_WORDS, f"{len(service_words)} service words out, expected {1 + REPORT_WORDS}"
    registers = await chain.check_registers(result)
    dut._log.info(
        "RESULT hit_buffer_feeds_compressor: ready rose in cycle %d, both link channels granted 8 credits in "
        "the 8 cycles after it, %d records sent, %d events and %d service words linked and compressed as the "
        "model gives them, %d multi-record clusters, every window record recovered, RECORDS_IN %d, "
        "PAYLOAD_WORDS %d, %d event and %d service words on the link",
        bench.ready_rise, len(chain.sent), len(result.events), len(service_words), clusters,
        registers["RECORDS_IN"], registers["PAYLOAD_WORDS"], len(chain.link.words[EVENT_CHANNEL]),
        len(chain.link.words[SERVICE_CHANNEL]))
