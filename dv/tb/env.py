import os

import cocotb

from apb import ApbDriver
from bench import Bench, Component
from columns import ColumnSenders
from events import EventParser, ServiceParser
from receiver import OutputReceiver
from timeline import PointerTimeline
from triggers import TriggerSource
from words import CHANNEL_EVENT, CHANNEL_SERVICE, NUM_COLUMNS, NUM_SLOTS, PHASES

from model import KhbModel, TriggerOutcome

ADDRESS_STATUS = 0x004
ADDRESS_LATENCY = 0x010
ADDRESS_WINDOW = 0x014
ADDRESS_THRESHOLD = 0x018
ADDRESS_SCRUB_INTERVAL = 0x01C
ADDRESS_QUOTA = 0x040
ADDRESS_REFUSED = 0x080
IDLE_SETTLE_CYCLES = 400
# longer than the model's counter lag, so that every count in flight has landed
COUNTER_SETTLE_CYCLES = 16


def counter_names():
    names = {0x100: "PROTOCOL_ERRORS", 0x104: "TRIGGERS_ACCEPTED", 0x108: "TRIGGERS_LOST", 0x10C: "EVENTS_SENT",
             0x110: "RUN_CAP_DROPS", 0x114: "CROSSINGS_LOST", 0x118: "CREDIT_ERRORS", 0x11C: "POINTER_DISAGREEMENTS"}
    for column in range(16):
        names[0x080 + 4 * column] = f"REFUSED[{column}]"
        names[0x0C0 + 4 * column] = f"LATE[{column}]"
    for source in range(12):
        names[0x140 + 4 * source] = f"CORRECTED[{source}]"
        names[0x180 + 4 * source] = f"UNCORRECTABLE[{source}]"
    return names


COUNTER_NAMES = counter_names()
COUNTER_ADDRESSES = sorted(COUNTER_NAMES)


def variant_has_scrubber():
    return os.environ.get("KHB_SCRUBBER", "1") == "1"


def variant_is_triplicated():
    return os.environ.get("KHB_TRIPLICATE", "1") == "1"


class ExpiryProbe(Component):
    def __init__(self, dut):
        self.handles = []
        copies = 3 if variant_is_triplicated() else 1
        try:
            for copy in range(copies):
                self.handles.append(dut.u_timebase.u_expiry_ptr.copy[copy])
        except (AttributeError, IndexError):
            self.handles = []
        self.last = None
        self.horizon = None
        self.listeners = []

    def on_reset(self):
        self.last = None
        self.horizon = None

    def sample(self):
        bench = self.bench
        if not self.handles or bench.in_reset:
            return

        # majority of the copies, so an upset copy is not taken for a move
        values = [int(handle.value) for handle in self.handles]
        value = max(set(values), key=values.count)
        if self.last is not None and value != self.last:
            for _ in range((value - self.last) % NUM_SLOTS):
                for listener in self.listeners:
                    listener(bench.cycle - 1)
        self.last = value
        self.horizon = bench.cycle - 1


class HeldProbe(Component):
    def __init__(self, dut):
        self.handle = None
        if os.environ.get("KHB_NETLIST", "0") != "1":
            try:
                self.handle = dut.u_release.held_count
            except AttributeError:
                self.handle = None
        self.last = None
        self.horizon = None
        self.listeners = []

    def on_reset(self):
        self.last = None
        self.horizon = None

    def sample(self):
        bench = self.bench
        if self.handle is None or bench.in_reset:
            return
        value = int(self.handle.value)
        if value != (0 if self.last is None else self.last):
            for listener in self.listeners:
                listener(bench.cycle - 1, value)
        self.last = value
        self.horizon = bench.cycle - 1


class PassProbe(Component):
    """Counts of the index walker's pass counter, which the model uses to place the walker."""

    def __init__(self, dut):
        self.handle = None
        # a netlist keeps no hierarchy, so the model then places the walker without its pass counts
        if variant_has_scrubber() and os.environ.get("KHB_NETLIST", "0") != "1":
            self.handle = dut.g_scrubber.u_scrubber.u_index_walker.u_walker.passes
        self.last = None
        self.listeners = []

    def on_reset(self):
        self.last = None

    def sample(self):
        if self.handle is None or self.bench.in_reset:
            return
        value = int(self.handle.value)
        if self.last is not None and value != self.last:
            for listener in self.listeners:
                listener(self.bench.cycle)
        self.last = value


class Environment:
    def __init__(self, dut, name, cycle_limit):
        self.dut = dut
        self.bench = Bench(dut, name, cycle_limit)
        self.random = self.bench.random
        self.log = dut._log
        self.columns = self.bench.add(ColumnSenders(dut))
        self.triggers = self.bench.add(TriggerSource(dut))
        self.receiver = self.bench.add(OutputReceiver(dut))
        self.apb = self.bench.add(ApbDriver(dut))
        self.expiry = self.bench.add(ExpiryProbe(dut))
        self.holds = self.bench.add(HeldProbe(dut))
        self.passes = self.bench.add(PassProbe(dut))
        self.events = EventParser(self.bench)
        self.service = ServiceParser(self.bench)
        self.timeline = PointerTimeline()
        self.model = None
        self.pending = []
        self.sequence = 0
        self.takes = []
        self.take_listeners = []
        self.trigger_results = []
        self.mismatches = []
        self.stop_on_mismatch = not os.environ.get("KHB_CONTINUE")
        self.fired = []
        self.latencies = []
        self.last_event_done = None
        self.quarantined = 0
        self.ever_quarantined = 0
        self.status_time = None
        self.restores = []
        self.last_event_word = 0
        self.trace = bool(os.environ.get("KHB_TRACE"))
        self.observe_expiry = True
        self.output_flows = False
        self.moves = []
        self.hold_changes = []
        self.unpredictable = {}

        self.expiry.listeners.append(self._expiry_advanced)
        self.holds.listeners.append(self._held_changed)
        self.passes.listeners.append(self._pass_ended)
        self.columns.send_listeners.append(self._sent)
        self.columns.take_listeners.append(self._taken)
        self.triggers.listeners.append(self._triggered)
        self.apb.listeners.append(self._apb_done)
        self.receiver.event.listeners.append(self._event_word)
        self.receiver.service.listeners.append(self._service_word)
        self.receiver.credit_listeners.append(self._credit)
        self.bench.reset_hooks.append(self._reset)
        self.bench.ready_hooks.append(self._ready)
        self.bench.cycle_hooks.append(self._dispatch)
        self.events.listeners.append(self._event_done)
        self.bench.failure_hooks.append(self._diagnose)

    # time
    def now(self, cycle=None):
        cycle = self.bench.cycle if cycle is None else cycle
        return cycle - self.bench.origin

    def crossing_cycle(self, crossing_since_reset, phase=0):
        return self.bench.origin + crossing_since_reset * PHASES + phase

    def crossings_since_reset(self, cycle):
        return (cycle - self.bench.origin) // PHASES

    async def start(self, wait_ready=True):
        await self.bench.start(wait_ready=wait_ready)

    # model inputs wait until their cycle is complete, because a take shows on
    # column_credit one cycle later and the model wants them in time order
    def post(self, cycle, action, *arguments):
        self.pending.append((cycle, self.sequence, action, arguments))
        self.sequence += 1

    def _dispatch(self, flush=False, force=False):
        if self.bench.origin is None or self.bench.in_reset and not (flush or force):
            return
        if self.model is None:
            self.model = KhbModel(scrubber=variant_has_scrubber())
            self.model.output_flows = self.output_flows
            if self.observe_expiry:
                self.model.monitor_expiry()
                if self.holds.handle is not None:
                    self.model.monitor_holds()
            if self.passes.handle is not None:
                self.model.monitor_index_passes()

        # holds go in ahead of the expiry moves, because the move of a hold already returns no usage
        if self.observe_expiry and self.holds.handle is not None:
            for cycle, count in self.hold_changes:
                self.model.held_changed(self.now(cycle), count)
            if self.holds.horizon is not None:
                self.model.holds_reported(self.now(self.holds.horizon))
        self.hold_changes = []

        # expiry moves go in ahead of the other inputs, because a take sees a move one cycle after it
        horizon = self.expiry.horizon if self.observe_expiry and self.expiry.handles else None
        for cycle in self.moves:
            self.model.expiry_advanced(self.now(cycle), ahead=True)
        self.moves = []
        if horizon is not None:
            self.model.expiry_reported(self.now(horizon))
        if not self.pending:
            return

        # an input waits until the moves up to the cycle after it are known, because a take sees them
        cutoff = self.bench.cycle if flush or force else self.bench.cycle - 1
        if horizon is not None and not force:
            cutoff = min(cutoff, horizon - 1)
        due = sorted(entry for entry in self.pending if entry[0] <= cutoff)
        if not due:
            return
        self.pending = [entry for entry in self.pending if entry[0] > cutoff]
        for cycle, _, action, arguments in due:
            action(self.now(cycle), *arguments)

    def _collect(self, messages):
        for message in messages:
            if message not in self.mismatches:
                self.mismatches.append(message)
                self.log.error("model mismatch: %s", message)
        if messages and self.stop_on_mismatch:
            self.bench.fail(f"model mismatch: {messages[0]}")

    def _reset(self):
        if self.model is not None:
            self._dispatch(force=True)
            self._collect(self.model.errors)
        self.pending = []
        self.moves = []
        self.hold_changes = []
        self.model = None
        self.timeline = PointerTimeline()
        self.quarantined = 0
        self.status_time = None
        self.last_event_done = None
        self.fired = []
        self.events.reset()

    # inputs driven in the first cycle with ready high already meet it, so the rise goes ahead of them
    def _ready(self):
        self.pending.append((self.bench.cycle, -1, lambda time: self.model.ready(time), ()))

    # the usage return of a release is free within a window, and the pointer copy lets the model pin it
    def _expiry_advanced(self, cycle):
        if self.trace:
            self.log.info("expiry advanced at the end of cycle %d", cycle - self.bench.origin)
        if self.observe_expiry:
            self.moves.append(cycle)

    def _held_changed(self, cycle, count):
        if self.trace:
            self.log.info("held crossings %d at the end of cycle %d", count, cycle - self.bench.origin)
        if self.observe_expiry:
            self.hold_changes.append((cycle, count))

    def _pass_ended(self, cycle):
        self.post(cycle, lambda time: self.model.index_pass_ended(time))

    def _sent(self, sent):
        self.post(sent.cycle, self._model_send, sent)

    def _model_send(self, time, sent):
        self.model.send(time, sent.column, sent.record, sent.with_credit)

    def _taken(self, sent):
        self.post(sent.take_cycle, self._model_take, sent)

    def _model_take(self, time, sent):
        take = self.model.take(time, sent.column, sent.record)
        self.takes.append(take)
        for listener in self.take_listeners:
            listener(sent.take_cycle, take)
        if self.trace:
            self.log.info("take %s", take)

    def _triggered(self, fired):
        crossing = self.crossings_since_reset(fired.cycle)
        fired.trigger_crossing = self.timeline.trigger_pointer(crossing)
        fired.window = self.timeline.window_in_force(crossing)
        self.post(fired.cycle, self._model_trigger, fired)

    def _model_trigger(self, time, fired):
        result = self.model.trigger(time, fired.tag)
        self.trigger_results.append(result)
        if self.trace:
            self.log.info("trigger tag %d cycle %d: %s", fired.tag, fired.cycle, result)
        if result.outcome != TriggerOutcome.LOST:
            self.fired.append(fired)

    def _apb_done(self, access):
        if access.write and not access.error:
            time = self.now(access.complete_cycle)
            if access.address == ADDRESS_LATENCY:
                self.timeline.latency_write(time, access.data)
            if access.address == ADDRESS_WINDOW:
                self.timeline.window_write(time, access.data)
        self.post(access.value_cycle, self._model_apb, access)

    def _model_apb(self, time, access):
        if access.write:
            expected_error = bool(self.model.apb_write(time, access.address, access.data))
            if expected_error != access.error:
                self._collect([f"APB write {access.address:#05x} = {access.data:#x}: PSLVERR {int(access.error)}, "
                               f"expected {int(expected_error)}"])
            return
        if access.address == ADDRESS_STATUS and not access.error:
            self._quarantine_seen(time, (access.read_data >> 4) & 0xF)
        expected = self.model.apb_read(time, access.address)
        if expected is None:
            if not access.error:
                self._collect([f"APB read {access.address:#05x}: no PSLVERR"])
        elif access.error:
            self._collect([f"APB read {access.address:#05x}: PSLVERR"])
        elif access.read_data not in expected:
            note = self._overdue_note(time) if access.address == ADDRESS_STATUS else ""
            self._collect([f"APB read {access.address:#05x} = {access.read_data:#x}, expected {expected}{note}"])
        elif ADDRESS_REFUSED <= access.address < ADDRESS_REFUSED + 4 * NUM_COLUMNS:
            self.model.refusals_seen(time, (access.address - ADDRESS_REFUSED) // 4, access.read_data)

    def _overdue_note(self, time):
        notes = []
        for bank in range(4):
            if self.model.quarantined >> bank & 1:
                latest = self.model.restore_window(bank)[1]
                if latest is not None and time > latest:
                    notes.append(f"bank {bank} due back in service by cycle {latest}")
        return f" ({', '.join(notes)})" if notes else ""

    def _quarantine_seen(self, time, mask):
        # quarantine timing belongs to the design, so the model places it between two STATUS reads
        since = 0 if self.status_time is None else self.status_time
        self.status_time = time
        for bank in range(4):
            bit = 1 << bank
            if mask & bit and not self.quarantined & bit:
                relaxed = self.model.bank_quarantined(time, bank, since)
                for take in relaxed:
                    self.unpredictable.setdefault(ADDRESS_REFUSED + 4 * take.column,
                                                  f"a record taken as bank {bank} left service may be refused")
                if relaxed:
                    cocotb.start_soon(self._read_refusals(sorted({take.column for take in relaxed})))
            elif self.quarantined & bit and not mask & bit:
                self.restores.append((bank, time, self.model.restore_window(bank)))
                self.model.bank_restored(time, bank, since)
        self.quarantined = mask
        self.ever_quarantined |= mask

    # the counters usually show that none of those records was refused, which settles them
    async def _read_refusals(self, columns):
        await self.bench.cycles(COUNTER_SETTLE_CYCLES)
        for column in columns:
            if self.bench.in_reset:
                return
            await self.read(ADDRESS_REFUSED + 4 * column)

    async def poll_status(self, crossings=8):
        while True:
            await self.bench.wait_crossings(crossings)
            if not self.bench.in_reset and not self.apb.busy():
                await self.read(ADDRESS_STATUS)

    def _credit(self, channel):
        self.post(self.bench.cycle, lambda time: self.model.output_credit(time, channel))

    def _event_word(self, data, cycle):
        self.last_event_word = cycle
        self.events.word(data, cycle)
        self.post(cycle, self._model_word, CHANNEL_EVENT, data)

    def _service_word(self, data, cycle):
        self.service.word(data, cycle)
        self.post(cycle, self._model_word, CHANNEL_SERVICE, data)

    def _model_word(self, time, channel, data):
        self._collect(self.model.output_word(time, channel, data))

    def upset(self, memory, index, bits, source, slot=None, miscorrected=False, undetected=False):
        def tell(time):
            if hasattr(self.model, "upset"):
                self.model.upset(time, memory, index, bits, slot=slot, miscorrected=miscorrected,
                                 undetected=undetected)
            else:
                self.model.upset_deposited(time, source, len(bits) > 1)

        self.post(self.bench.cycle, tell)

    def _diagnose(self):
        bench = self.bench
        log = self.log
        log.info("state at failure: cycle %d, crossing %s since reset, phase %s, ready %s (rose %s)",
                 bench.cycle, None if bench.origin is None else self.crossings_since_reset(bench.cycle),
                 bench.phase, bench.ready, bench.ready_rise)
        log.info("fired %d triggers, last %s", len(self.triggers.fired), self.triggers.fired[-3:])
        log.info("model trigger results (last 3) %s", self.trigger_results[-3:])
        log.info("takes %d, last %s", len(self.takes), self.takes[-3:])
        log.info("words: event %d, service %d, events parsed %d, in event %s",
                 self.receiver.event.words, self.receiver.service.words, len(self.events.events),
                 self.events.in_event())
        for event in self.events.events[-4:]:
            log.info("event tag %d crossing %d window %d: header %d, summary %s, done %s, %d records",
                     event.tag, event.header.crossing, event.header.window, event.header_cycle,
                     event.summary_cycle, event.done_cycle, len(event.records))
        if self.model is not None:
            events, service = self.model.outstanding()
            log.info("model outstanding: events %s, service %s", events[:3], service[:3])

    # header latency from the cycle the last crossing of the window reached the trigger pointer
    def _event_done(self, event):
        if self.trace:
            self.log.info("event tag %d crossing %d: header %d, summary %d, done %d, %d records", event.tag,
                          event.header.crossing, event.header_cycle, event.summary_cycle, event.done_cycle,
                          len(event.records))
        candidates = [fired for fired in self.fired if fired.tag == event.tag and not getattr(fired, "matched", False)]
        if not candidates:
            return
        fired = candidates[0]
        fired.matched = True
        last = fired.trigger_crossing + fired.window - 1
        reached = self.timeline.reached(last)
        if reached is None:
            return
        reach_cycle = self.crossing_cycle(reached)
        start = reach_cycle
        if self.last_event_done is not None:
            start = max(start, self.last_event_done + 1)
        self.latencies.append((event.tag, event.header_cycle - reach_cycle, event.header_cycle - start))
        self.last_event_done = event.done_cycle

    def latency_summary(self):
        if not self.latencies:
            return 0, 0
        return max(raw for _, raw, _ in self.latencies), max(own for _, _, own in self.latencies)

    # register access
    # the model sees the access before the test looks at it, so its own message comes first. The two
    # extra cycles let the expiry moves up to the cycle after the access reach the model first.
    async def _settled(self, access):
        if access.complete_cycle is not None and not self.bench.in_reset and self.observe_expiry:
            await self.bench.cycles(2)
        self._dispatch(flush=True)
        return access

    async def write(self, address, data, not_before=0):
        return await self._settled(await self.apb.write(address, data, not_before))

    async def read(self, address, not_before=0):
        return await self._settled(await self.apb.read(address, not_before))

    async def configure(self, latency=None, window=None, threshold=None, quotas=None, scrub_interval=None,
                        settle=True):
        if latency is not None:
            await self.write(ADDRESS_LATENCY, latency)
        if window is not None:
            await self.write(ADDRESS_WINDOW, window)
        if threshold is not None:
            await self.write(ADDRESS_THRESHOLD, threshold)
        if scrub_interval is not None:
            await self.write(ADDRESS_SCRUB_INTERVAL, scrub_interval)
        if quotas is not None:
            for column, quota in quotas.items():
                await self.write(ADDRESS_QUOTA + 4 * column, quota)
        if settle:
            await self.bench.wait_crossings(2)

    # completion
    def counter(self, address):
        return self.model.counter(address, self.now())

    async def drain(self, limit, what="traffic drained"):
        def quiet():
            if not self.columns.idle() or self.triggers.pending() or self.apb.busy():
                return False
            if self.events.in_event() or self.pending:
                return False
            events, service = self.model.outstanding()
            if service:
                return False
            if not events:
                return True
            # a trigger whose acceptance is still open is settled lost once the link has been idle long enough
            open_only = all(event.outcome == TriggerOutcome.EITHER for event in events)
            idle = self.bench.cycle - self.last_event_word > IDLE_SETTLE_CYCLES and not self.receiver.event.withheld
            if open_only and idle:
                self.model.settle_open_triggers(max(self.now(self.bench.cycle - 2), self.model.now))
                return not self.model.outstanding()[0]
            return False

        await self.bench.wait_until(quiet, limit, what)

    def expect_unpredictable(self, addresses, reason):
        """States why the model gives only a range for these counters in this test."""
        for address in addresses:
            self.unpredictable[address] = reason

    async def check_counters(self, exact=True):
        # every read is compared with the model by _model_apb, here only the width of the model's range is judged
        if exact:
            await self.bench.cycles(COUNTER_SETTLE_CYCLES)
        await self.read(ADDRESS_STATUS)
        for address in COUNTER_ADDRESSES:
            access = await self.read(address)
            if access.complete_cycle is None or access.error:
                self._collect([f"{COUNTER_NAMES[address]} read at the end failed"])
                continue
            expected = self.model.counter(address, self.now(access.value_cycle))
            if expected.exact or not exact:
                continue
            reason = self.unpredictable.get(address)
            if reason is None:
                self._collect([f"{COUNTER_NAMES[address]} = {access.read_data}, the model allows "
                               f"{expected.low}..{expected.high} and the test gives no reason"])
            else:
                self.log.info("%s = %d within %d..%d, not exact because %s", COUNTER_NAMES[address],
                              access.read_data, expected.low, expected.high, reason)

    async def finish(self):
        if self.model is not None and not self.bench.in_reset:
            await self.check_counters()

        # an expiry move at the end of a cycle is seen one cycle later, so the model ends two cycles back
        await self.bench.cycles(3)
        if self.model is not None:
            self._collect(self.model.finish(max(self.now(self.bench.cycle - 2), self.model.now)))
        self.bench.check(not self.mismatches, f"{len(self.mismatches)} model mismatches")
