import random
import zlib
from dataclasses import dataclass

import cocotb

from cluster_env import ClusterEnv
from cluster_stimulus import EventSource, clustered_hits, hit, random_hit
from khb_cluster_model import (
    CONTROL_ADDRESS,
    EVENT_CHANNEL,
    SERVICE_CHANNEL,
    Fall,
    Write,
    service_word,
)

# readings of the uncertain markers that one check may have to try
READING_BUDGET = 81
QUIET_CYCLES = 40


@dataclass
class Mix:
    phases: int
    events: tuple
    sizes: tuple
    raw_share: float
    service_share: float
    policies: tuple
    drop_chance: float
    switch_chance: float
    malformed_chance: float = 0.0


MIXES = {
    # small events with many service words and slow credits
    "amber": Mix(6, (20, 40), (0, 1, 2, 3, 5, 8), 0.1, 0.5, ("free", "random", "random"), 0.2, 0.2),
    # long events past the context's 64 records, raw records, starved channels
    "birch": Mix(5, (6, 12), (30, 63, 64, 65, 80, 120), 0.2, 0.2, ("free", "random", "starved"), 0.3, 0.2),
    # in_ready drops and mode switches in every phase
    "cedar": Mix(6, (8, 20), (0, 1, 9, 17, 40, 64), 0.1, 0.3, ("free", "random"), 0.8, 0.8),
    # everything, with malformed events
    "dogwood": Mix(7, (5, 25), (0, 1, 2, 12, 33, 64, 70), 0.3, 0.3, ("free", "random", "starved"), 0.4, 0.4, 0.1),
    # dense clusters only, output at full speed
    "elder": Mix(4, (15, 30), (16, 32, 48, 64), 0.0, 0.1, ("free",), 0.0, 0.3),
}


def named_seed(name):
    return zlib.crc32(f"cluster_random/{name}".encode())


def readings(items):
    total = 1
    for item in items:
        if isinstance(item, Fall):
            total *= (item.uncertain_event + 1) * (item.uncertain_service + 1)
        elif isinstance(item, Write):
            total *= item.uncertain + 1
    return total


def records_for(rng, crossing, window, size, raw_share):
    records = clustered_hits(rng, size, crossing, window, spread=rng.choice((0.5, 1.0)))
    for index in range(size):
        if rng.random() >= raw_share:
            continue
        column, region = rng.randrange(16), rng.choice((0, 2047, rng.randrange(2048)))
        if rng.random() < 0.5:
            records[index] = hit(column, region, crossing, uncorrectable=True)
        else:
            records[index] = random_hit(rng, column, region, crossing + window + rng.randrange(1, 400))
    # a few repeated positions
    if size > 4 and rng.random() < 0.3:
        records[rng.randrange(size)] = records[rng.randrange(size)]
    return records


class RandomMix:
    def __init__(self, env, mix, rng):
        self.env = env
        self.mix = mix
        self.rng = rng
        self.source = EventSource(rng, window=rng.randint(1, 4))
        self.drops = 0
        self.switches = 0
        self.mode = 1

    def queue_phase(self):
        rng = self.rng
        mix = self.mix
        for _ in range(rng.randint(*mix.events)):
            size = rng.choice(mix.sizes)
            self.source.window = rng.randint(1, 4)

            def build(crossing, window, size=size):
                return records_for(rng, crossing, window, size, mix.raw_share)

            count = None
            if rng.random() < mix.malformed_chance:
                count = size + rng.randint(1, 3)
            self.env.send_event(self.source.event(build=build, count=count))
            if rng.random() < mix.service_share:
                words = [service_word(rng.choice((1, 2)), rng.randrange(0, 0x100, 4), rng.getrandbits(32))
                         for _ in range(rng.randint(1, 4))]
                self.env.send_service(words)

    async def settle(self):
        env = self.env
        for channel in (EVENT_CHANNEL, SERVICE_CHANNEL):
            env.set_policy(channel, "free")
        await env.wait_sent(limit=30000)

        # every word popped and credited, and nothing left to send
        def quiet():
            popped = not env.sender.uncertain(EVENT_CHANNEL) and not env.sender.uncertain(SERVICE_CHANNEL)
            return popped and env.cycle - env.last_output >= QUIET_CYCLES

        await env.until(quiet, 20000, "input popped and output settled")

    async def drop_in_ready(self):
        env = self.env
        sender = env.sender
        factor = (sender.uncertain(EVENT_CHANNEL) + 3) * (sender.uncertain(SERVICE_CHANNEL) + 3)
        if readings(env.items) * factor > READING_BUDGET:
            await self.settle()
        env.set_in_ready(False)
        await env.cycles(self.rng.randint(1, 30))

        # the sender raises in_ready in the cycle after this
        env.set_in_ready(True)
        await env.cycles(2)
        self.drops += 1

    async def switch_mode(self):
        env = self.env
        factor = env.sender.uncertain(EVENT_CHANNEL, slack=2) + 4
        if readings(env.items) * factor > READING_BUDGET:
            await self.settle()
            # a write is uncertain by two headers even on a quiet link
            if readings(env.items) * 3 > READING_BUDGET:
                return
        self.mode ^= 1
        await env.write(CONTROL_ADDRESS, self.mode)
        self.switches += 1

    async def run(self):
        env = self.env
        rng = self.rng
        mix = self.mix
        for _ in range(mix.phases):
            for channel in (EVENT_CHANNEL, SERVICE_CHANNEL):
                env.set_policy(channel, rng.choice(mix.policies), rng.uniform(0.2, 0.9))
            self.queue_phase()
            await env.cycles(rng.randint(20, 300))
            if rng.random() < mix.switch_chance:
                await self.switch_mode()
            await env.cycles(rng.randint(20, 200))
            if rng.random() < mix.drop_chance:
                await self.drop_in_ready()

            # a starved channel gets its credits back before the next phase
            for channel in (EVENT_CHANNEL, SERVICE_CHANNEL):
                if env.receiver.policy[channel][0] == "starved":
                    env.set_policy(channel, "random", 0.5)
        await self.settle()
        env.log.info(f"{self.drops} in_ready drops, {self.switches} mode switches, "
                     f"{readings(env.items)} readings of the uncertain markers")
        result = await env.check()
        env.log.info(f"{len(result.events)} events, {len(result.service_words)} service words, "
                     f"counters {result.registers.counters}")


async def run_mix(dut, name):
    seed = named_seed(name)
    env = ClusterEnv(dut, seed=seed, limit=150000)
    await env.start()
    await RandomMix(env, MIXES[name], random.Random(seed)).run()


@cocotb.test()
async def random_mix_amber(dut):
    await run_mix(dut, "amber")


@cocotb.test()
async def random_mix_birch(dut):
    await run_mix(dut, "birch")


@cocotb.test()
async def random_mix_cedar(dut):
    await run_mix(dut, "cedar")


@cocotb.test()
async def random_mix_dogwood(dut):
    await run_mix(dut, "dogwood")


@cocotb.test()
async def random_mix_elder(dut):
    await run_mix(dut, "elder")
