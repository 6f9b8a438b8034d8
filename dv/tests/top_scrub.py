import cocotb

from scenario import ADDRESS_CORRECTED, report, started
from traffic import Traffic, TriggerTraffic, uniform_rates
from upsets import Upsets

BANKS = 4
BANK_DEPTH = 1024
MEETINGS = ("read", "append", "splice", "release")
TOGGLED_BIT = 5
ROUND_CYCLES = 1200
ROUNDS = 24


def meetings(dut):
    totals = {}
    for kind in MEETINGS:
        totals[kind] = sum(int(getattr(dut.g_bank[bank].u_bank.u_checker, f"{kind}_meetings").value)
                           for bank in range(BANKS))
    return totals


@cocotb.test()
async def scrub_collisions(dut):
    env = await started(dut, "scrub_collisions", ROUNDS * ROUND_CYCLES + 40000, latency=12, window=2)
    bench = env.bench
    await env.configure(scrub_interval=0)
    upsets = Upsets(env)
    env.expect_unpredictable(
        [ADDRESS_CORRECTED + 4 * source for source in range(2 * BANKS)],
        "a flipped word counts on every read until a walker or a write rewrites it",
    )
    traffic = Traffic(env, uniform_rates(3.0))
    triggers = TriggerTraffic(env, 0.3)
    traffic.start()
    triggers.start()

    # Toggle the same bit of every bank word each round. A word that no one rewrote in between is clean
    # again, so no word ever holds two flips, and every walker step has a correction to meet.
    rounds = 0
    while rounds < ROUNDS and not all(meetings(dut).values()):
        for bank in range(BANKS):
            for entry in range(BANK_DEPTH):
                upsets.deposit(f"data{bank}", entry, (TOGGLED_BIT,))
                upsets.deposit(f"link{bank}", entry, (TOGGLED_BIT,))
        await bench.cycles(ROUND_CYCLES)
        rounds += 1

    traffic.stop()
    triggers.stop()
    await env.drain(30000)
    totals = meetings(dut)
    report(env, f"{rounds} rounds of toggles, scrub corrections met {totals}, {len(env.events.events)} events")
    await env.finish()
    for kind, count in totals.items():
        bench.check(count > 0, f"no scrub correction met a {kind} of the same word")
