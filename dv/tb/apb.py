from collections import deque
from dataclasses import dataclass

from cocotb.triggers import Event

from bench import Component, Port

ADDRESS_READBACK = 0x020


@dataclass
class Access:
    write: bool
    address: int
    data: int = 0
    not_before: int = 0
    start_cycle: int | None = None
    access_cycle: int | None = None
    complete_cycle: int | None = None
    read_data: int | None = None
    error: bool | None = None
    value_cycle: int | None = None
    wait_cycles: int = 0
    done: Event | None = None


class ApbDriver(Component):
    IDLE = 0
    SETUP = 1
    ACCESS = 2

    # the hit buffer's port gives every read one wait state and lets only a READBACK write wait
    def __init__(self, dut, wait_limit=2000, hit_buffer_waits=True):
        self.dut = dut
        self.hit_buffer_waits = hit_buffer_waits
        self.psel = Port(dut.psel, 0)
        self.penable = Port(dut.penable, 0)
        self.pwrite = Port(dut.pwrite, 0)
        self.paddr = Port(dut.paddr, 0)
        self.pwdata = Port(dut.pwdata, 0)
        self.queue = deque()
        self.state = self.IDLE
        self.current = None
        self.wait_limit = wait_limit
        self.listeners = []
        self.completed = []

    def on_reset(self):
        # an access cut by reset is abandoned and reported as not completed
        if self.current is not None:
            self.current.done.set()
        self.current = None
        self.state = self.IDLE

    def submit(self, write, address, data=0, not_before=0):
        access = Access(write, address, data, not_before, done=Event())
        self.queue.append(access)
        return access

    async def write(self, address, data, not_before=0):
        access = self.submit(True, address, data, not_before)
        await access.done.wait()
        return access

    async def read(self, address, not_before=0):
        access = self.submit(False, address, 0, not_before)
        await access.done.wait()
        return access

    def busy(self):
        return self.current is not None or bool(self.queue)

    def drive(self):
        bench = self.bench
        if self.state == self.SETUP:
            self.state = self.ACCESS
            self.penable.set(1)
            return
        if self.state == self.ACCESS:
            return
        if self.queue and self.queue[0].not_before <= bench.cycle:
            access = self.queue.popleft()
            access.start_cycle = bench.cycle
            self.current = access
            self.state = self.SETUP
            self.psel.set(1)
            self.penable.set(0)
            self.pwrite.set(int(access.write))
            self.paddr.set(access.address)
            self.pwdata.set(access.data if access.write else 0)
            return
        self.psel.set(0)
        self.penable.set(0)

    def count_wait(self, access):
        access.wait_cycles += 1
        if access.wait_cycles > self.wait_limit:
            self.bench.fail(f"PREADY low for {access.wait_cycles} cycles at address {access.address:#05x}")

    def sample(self):
        bench = self.bench
        ready = int(self.dut.pready.value)
        if bench.in_reset:
            if ready:
                bench.fail("pready high while rst_n is low")
            return
        if self.state != self.ACCESS:
            return
        # reset cycles are not access cycles, so an access phase held through reset starts when it ends
        access = self.current
        first = access.access_cycle is None
        if first:
            access.access_cycle = bench.cycle

        # any wait on another block's port
        if not self.hit_buffer_waits:
            if not ready:
                self.count_wait(access)
                return

        # one wait state for every read
        elif not access.write:
            if first:
                if ready:
                    bench.fail(f"read of {access.address:#05x} completed in its first access cycle")
                return
            if not ready:
                bench.fail(f"PREADY low in the second access cycle of a read of {access.address:#05x}")

        # only a READBACK write may wait
        elif not ready:
            if access.address != ADDRESS_READBACK:
                bench.fail(f"PREADY low for a write to {access.address:#05x}")
            self.count_wait(access)
            return

        # a read of the hit buffer takes its value and response in its first access cycle
        access.complete_cycle = bench.cycle
        first_cycle_read = self.hit_buffer_waits and not access.write
        access.value_cycle = access.access_cycle if first_cycle_read else bench.cycle
        access.error = bool(int(self.dut.pslverr.value))
        if not access.write:
            access.read_data = int(self.dut.prdata.value)
        self.current = None
        self.state = self.IDLE
        self.completed.append(access)
        for listener in self.listeners:
            listener(access)
        access.done.set()
