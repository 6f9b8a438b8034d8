import cocotb
from cluster_env import ClusterEnv
from cluster_stimulus import EventSource, clustered_hits, hit
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly
from khb_cluster_model import CONTEXT_RECORDS, service_word

# the half period must be a whole picosecond
CLOCK_PERIOD_PS = 3126
RESET_CYCLES = 8
CYCLE_LIMIT = 20000

INPUTS = ("rst_n", "in_ready", "in_valid", "in_channel", "in_data", "out_credit_event", "out_credit_service",
          "psel", "penable", "pwrite", "paddr", "pwdata")
CONTROL_OUTPUTS = ("ready", "in_credit_event", "in_credit_service", "out_valid", "pready", "pslverr")

LONG_EVENT = 70


def known(value):
    return set(str(value)) <= {"0", "1"}


class GateClusterEnv(ClusterEnv):
    def __init__(self, dut, limit):
        super().__init__(dut, limit=limit)
        self.unknown_at_start = []
        self.unknown_in_reset = set()

    # X reads as 0 while rst_n is low. After reset it reads as None, which the cycle loop rejects.
    def _read(self, name):
        value = getattr(self.dut, name).value
        if known(value):
            return int(value)
        if self.in_reset:
            self.unknown_in_reset.add(name)
            return 0
        return None

    async def start(self, in_ready=True, reset_cycles=RESET_CYCLES, ready_delay=0):
        dut = self.dut
        for name in INPUTS:
            getattr(dut, name).value = Immediate(0)
            self.driven[name] = 0
        dut.clk.value = Immediate(0)
        self.reset_cycles = reset_cycles
        Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False)

        # ready must still be unknown before the first edge, or the netlist did not start from X
        await ReadOnly()
        self.unknown_at_start = [name for name in CONTROL_OUTPUTS if not known(getattr(dut, name).value)]
        if "ready" not in self.unknown_at_start:
            raise AssertionError(f"ready is {dut.ready.value} before the first clock edge")

        cocotb.start_soon(self._loop())
        await self.reset_done()
        if in_ready:
            await self.cycles(ready_delay)
            self.set_in_ready(True)
            await self.cycles(2)


def cluster_around(column, region):
    def build(crossing, window):
        return [
            hit(column, region, crossing),
            hit(column + 1, region + 1, crossing, 0b0110, (0, 7, 8, 0)),
            hit(column - 1, region - 1, crossing, 0b1000),
            hit(column, region + 1, crossing, 0b1111, (15, 1, 2, 3)),
            hit((column + 8) % 16, region, crossing + 1),
        ]
    return build


@cocotb.test()
async def traffic_from_x(dut):
    env = GateClusterEnv(dut, limit=CYCLE_LIMIT)
    await env.start()
    rng = env.rng
    source = EventSource(rng)

    # clustered events of a few records
    env.send_event(source.event(build=cluster_around(4, 200)))
    for size in (1, 3, 6):
        env.send_event(source.event(size=size))
    env.send_service([service_word(1, 0x040, 0x1234), service_word(2, 0x0A0, 7)])

    # raw records by flag and by stamp, before and past the window
    def raw_mixed(crossing, window):
        records = clustered_hits(rng, 6, crossing, window)
        records.insert(2, hit(8, 40, crossing, 0b0011, uncorrectable=True))
        records.insert(0, hit(10, 900, crossing - 1))
        records.append(hit(9, 41, crossing + window + 3))
        return records

    env.send_event(source.event(build=raw_mixed))
    env.send_event(source.event(size=0))

    # overflow past the context, with a flagged and a late record on either side of the 64th
    def long_event(crossing, window):
        records = clustered_hits(rng, LONG_EVENT, crossing, window)
        records[10] = hit(6, 1500, crossing, 0b0101, uncorrectable=True)
        records[40] = hit(7, 1501, crossing + window)
        records[66] = hit(2, 77, crossing, uncorrectable=True)
        records[68] = hit(3, 78, crossing + window)
        return records

    env.send_event(source.event(build=long_event))
    env.send_service([service_word(1, 0x008, 1)])
    env.send_event(source.event(build=cluster_around(14, 2046)))
    env.send_event(source.event(size=2))

    result = await env.check()
    counters = result.registers.counters
    assert counters["OVERFLOW_RECORDS"] == LONG_EVENT - CONTEXT_RECORDS
    assert counters["RAW_FIELDS"] >= 7, f"only {counters['RAW_FIELDS']} raw fields in the traffic"
    assert counters["CLUSTERS"] < counters["RECORDS_IN"], "no cluster of more than one record"
    assert len(result.service_words) == 3
    dut._log.info(
        "RESULT traffic_from_x: unknown before the first edge %s, unknown in reset %s, %d events and %d service "
        "words out as the model gives them, RECORDS_IN %d, CLUSTERS %d, RAW_FIELDS %d, OVERFLOW_RECORDS %d, "
        "PAYLOAD_WORDS %d, counters and status equal to the model",
        ", ".join(env.unknown_at_start), ", ".join(sorted(env.unknown_in_reset)) or "none", len(result.events),
        len(result.service_words), counters["RECORDS_IN"], counters["CLUSTERS"], counters["RAW_FIELDS"],
        counters["OVERFLOW_RECORDS"], counters["PAYLOAD_WORDS"])
