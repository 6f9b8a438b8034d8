from collections import deque

from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly


def known(value):
    return set(str(value)) <= {"0", "1"}


class CheckFailed(AssertionError):
    pass


class StartCheck:
    """A netlist started from X, held in reset, then run with one APB master and the links of a subclass."""

    def __init__(self, dut, clock_period_ps, reset_cycles, control_outputs, inputs, reset_values, address_id,
                 id_value, address_unmapped, read_wait=False, address_readback=None):
        self.dut = dut
        self.log = dut._log
        self.clock_period_ps = clock_period_ps
        self.reset_cycles = reset_cycles
        self.control_outputs = control_outputs
        self.inputs = inputs
        self.reset_values = reset_values
        self.address_id = address_id
        self.address_unmapped = address_unmapped
        self.read_wait = read_wait
        self.address_readback = address_readback
        self.cycle = 0
        self.after = None
        self.ready_rise = None
        self.unknown_at_start = []
        self.checked = 0

        # apb, with the first access in the first cycle after reset
        self.accesses = deque()
        self.access = None
        self.access_stage = None
        self.completed = []
        self.submit(False, address_id, expected=id_value)
        self.submit(False, address_unmapped)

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
        if self.access_stage != "access":
            return
        access = self.access
        first = "access" not in access
        if first:
            access["access"] = self.after
        if self.read_wait:
            self.check_wait(access, first, values["pready"])
        if values["pready"] == 0:
            return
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

    # a read waits one cycle, and only a READBACK write may wait, for room in the reply queue
    def check_wait(self, access, first, ready):
        address = access["address"]
        if not access["write"]:
            if first and ready:
                self.fail(f"read of {address:#05x} completed in its first access cycle")
            if not first and not ready:
                self.fail(f"pready low in the second access cycle of the read of {address:#05x}")
        elif not ready and address != self.address_readback:
            self.fail(f"pready low in the first access cycle of the write to {address:#05x}")

    # per cycle
    def sample(self):
        values = {}
        for name in self.control_outputs:
            value = getattr(self.dut, name).value
            if not known(value):
                self.fail(f"{name} is {value}")
            values[name] = int(value)
        self.checked += 1
        return values

    def check_reset(self):
        for name, expected in self.reset_values.items():
            value = getattr(self.dut, name).value
            if not known(value) or int(value) != expected:
                self.fail(f"{name} is {value} in reset, expected {expected}")

    def watch_ready(self, ready):
        rose = bool(ready) and self.ready_rise is None
        if rose:
            self.ready_rise = self.after
            self.log.info("ready rose in cycle %d after reset", self.after)
        if self.ready_rise is not None and not ready:
            self.fail("ready fell")
        return rose

    async def run(self):
        dut = self.dut
        for name in self.inputs:
            getattr(dut, name).value = Immediate(0)
        dut.clk.value = Immediate(0)
        Clock(dut.clk, self.clock_period_ps, unit="ps").start(start_high=False)

        # before the first edge the registers must still be unknown, or the start from X is not real
        await ReadOnly()
        self.unknown_at_start = [name for name in self.control_outputs if not known(getattr(dut, name).value)]
        if "ready" not in self.unknown_at_start:
            self.fail(f"ready is {dut.ready.value} before the first clock edge")

        while True:
            await FallingEdge(dut.clk)
            if self.cycle == self.reset_cycles:
                dut.rst_n.value = 1
                self.after = 0
            if self.after is not None:
                self.drive_apb()
                self.drive_links()
            await ReadOnly()

            # rst_n is low from time zero, so every reset cycle follows an edge in reset
            if self.after is None:
                self.check_reset()
            else:
                self.check_running(self.sample())
                if self.finished() and self.access is None and not self.accesses:
                    break
                self.after += 1
            self.cycle += 1

    def check_accesses(self):
        if self.access is not None or self.accesses:
            raise CheckFailed("an APB access did not complete")
        first = self.completed[0]
        complete = 2 if self.read_wait else 1
        if first["address"] != self.address_id or first["start"] != 0 or first["complete"] != complete:
            raise CheckFailed(f"first ID read started {first['start']} and completed {first['complete']}, "
                              f"expected 0 and {complete}")
        for access in self.completed:
            address = access["address"]
            if access["error"] != (address == self.address_unmapped):
                raise CheckFailed(f"access to {address:#05x} completed with PSLVERR {access['error']}")
            expected = access["expected"]
            if expected is not None and access["read_data"] != expected:
                raise CheckFailed(f"{address:#05x} read {access['read_data']:#x} in cycle {access['complete']}, "
                                  f"expected {expected:#x}")
