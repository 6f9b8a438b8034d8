from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly

# the half period must be a whole picosecond
CLOCK_PERIOD_PS = 3126

CONTROL_OUTPUTS = ("ready", "in_credit_event", "in_credit_service", "out_valid", "pready", "pslverr")
INPUTS = ("rst_n", "in_ready", "in_valid", "in_channel", "in_data", "out_credit_event", "out_credit_service",
          "psel", "penable", "pwrite", "paddr", "pwdata")

# registers
ADDRESS_ID = 0x000
ADDRESS_STATUS = 0x004
ADDRESS_CONTROL = 0x008
ADDRESS_UNMAPPED = 0x010
ID_VALUE = 0x4B484301
COUNTERS = {
    0x040: "EVENTS",
    0x044: "RECORDS_IN",
    0x048: "CLUSTERS",
    0x04C: "RAW_FIELDS",
    0x050: "OVERFLOW_RECORDS",
    0x054: "EMPTY_FIELDS",
    0x058: "PAYLOAD_WORDS",
    0x05C: "FORMAT_ERRORS",
    0x060: "OVERFLOW_ERRORS",
    0x064: "PARITY_ERRORS",
    0x068: "CREDIT_ERRORS",
    0x06C: "VOTE_DISAGREEMENTS",
}
STATUS_READY = 1 << 0
STATUS_STARTED = 1 << 5
STATUS_COMPRESSED = 1 << 6

# link words
CHANNEL_EVENT = 0
CHANNEL_SERVICE = 1
LINK_CREDITS = 8
SUMMARY_COMPRESSED_BIT = 50


def word(word_type, body):
    return (word_type << 62) | body


HEADER = word(1, (0x5A << 54) | (0x123 << 45) | (3 << 43))
SUMMARY = word(2, (0x5A << 54) | 0x8001)
SERVICE = word(3, (1 << 60) | (ADDRESS_CONTROL << 48) | 0x1)

# schedule in cycles after reset
RESET_CYCLES = 16
READY_LATEST = 2
IN_READY_RISE = 8
SEND_AT = IN_READY_RISE + 12
SETTLED = 100
IN_READY_FALL = 120
IN_READY_RISE_AGAIN = 126
STATUS_WHILE_LOW = IN_READY_FALL + 2
END = IN_READY_RISE_AGAIN + 48
RETURN_DELAY = 4


def known(value):
    return set(str(value)) <= {"0", "1"}


class CheckFailed(AssertionError):
    pass


class ResetCheck:
    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.cycle = 0
        self.after = None
        self.ready_rise = None
        self.unknown_at_start = []
        self.checked = 0

        # apb
        self.accesses = deque()
        self.access = None
        self.access_stage = None
        self.completed = []

        # input link, as its sender sees it
        self.in_ready = 0
        self.held_credits = [0, 0]
        self.credit_cycles = [[], []]
        self.to_send = deque()
        self.sent = [[], []]

        # output link, as its receiver sees it
        self.returns = [deque(), deque()]
        self.returned = [0, 0]
        self.usable = [0, 0]
        self.received = [[], []]

    def fail(self, message):
        where = f"reset cycle {self.cycle}" if self.after is None else f"cycle {self.after} after reset"
        raise CheckFailed(f"{where}: {message}")

    # apb
    def submit(self, write, address, data=0, expected=None):
        self.accesses.append({"write": write, "address": address, "data": data, "expected": expected})

    def drive_apb(self):
        dut = self.dut
        if self.access_stage == "setup":
            self.access_stage = "access"
            dut.penable.value = 1
            return
        if self.access_stage == "access":
            return
        if self.accesses:
            self.access = self.accesses.popleft()
            self.access["start"] = self.after
            self.access_stage = "setup"
            dut.psel.value = 1
            dut.penable.value = 0
            dut.pwrite.value = int(self.access["write"])
            dut.paddr.value = self.access["address"]
            dut.pwdata.value = self.access["data"]
            return
        dut.psel.value = 0
        dut.penable.value = 0

    def sample_apb(self, values):
        if self.access_stage != "access" or values["pready"] == 0:
            return
        access = self.access
        access["complete"] = self.after
        access["error"] = values["pslverr"]
        if not access["write"]:
            data = self.dut.prdata.value
            if not known(data):
                self.fail(f"prdata {data} at the end of the read of {access['address']:#05x}")
            access["read_data"] = int(data)
        self.completed.append(access)
        self.access = None
        self.access_stage = None

    # input link
    def drive_input(self):
        dut = self.dut
        after = self.after
        if after == IN_READY_RISE or after == IN_READY_RISE_AGAIN:
            self.in_ready = 1
        if after == IN_READY_FALL:
            self.in_ready = 0
        dut.in_ready.value = self.in_ready

        # the sender zeroes its credits while in_ready is low
        if not self.in_ready:
            self.held_credits = [0, 0]
        if after == SEND_AT:
            self.to_send.extend([(CHANNEL_SERVICE, SERVICE), (CHANNEL_EVENT, HEADER), (CHANNEL_EVENT, SUMMARY)])

        dut.in_valid.value = 0
        if self.in_ready and self.to_send:
            channel, data = self.to_send[0]
            if self.held_credits[channel] > 0:
                self.to_send.popleft()
                self.held_credits[channel] -= 1
                self.sent[channel].append(data)
                dut.in_valid.value = 1
                dut.in_channel.value = channel
                dut.in_data.value = data

    def sample_input(self, values):
        for channel, name in ((CHANNEL_EVENT, "in_credit_event"), (CHANNEL_SERVICE, "in_credit_service")):
            if values[name]:
                self.credit_cycles[channel].append(self.after)
                if self.in_ready:
                    self.held_credits[channel] += 1
                if self.held_credits[channel] > LINK_CREDITS:
                    self.fail(f"{name} grants a credit past {LINK_CREDITS}")

    # output link
    def drive_output(self):
        dut = self.dut
        self.usable = list(self.returned)
        for channel, port in ((CHANNEL_EVENT, dut.out_credit_event), (CHANNEL_SERVICE, dut.out_credit_service)):
            due = self.returns[channel]
            pulse = bool(due) and due[0] <= self.after
            if pulse:
                due.popleft()
                self.returned[channel] += 1
            port.value = int(pulse)

    def sample_output(self, values):
        if not values["out_valid"]:
            return
        if self.ready_rise is None:
            self.fail("output word while ready is low")
        channel = self.dut.out_channel.value
        data = self.dut.out_data.value
        if not known(channel) or not known(data):
            self.fail(f"out_channel {channel} and out_data {data} with out_valid")
        channel = int(channel)
        self.received[channel].append(int(data))
        if len(self.received[channel]) > self.usable[channel]:
            self.fail(f"word on channel {channel} without a credit")
        self.returns[channel].append(self.after + RETURN_DELAY)

    # per cycle
    def drive(self):
        if self.after is not None:
            self.drive_apb()
            self.drive_input()
            self.drive_output()

    def sample(self):
        values = {}
        for name in CONTROL_OUTPUTS:
            value = getattr(self.dut, name).value
            if not known(value):
                self.fail(f"{name} is {value}")
            values[name] = int(value)
        self.checked += 1
        return values

    def check_reset(self):
        for name in CONTROL_OUTPUTS:
            value = getattr(self.dut, name).value
            if not known(value) or int(value) != 0:
                self.fail(f"{name} is {value} in reset, expected 0")

    def check_running(self, values):
        after = self.after
        if values["ready"] and self.ready_rise is None:
            if after == 0:
                self.fail("ready is high in the first cycle after reset")
            self.ready_rise = after
            self.log.info("ready rose in cycle %d after reset", after)
            for channel in (CHANNEL_EVENT, CHANNEL_SERVICE):
                self.returns[channel].extend(after + 1 + step for step in range(LINK_CREDITS))
        if self.ready_rise is None and after >= READY_LATEST:
            self.fail(f"ready still low {after} cycles after reset")
        if self.ready_rise is not None and not values["ready"]:
            self.fail("ready fell")

        if after == SETTLED:
            self.submit(False, ADDRESS_STATUS, expected=STATUS_READY | STATUS_STARTED | STATUS_COMPRESSED)
            self.submit(False, ADDRESS_CONTROL, expected=1)
        if after == STATUS_WHILE_LOW:
            self.submit(False, ADDRESS_STATUS, expected=STATUS_READY | STATUS_COMPRESSED)
        if after == IN_READY_RISE_AGAIN + 2 * LINK_CREDITS:
            self.submit(False, ADDRESS_STATUS, expected=STATUS_READY | STATUS_STARTED | STATUS_COMPRESSED)
            for address, name in COUNTERS.items():
                self.submit(False, address, expected=1 if name == "EVENTS" else 0)

        self.sample_input(values)
        self.sample_output(values)
        self.sample_apb(values)

    async def run(self):
        dut = self.dut
        for name in INPUTS:
            getattr(dut, name).value = Immediate(0)
        dut.clk.value = Immediate(0)
        Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False)

        # before the first edge the registers must still be unknown, or the start from X is not real
        await ReadOnly()
        self.unknown_at_start = [name for name in CONTROL_OUTPUTS if not known(getattr(dut, name).value)]
        if "ready" not in self.unknown_at_start:
            self.fail(f"ready is {dut.ready.value} before the first clock edge")

        # first access in the first cycle after reset
        self.submit(False, ADDRESS_ID, expected=ID_VALUE)
        self.submit(False, ADDRESS_UNMAPPED)

        while True:
            await FallingEdge(dut.clk)
            if self.cycle == RESET_CYCLES:
                dut.rst_n.value = 1
                self.after = 0
            self.drive()
            await ReadOnly()

            # rst_n is low from time zero, so every reset cycle follows an edge in reset
            if self.after is None:
                self.check_reset()
            else:
                self.check_running(self.sample())
                if self.after >= END and self.access is None and not self.accesses:
                    break
                self.after += 1
            self.cycle += 1

    def check_credits(self):
        # each start grants one credit per channel in each of the eight cycles after the first cycle with
        # in_ready high, and each word popped afterwards returns one more
        for channel, name in ((CHANNEL_EVENT, "in_credit_event"), (CHANNEL_SERVICE, "in_credit_service")):
            cycles = self.credit_cycles[channel]
            early = [cycle for cycle in cycles if cycle <= IN_READY_RISE]
            if early:
                raise CheckFailed(f"{name} before in_ready rose, in cycles {early}")
            for rise, end in ((IN_READY_RISE, SEND_AT), (IN_READY_RISE_AGAIN, self.after + 1)):
                grant = [cycle for cycle in cycles if rise < cycle < end]
                expected = list(range(rise + 1, rise + 1 + LINK_CREDITS))
                if grant != expected:
                    raise CheckFailed(f"{name} in cycles {grant} after in_ready rose in cycle {rise}, "
                                      f"expected {expected}")
            returned = [cycle for cycle in cycles if SEND_AT <= cycle <= IN_READY_FALL]
            if len(returned) != len(self.sent[channel]):
                raise CheckFailed(f"{name} returned {len(returned)} credits for {len(self.sent[channel])} words")
            idle = [cycle for cycle in cycles if IN_READY_FALL < cycle <= IN_READY_RISE_AGAIN]
            if idle:
                raise CheckFailed(f"{name} while in_ready was low, in cycles {idle}")

    def check_words(self):
        if self.to_send:
            raise CheckFailed(f"{len(self.to_send)} input words never got a credit")
        if self.received[CHANNEL_SERVICE] != [SERVICE]:
            raise CheckFailed(f"service channel carried {[hex(data) for data in self.received[CHANNEL_SERVICE]]}, "
                              f"expected {SERVICE:#018x} unchanged")
        expected = [HEADER, SUMMARY | (1 << SUMMARY_COMPRESSED_BIT)]
        if self.received[CHANNEL_EVENT] != expected:
            raise CheckFailed(f"event channel carried {[hex(data) for data in self.received[CHANNEL_EVENT]]}, "
                              f"expected {[hex(data) for data in expected]}")

    def check_accesses(self):
        if self.access is not None or self.accesses:
            raise CheckFailed("an APB access did not complete")
        first = self.completed[0]
        if first["address"] != ADDRESS_ID or first["start"] != 0 or first["complete"] != 1:
            raise CheckFailed(f"first ID read started {first['start']} and completed {first['complete']}, "
                              "expected 0 and 1")
        for access in self.completed:
            address = access["address"]
            error_expected = address == ADDRESS_UNMAPPED
            if access["error"] != error_expected:
                raise CheckFailed(f"access to {address:#05x} completed with PSLVERR {access['error']}")
            expected = access["expected"]
            if expected is not None and access["read_data"] != expected:
                raise CheckFailed(f"{address:#05x} read {access['read_data']:#x} in cycle {access['complete']}, "
                                  f"expected {expected:#x}")


@cocotb.test()
async def reset_from_x(dut):
    check = ResetCheck(dut)
    await check.run()
    check.check_accesses()
    check.check_credits()
    check.check_words()
    dut._log.info("RESULT reset_from_x: unknown before the first edge %s, all zero in %d reset cycles, "
                  "%s known in all %d cycles after reset, ready from cycle %d, two credit starts, "
                  "one service word and one empty event passed, %d APB accesses checked",
                  ", ".join(check.unknown_at_start), RESET_CYCLES, ", ".join(CONTROL_OUTPUTS), check.checked,
                  check.ready_rise, len(check.completed))
