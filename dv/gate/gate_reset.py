import cocotb

from bench import CLOCK_PERIOD_PS
from gate_start import CheckFailed, StartCheck, known
from scenario import ADDRESS_ID, ADDRESS_READBACK, ADDRESS_STATUS, ADDRESS_WINDOW, ID_VALUE
from words import (
    CHANNEL_SERVICE,
    COLUMN_CREDITS,
    NUM_COLUMNS,
    OUTPUT_CREDITS,
    SERVICE_READBACK,
    WORD_SERVICE,
    decode_service,
    reserved_bits,
    word_type,
)

CONTROL_OUTPUTS = ("ready", "column_credit", "out_valid", "out_channel", "pready", "pslverr")
# out_channel is not defined in reset
RESET_VALUES = {"ready": 0, "column_credit": 0, "out_valid": 0, "pready": 0, "pslverr": 0}
INPUTS = ("rst_n", "column_valid", "column_record", "trigger_valid", "trigger_tag", "out_credit_event",
          "out_credit_service", "psel", "penable", "pwrite", "paddr", "pwdata")

RESET_CYCLES = 16
READY_LIMIT = 2048
CYCLES_AFTER_READY = 512
STATUS_INTERVAL = 64
ADDRESS_UNMAPPED = 0x008
READBACK_DELAY = 16
WINDOW_WRITTEN = 2


class ResetCheck(StartCheck):
    def __init__(self, dut):
        super().__init__(dut, CLOCK_PERIOD_PS, RESET_CYCLES, CONTROL_OUTPUTS, INPUTS, RESET_VALUES,
                         address_id=ADDRESS_ID, id_value=ID_VALUE, address_unmapped=ADDRESS_UNMAPPED,
                         read_wait=True, address_readback=ADDRESS_READBACK)
        self.credits_due = [0, 0]
        self.service_words = []
        self.readback_queued = False

        # a configuration write and its read while the banks relink
        self.submit(True, ADDRESS_WINDOW, WINDOW_WRITTEN)
        self.submit(False, ADDRESS_WINDOW, expected=WINDOW_WRITTEN)

    def drive_links(self):
        for channel, port in ((0, self.dut.out_credit_event), (1, self.dut.out_credit_service)):
            pulse = int(self.credits_due[channel] > 0)
            self.credits_due[channel] -= pulse
            port.value = pulse

    def check_running(self, values):
        after = self.after
        if self.watch_ready(values["ready"]):
            self.credits_due = [OUTPUT_CREDITS, OUTPUT_CREDITS]

        # start-up credit grant, then no credit because no record is sent
        granting = self.ready_rise is not None and 1 <= after - self.ready_rise <= COLUMN_CREDITS
        expected = (1 << NUM_COLUMNS) - 1 if granting else 0
        if values["column_credit"] != expected:
            self.fail(f"column_credit {values['column_credit']:#06x}, expected {expected:#06x}")

        # only the readback reply leaves
        if values["out_valid"]:
            if self.ready_rise is None:
                self.fail("output word while ready is low")
            data = self.dut.out_data.value
            if not known(data):
                self.fail(f"out_data {data} with out_valid")
            self.service_words.append((after, values["out_channel"], int(data)))

        if self.ready_rise is not None and after == self.ready_rise + READBACK_DELAY:
            self.submit(True, ADDRESS_READBACK, ADDRESS_ID)
            self.readback_queued = True
        closing = self.ready_rise is not None and after >= self.ready_rise + CYCLES_AFTER_READY
        if after % STATUS_INTERVAL == 0 and not closing:
            self.submit(False, ADDRESS_STATUS)

        self.sample_apb(values)

    def finished(self):
        if self.ready_rise is None and self.after >= READY_LIMIT:
            self.fail(f"ready not risen within {READY_LIMIT} cycles")
        return self.ready_rise is not None and self.after >= self.ready_rise + CYCLES_AFTER_READY

    def check_accesses(self):
        super().check_accesses()

        # bit 0 is ready, and reads next to the rise may see either value
        for access in self.completed:
            if access["address"] != ADDRESS_STATUS:
                continue
            distance = access["complete"] - self.ready_rise
            if abs(distance) > 2 and access["read_data"] & 1 != int(distance > 0):
                raise CheckFailed(f"STATUS {access['read_data']:#x} {distance} cycles from the rise of ready")
            if access["read_data"] & ~1:
                raise CheckFailed(f"STATUS {access['read_data']:#x} with an error or quarantine bit")

    def check_readback(self):
        if not self.readback_queued:
            raise CheckFailed("no readback was requested")
        if len(self.service_words) != 1:
            raise CheckFailed(f"{len(self.service_words)} output words, expected the one readback reply")
        cycle, channel, data = self.service_words[0]
        reply = decode_service(data)
        if channel != CHANNEL_SERVICE or word_type(data) != WORD_SERVICE or reserved_bits(data):
            raise CheckFailed(f"word {data:#018x} on channel {channel} in cycle {cycle} is no service word")
        if (reply.kind, reply.address, reply.data) != (SERVICE_READBACK, ADDRESS_ID, ID_VALUE):
            raise CheckFailed(f"readback reply {reply}, expected the ID value")


@cocotb.test()
async def reset_from_x(dut):
    check = ResetCheck(dut)
    await check.run()
    check.check_accesses()
    check.check_readback()
    dut._log.info("RESULT reset_from_x: unknown before the first edge %s, reset values in all %d reset cycles, "
                  "%s known in all %d cycles from the end of reset to %d cycles after ready rose (cycle %d), "
                  "%d APB reads with one wait cycle and %d writes checked",
                  ", ".join(check.unknown_at_start), RESET_CYCLES, ", ".join(CONTROL_OUTPUTS), check.checked,
                  CYCLES_AFTER_READY, check.ready_rise, sum(not access["write"] for access in check.completed),
                  sum(access["write"] for access in check.completed))
