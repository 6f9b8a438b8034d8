from collections import deque

import cocotb

from gate_start import CheckFailed, StartCheck, known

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


class ResetCheck(StartCheck):
    def __init__(self, dut):
        super().__init__(dut, CLOCK_PERIOD_PS, RESET_CYCLES, CONTROL_OUTPUTS, INPUTS,
                         dict.fromkeys(CONTROL_OUTPUTS, 0), address_id=ADDRESS_ID, id_value=ID_VALUE,
                         address_unmapped=ADDRESS_UNMAPPED)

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

    def drive_links(self):
        self.drive_input()
        self.drive_output()

    def check_running(self, values):
        after = self.after
        if values["ready"] and self.ready_rise is None and after == 0:
            self.fail("ready is high in the first cycle after reset")
        if self.watch_ready(values["ready"]):
            for channel in (CHANNEL_EVENT, CHANNEL_SERVICE):
                self.returns[channel].extend(after + 1 + step for step in range(LINK_CREDITS))
        if self.ready_rise is None and after >= READY_LATEST:
            self.fail(f"ready still low {after} cycles after reset")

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

    def finished(self):
        return self.after >= END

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
