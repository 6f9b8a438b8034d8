import random
from collections import deque

import cocotb

from bench import named_seed
from scenario import ADDRESS_CORRECTED, report, started
from traffic import Traffic, TriggerTraffic, uniform_rates
from upsets import NUM_BANKS, Upsets, list_entries
from words import NUM_SLOTS

MEETINGS = ("read", "append", "splice", "release")
LATENCY = 6
WINDOW = 1
RECORDS_PER_CROSSING = 4.0
ROUND_CYCLES = 1000
ROUNDS = 120

# The last take of a closing crossing is written by phase 3, and its copy starts at phase 5.
LIST_FLIP_PHASE = 4
# free entries ahead of the appends, more than the two held in the prefetch
FREE_AHEAD = 4


def meetings(dut):
    totals = {}
    for kind in MEETINGS:
        totals[kind] = sum(int(getattr(dut.g_bank[bank].u_bank.u_checker, f"{kind}_meetings").value)
                           for bank in range(NUM_BANKS))
    return totals


class ListFlips:
    """Keeps single flips in the bank words that reads, splices and appends are about to reach.

    At phase 4 of every crossing the data and link words of each list of the crossing that the trigger
    pointer has just reached get one flip, ahead of its copy, its release and the splice that writes the
    link of its tail. Released lists join the free list in crossing order and head first, so the same
    order tells which free entries the next appends will take, and those get flips as well.
    """

    def __init__(self, env, upsets, rng):
        self.env = env
        self.upsets = upsets
        self.rng = rng
        self.enabled = False
        self.sequence = 0
        self.free_order = [deque() for _ in range(NUM_BANKS)]
        self.listed_at = [{} for _ in range(NUM_BANKS)]
        env.bench.cycle_hooks.append(self._tick)

    def _tick(self):
        env = self.env
        bench = env.bench
        if not self.enabled or bench.in_reset or bench.phase_of(bench.cycle + 1) != LIST_FLIP_PHASE:
            return
        crossing = env.crossings_since_reset(bench.cycle + 1)
        closed = env.timeline.trigger_pointer(crossing)
        if closed < 0:
            return
        self.upsets.singles(lambda: self._words(closed, crossing), self.rng)

    def _words(self, closed, current):
        dut = self.env.dut
        words = []
        for bank in range(NUM_BANKS):
            entries = list_entries(dut, bank, closed % NUM_SLOTS)
            for entry in entries:
                words += [(f"data{bank}", entry), (f"link{bank}", entry)]
                self.sequence += 1
                self.free_order[bank].append((self.sequence, entry))
                self.listed_at[bank][entry] = self.sequence

            # the newest head shows how far the appends have got through the free order
            for crossing in range(current, closed, -1):
                newest = list_entries(dut, bank, crossing % NUM_SLOTS)[:1]
                if newest:
                    for entry in self._next_free(bank, newest[0]):
                        words += [(f"data{bank}", entry), (f"link{bank}", entry)]
                    break
        return words

    def _next_free(self, bank, newest):
        order = self.free_order[bank]
        position = self.listed_at[bank].get(newest)
        if position is None or not order or position < order[0][0]:
            return []
        while order and order[0][0] <= position:
            order.popleft()
        return [entry for sequence, entry in list(order)[:FREE_AHEAD] if self.listed_at[bank][entry] == sequence]


@cocotb.test()
async def scrub_collisions(dut):
    env = await started(dut, "scrub_collisions", ROUNDS * ROUND_CYCLES + 40000, latency=LATENCY, window=WINDOW)
    bench = env.bench
    await env.configure(scrub_interval=0)
    upsets = Upsets(env)
    rng = random.Random(named_seed("scrub_collisions/bits"))
    env.expect_unpredictable(
        [ADDRESS_CORRECTED + 4 * source for source in range(2 * NUM_BANKS)],
        "a flipped word counts on every read until a walker or a write rewrites it",
    )

    # every crossing is read once and released soon after
    traffic = Traffic(env, uniform_rates(RECORDS_PER_CROSSING))
    triggers = TriggerTraffic(env, 1.0)
    lists = ListFlips(env, upsets, rng)
    traffic.start()
    triggers.start()
    lists.enabled = True

    # Flips go only to the words about to be met. In a run that also flipped every free word, write-backs held
    # each link walker to the pace of the appends, and it never reached a free-list tail as a splice came due.
    rounds = 0
    while rounds < ROUNDS and not all(meetings(dut).values()):
        await bench.cycles(ROUND_CYCLES)
        rounds += 1

    lists.enabled = False
    traffic.stop()
    triggers.stop()
    await env.drain(30000)
    totals = meetings(dut)
    records = sum(len(event.records) for event in env.events.events)
    report(env, f"{rounds * ROUND_CYCLES} cycles of traffic, {upsets.singles_made} single flips, scrub corrections "
                f"met {totals}, {len(env.events.events)} events with {records} records")
    await env.finish()
    for kind, count in totals.items():
        bench.check(count > 0, f"no scrub correction met a {kind} of the same word")
