import cocotb
from cluster_env import ClusterEnv
from cluster_stimulus import EventSource, event_stream, event_words, hit, service_stream
from cluster_unpack import split_events
from khb_cluster_model import (
    COMPRESSED_BIT,
    CONTROL_ADDRESS,
    COUNTER_MAX,
    COUNTERS,
    EVENT_CHANNEL,
    ID_ADDRESS,
    ID_VALUE,
    SERVICE_CHANNEL,
    STATUS_ADDRESS,
    STATUS_COMPRESSED,
    STATUS_CREDIT,
    STATUS_FORMAT,
    STATUS_OVERFLOW,
    STATUS_PARITY,
    STATUS_PENDING,
    STATUS_READY,
    STATUS_STARTED,
    STATUS_STICKY,
    SUMMARY_ERROR_BIT,
    Dropped,
    Word,
    header_word,
    service_word,
)

CHANNELS = (EVENT_CHANNEL, SERVICE_CHANNEL)
BUFFER_WORDS = 8
STATUS_RO = STATUS_READY | STATUS_STARTED | STATUS_COMPRESSED | STATUS_PENDING
WORD_MASK = (1 << 64) - 1
PARITY_BIT = 64


def grant_cycles(env, channel, since):
    return [cycle for cycle, pulse_channel, _ in env.sender.pulses if pulse_channel == channel and cycle >= since]


def assert_credit_start(env):
    start = env.reset_end
    for channel in CHANNELS:
        seen = grant_cycles(env, channel, start)[:BUFFER_WORDS]
        expected = list(range(start + 1, start + 1 + BUFFER_WORDS))
        assert seen == expected, f"channel {channel} credits in cycles {seen}, reset ended in {start}"


def counted_drops(env):
    return sum(1 for item in env.items if isinstance(item, Dropped) and item.counted)


# ports_after_reset


# a stray header or service word shows on the output if it is wrongly taken
def stray_word(channel, number):
    if channel == EVENT_CHANNEL:
        return header_word(0xF0 + number, 17 * number, 4)
    return service_word(2, 0xFF0 - 4 * number, 0xDEAD0000 + number)


def plan_first_cycles(env, first, number):
    env.after_reset(0, word=(first, stray_word(first, number)), credits=CHANNELS)
    env.after_reset(1, word=(1 - first, stray_word(1 - first, number + 1)))


async def check_after_reset(env, status, source, round_number):
    assert status.cycle == env.reset_end, f"STATUS read in cycle {status.cycle}, reset ended in {env.reset_end}"
    assert (status.data, status.slverr) == (STATUS_COMPRESSED, False), f"STATUS {status.data:#x} after reset"

    # the output stays silent until credits come after ready rises
    env.send_event(event_stream(source, (3, 0, 9)))
    env.send_service(service_stream(40 * round_number, 4))
    await env.cycles(120)
    assert_credit_start(env)
    due = env.expected()
    assert due.event_words and due.service_words, "no output was due while the credits were held back"
    sent = [len(env.receiver.words[channel]) for channel in CHANNELS]
    assert sent == [0, 0], f"{sent} event and service words sent with no credit returned after reset"

    for channel in CHANNELS:
        env.set_policy(channel, "free")
    env.send_event(event_stream(source, (20, 64, 1)))
    result = await env.check()
    counters = result.registers.counters
    assert counters["OVERFLOW_ERRORS"] == 2 and counters["CREDIT_ERRORS"] == 0
    assert result.registers.status() & (STATUS_OVERFLOW | STATUS_CREDIT) == STATUS_OVERFLOW


@cocotb.test()
async def ports_after_reset(dut):
    env = ClusterEnv(dut, limit=40000)
    source = EventSource(env.rng)

    # in_ready is high through the first reset
    env.sender.outside_reset = True
    env.set_in_ready(True)
    for channel in CHANNELS:
        env.set_policy(channel, "starved")
    plan_first_cycles(env, EVENT_CHANNEL, 0)
    start = cocotb.start_soon(env.start(reset_cycles=6))
    await env.cycles(2)
    status = await env.transfer(False, STATUS_ADDRESS)
    await start
    await check_after_reset(env, status, source, 0)

    # resets in mid-traffic, with a free and then a slowed output
    for round_number, first in ((1, SERVICE_CHANNEL), (2, EVENT_CHANNEL)):
        policy = "free" if round_number == 1 else "random"
        for channel in CHANNELS:
            env.set_policy(channel, policy, 0.3)
        env.send_event(event_stream(source, (30, 64, 12, 70, 5)))
        env.send_service(service_stream(40 * round_number + 10, 12))
        await env.cycles(env.rng.randint(80, 200))

        for channel in CHANNELS:
            env.set_policy(channel, "starved")
        plan_first_cycles(env, first, 2 * round_number)
        reset = cocotb.start_soon(env.reset(cycles=env.rng.randint(2, 5), ready_delay=0))
        await env.cycles(1)
        status = await env.transfer(False, STATUS_ADDRESS)
        await reset
        await check_after_reset(env, status, source, round_number)


# compressor_reset_alone


async def drain_surplus(env):
    # the sender runs out only once the compressor has stalled and every kept credit is spent
    await env.until(
        lambda: env.sender.credits == [0, 0] and min(env.sender.zero_credit_cycles) >= 40, 6000, "input stalled"
    )


@cocotb.test()
async def compressor_reset_alone(dut):
    env = ClusterEnv(dut, limit=60000)
    await env.start()
    source = EventSource(env.rng)
    env.send_event(event_stream(source, (10, 30)))
    env.send_service(service_stream(0, 6))
    await env.check()
    assert env.sender.credits == [BUFFER_WORDS, BUFFER_WORDS]

    # the sender keeps in_ready and its eight credits per channel through the reset
    env.sender.outside_reset = True
    env.sender.keep_credits = True
    for channel in CHANNELS:
        env.set_policy(channel, "starved")
    env.send_event(event_stream(source, (64, 64, 64, 40, 7)))
    env.send_service(service_stream(20, 40))
    reset_cycles = 4
    await env.reset(cycles=reset_cycles, ready_delay=0)
    await drain_surplus(env)

    # every kept credit not spent in reset ends as a counted drop
    lost_in_reset = sum(1 for item in env.items if isinstance(item, Dropped) and not item.counted)
    assert lost_in_reset == reset_cycles
    assert counted_drops(env) == 2 * BUFFER_WORDS - lost_in_reset

    for channel in CHANNELS:
        env.set_policy(channel, "free")
    await env.check()

    # a second reset alone in mid-traffic, then a slowed output
    env.send_event(event_stream(source, (50, 64, 3, 70, 20, 64, 64, 30)))
    env.send_service(service_stream(80, 300))
    await env.cycles(env.rng.randint(100, 250))
    kept = list(env.sender.credits)
    await env.reset(cycles=3, ready_delay=0)
    for channel in CHANNELS:
        env.set_policy(channel, "random", 0.3)
    await env.cycles(400)
    for channel in CHANNELS:
        env.set_policy(channel, "free")
    await env.wait_sent()
    await env.cycles(200)
    drops = counted_drops(env)
    env.log.info(f"{drops} words without credit after a reset with {kept} credits kept")
    assert drops, "no word without credit after the reset in mid-traffic"

    # a fall and rise of in_ready puts both sides back in step
    env.set_in_ready(False)
    await env.cycles(4)
    env.sender.outside_reset = False
    env.sender.keep_credits = False
    env.set_in_ready(True)
    await env.cycles(12)
    for channel in CHANNELS:
        assert env.sender.credits[channel] == env.sender.link_credits[channel] == BUFFER_WORDS
    env.send_event(event_stream(source, (12, 64, 0, 65)))
    env.send_service(service_stream(200, 8))
    await env.check()


# register_edges


async def expect_register(env, address, value, what):
    data, slverr = await env.read(address)
    assert (data, slverr) == (value, False), f"{what}: {address:03x} reads {data:#x}, pslverr {slverr}"


@cocotb.test()
async def register_edges(dut):
    env = ClusterEnv(dut, limit=100000)
    env.set_policy(SERVICE_CHANNEL, "starved")
    await env.start()

    # a burst of service words without credit behind a starved output
    rest = await env.feed_until_stalled(SERVICE_CHANNEL, service_stream(0, 40))
    burst = [service_word(1, 0x060, number) for number in range(COUNTER_MAX + 10)]
    for count, expected in ((COUNTER_MAX - 5, COUNTER_MAX - 5), (5, COUNTER_MAX), (10, COUNTER_MAX)):
        for word in burst[:count]:
            env.send_without_credit(SERVICE_CHANNEL, word, hold=1)
        del burst[:count]
        await env.wait_sent(limit=count + 200)
        await env.cycles(4)
        await expect_register(env, COUNTERS["OVERFLOW_ERRORS"], expected, "saturating counter")
    assert counted_drops(env) == COUNTER_MAX + 10

    # more sticky bits: a stray record word and a credit past 8
    env.send_words([hit(1, 1, 1)])
    env.return_extra_credit(EVENT_CHANNEL)
    await env.wait_sent()
    await env.cycles(8)
    sticky = STATUS_OVERFLOW | STATUS_FORMAT | STATUS_CREDIT
    status = STATUS_READY | STATUS_STARTED | STATUS_COMPRESSED | sticky
    await expect_register(env, STATUS_ADDRESS, status, "sticky bits")

    # unaligned addresses are unmapped
    for base in (ID_ADDRESS, STATUS_ADDRESS, CONTROL_ADDRESS, COUNTERS["EVENTS"], COUNTERS["OVERFLOW_ERRORS"]):
        for step in (1, 2, 3):
            address = base + step
            _, slverr = await env.read(address)
            assert slverr, f"read of unaligned {address:03x} without pslverr"
            data = STATUS_STICKY if base == STATUS_ADDRESS else 0
            assert await env.write(address, data), f"write to unaligned {address:03x} without pslverr"
    await expect_register(env, STATUS_ADDRESS, status, "after unaligned writes")
    await expect_register(env, CONTROL_ADDRESS, 1, "after unaligned writes")
    await expect_register(env, COUNTERS["OVERFLOW_ERRORS"], COUNTER_MAX, "after unaligned writes")

    # RO bits of STATUS ignore writes, with a mode change pending
    assert not await env.write(CONTROL_ADDRESS, 0)
    status |= STATUS_PENDING
    for data in (STATUS_RO, STATUS_RO | 0xFFFFFF00, 0):
        assert not await env.write(STATUS_ADDRESS, data), f"STATUS write of {data:#x} with pslverr"
        await expect_register(env, STATUS_ADDRESS, status, f"STATUS write of {data:#x}")
    assert not await env.write(STATUS_ADDRESS, 0xFFFFFFFF)
    status &= ~STATUS_STICKY
    await expect_register(env, STATUS_ADDRESS, status, "STATUS write of all ones")

    # CONTROL bits 31:1 and any write to ID are refused
    for control, values in ((0, (0xFFFFFFFF, 0x3, 0x80000001)), (1, (0xFFFFFFFE, 0x2, 0x80000000))):
        assert not await env.write(CONTROL_ADDRESS, control)
        for data in values:
            assert await env.write(CONTROL_ADDRESS, data), f"CONTROL write of {data:#x} without pslverr"
            await expect_register(env, CONTROL_ADDRESS, control, f"CONTROL write of {data:#x}")
        pending = STATUS_PENDING if control == 0 else 0
        await expect_register(env, STATUS_ADDRESS, STATUS_READY | STATUS_STARTED | STATUS_COMPRESSED | pending,
                              "refused CONTROL writes")
    for data in (0, 0xFFFFFFFF, ID_VALUE ^ 1):
        assert await env.write(ID_ADDRESS, data), f"ID write of {data:#x} without pslverr"
    await expect_register(env, ID_ADDRESS, ID_VALUE, "ID writes")

    env.send_service(rest)
    env.set_policy(SERVICE_CHANNEL, "free")
    result = await env.check()
    assert result.registers.counters["OVERFLOW_ERRORS"] == COUNTER_MAX


# service_parity_and_type


def service_place(dut, word):
    state = int(dut.u_rx.u_service_state.copy[0].value)
    read_place = state >> 8 & 0x7
    words = state >> 4 & 0xF
    held = [(read_place + step) % BUFFER_WORDS for step in range(words)]
    for place in held:
        if int(dut.u_rx.service_buffer[place].value) & WORD_MASK == word:
            return place
    return None


@cocotb.test()
async def service_parity_and_type(dut):
    env = ClusterEnv(dut, limit=20000)
    env.set_policy(SERVICE_CHANNEL, "starved")
    await env.start()
    source = EventSource(env.rng)

    # service words wait in the receiver, with no output credit on their channel
    words = service_stream(0x100, BUFFER_WORDS)
    env.send_service(words)
    env.send_event(event_stream(source, (4, 12)))
    await env.wait_sent()
    await env.cycles(10)

    # one bit flipped to a HEADER, a SUMMARY and a SERVICE type, the last by its parity bit
    flips = {words[-3]: 63, words[-2]: 62, words[-1]: PARITY_BIT}
    for word, bit in flips.items():
        place = service_place(dut, word)
        assert place is not None, f"service word {word:016x} is not held in the service buffer"
        handle = dut.u_rx.service_buffer[place]
        handle.value = int(handle.value) ^ (1 << bit)

        # the model gets the word as the receiver now reads it
        item = next(item for item in env.items if isinstance(item, Word) and item.word == word)
        item.word = (word ^ 1 << bit) & WORD_MASK
        item.parity_error = True
        env.log.info(f"service buffer place {place}: bit {bit} of {word:016x} flipped")

    env.set_policy(SERVICE_CHANNEL, "free")
    env.send_service(service_stream(0x200, 3))
    result = await env.check()
    counters = result.registers.counters
    assert counters["PARITY_ERRORS"] == 3 and counters["FORMAT_ERRORS"] == 0
    assert env.receiver.words[SERVICE_CHANNEL] == words[:-3] + service_stream(0x200, 3)
    data, _ = await env.read(STATUS_ADDRESS)
    assert data & (STATUS_PARITY | STATUS_FORMAT) == STATUS_PARITY, f"STATUS {data:#x}"


# summary_reserved_bits


@cocotb.test()
async def summary_reserved_bits(dut):
    env = ClusterEnv(dut, limit=30000)
    await env.start()
    source = EventSource(env.rng)

    # (records sent, records announced, reserved bits of the input summary, cut by the next header)
    shapes = [
        (5, 5, 3 << SUMMARY_ERROR_BIT, False),
        (0, 0, 1 << SUMMARY_ERROR_BIT, False),
        (3, 3, 1 << COMPRESSED_BIT, False),
        (2, 6, 3 << SUMMARY_ERROR_BIT, True),
        (4, 9, 0, True),
        (70, 70, 3 << SUMMARY_ERROR_BIT | 0x5A5A << 25, False),
        (1, 1, 0x00FFFFFF << 25, False),
    ]
    for mode in (1, 0):
        assert not await env.write(CONTROL_ADDRESS, mode)
        expected = []
        for sent, announced, reserved, cut in shapes:
            words = source.event(size=sent, count=announced)
            words[1] |= reserved
            env.send_event(words)
            if mode:
                summary = words[1] & ~(1 << SUMMARY_ERROR_BIT) | 1 << COMPRESSED_BIT | int(cut) << SUMMARY_ERROR_BIT
            else:
                summary = words[1]
            expected.append(summary)
        tail = event_words(0x77, 0, 1, [])
        env.send_event(tail)
        result = await env.check()
        observed, problems = split_events(env.receiver.words[EVENT_CHANNEL])
        assert not problems, problems
        seen = [event.summary for event in observed[-len(shapes) - 1 : -1]]
        for number, (want, got) in enumerate(zip(expected, seen)):
            assert got == want, f"mode {mode}, event {number}: summary {got:016x}, expected {want:016x}"
        assert len(seen) == len(shapes)
    assert result.registers.counters["FORMAT_ERRORS"] == 4
