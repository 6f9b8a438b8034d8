from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly

from bench import CLOCK_PERIOD_PS, CheckFailed
from scenario import ADDRESS_ID, ADDRESS_READBACK, ADDRESS_STATUS, ID_VALUE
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


def known(value):
    return set(str(value)) <= {"0", "1"}


class ResetCheck:
    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.cycle = 0
        self.after = None
        self.ready_rise = None
        self.accesses = deque()
        self.access = None
        self.access_stage = None
        self.completed = []
        self.credits_due = [0, 0]
        self.service_words = []
        self.readback_queued = False
        self.checked = 0
        self.unknown_at_start = []

    def fail(self, message):
        where = f"reset cycle {self.cycle}" if self.after is None else f"cycle {self.after} after reset"
        raise CheckFailed(f"{where}: {message}")

    # apb
    def submit(self, write, address, data=0):
        self.accesses.append({"write": write, "address": address, "data": data})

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

    # per cycle
    def drive(self):
        dut = self.dut
        if self.after is not None:
            self.drive_apb()
            for channel, port in ((0, dut.out_credit_event), (1, dut.out_credit_service)):
                pulse = int(self.credits_due[channel] > 0)
                self.credits_due[channel] -= pulse
                port.value = pulse

    def sample(self):
        dut = self.dut
        values = {}
        for name in CONTROL_OUTPUTS:
            value = getattr(dut, name).value
            if not known(value):
                self.fail(f"{name} is {value}")
            values[name] = int(value)
        self.checked += 1
        return values

    def check_reset(self):
        for name, expected in RESET_VALUES.items():
            value = getattr(self.dut, name).value
            if not known(value) or int(value) != expected:
                self.fail(f"{name} is {value} in reset, expected {expected}")

    def check_running(self, values):
        after = self.after
        if values["ready"] and self.ready_rise is None:
            self.ready_rise = after
            self.credits_due = [OUTPUT_CREDITS, OUTPUT_CREDITS]
            self.log.info("ready rose in cycle %d after reset", after)
        if self.ready_rise is not None and not values["ready"]:
            self.fail("ready fell")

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
        self.submit(False, ADDRESS_ID)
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
                if self.ready_rise is None and self.after >= READY_LIMIT:
                    self.fail(f"ready not risen within {READY_LIMIT} cycles")
                ending = self.ready_rise is not None and self.after >= self.ready_rise + CYCLES_AFTER_READY
                if ending and self.access is None and not self.accesses:
                    break
                self.after += 1
            self.cycle += 1

    def check_accesses(self):
        expected = {ADDRESS_ID: ID_VALUE}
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
            if access["write"] or error_expected:
                continue
            if address in expected and access["read_data"] != expected[address]:
                raise CheckFailed(f"{address:#05x} read {access['read_data']:#x}, expected {expected[address]:#x}")
            if address == ADDRESS_STATUS:
                # bit 0 is ready, and reads next to the rise may see either value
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
                  "%s known in all %d cycles from the end of reset to %d cycles after ready rose (cycle %d)",
                  ", ".join(check.unknown_at_start), RESET_CYCLES, ", ".join(CONTROL_OUTPUTS), check.checked,
                  CYCLES_AFTER_READY, check.ready_rise)
