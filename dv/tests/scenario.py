from env import Environment
from words import NUM_COLUMNS, PHASES

ADDRESS_ID = 0x000
ADDRESS_STATUS = 0x004
ADDRESS_LATENCY = 0x010
ADDRESS_WINDOW = 0x014
ADDRESS_THRESHOLD = 0x018
ADDRESS_SCRUB_INTERVAL = 0x01C
ADDRESS_READBACK = 0x020
ADDRESS_REPORT = 0x024
ADDRESS_QUOTA = 0x040
ADDRESS_REFUSED = 0x080
ADDRESS_LATE = 0x0C0
ADDRESS_PROTOCOL_ERRORS = 0x100
ADDRESS_TRIGGERS_ACCEPTED = 0x104
ADDRESS_TRIGGERS_LOST = 0x108
ADDRESS_EVENTS_SENT = 0x10C
ADDRESS_RUN_CAP_DROPS = 0x110
ADDRESS_CROSSINGS_LOST = 0x114
ADDRESS_CREDIT_ERRORS = 0x118
ADDRESS_POINTER_DISAGREEMENTS = 0x11C
ADDRESS_CORRECTED = 0x140
ADDRESS_UNCORRECTABLE = 0x180

UPSET_INDEX = 8
UPSET_EVENT_BUFFER = 9

ID_VALUE = 0x4B484201


def quota_address(column):
    return ADDRESS_QUOTA + 4 * column


def refused_address(column):
    return ADDRESS_REFUSED + 4 * column


def late_address(column):
    return ADDRESS_LATE + 4 * column


async def started(dut, name, cycle_limit, latency=None, window=None, threshold=None, quotas=None, setup=None,
                  observe_expiry=True, scrub_interval=None):
    # configuration written right after reset is in force long before ready, so the trigger pointer never slews
    env = Environment(dut, name, cycle_limit)
    env.observe_expiry = observe_expiry
    if setup is not None:
        setup(env)
    await env.start(wait_ready=False)
    bench = env.bench
    await bench.wait_until(lambda: bench.origin is not None and not bench.in_reset, 64, "reset released")
    await env.configure(latency=latency, window=window, threshold=threshold, quotas=quotas,
                        scrub_interval=scrub_interval, settle=False)
    await bench.wait_ready()
    return env


async def trigger_crossing(env, crossing, phase=None):
    bench = env.bench
    target = env.timeline.reached(crossing)
    if env.timeline.trigger_pointer(target) != crossing:
        bench.fail(f"trigger pointer skips crossing {crossing}")
    await bench.wait_until(lambda: env.crossings_since_reset(bench.cycle + 1) >= target, 600 * PHASES,
                           f"trigger pointer at crossing {crossing}")
    return env.triggers.fire(phase=phase, cycle=env.crossing_cycle(target))


async def read_counters(env, addresses):
    values = {}
    for address in addresses:
        access = await env.read(address)
        values[address] = access.read_data
    return values


async def total_drops(env):
    refused = 0
    late = 0
    for column in range(NUM_COLUMNS):
        refused += (await env.read(refused_address(column))).read_data
        late += (await env.read(late_address(column))).read_data
    return refused, late


def report(env, line):
    env.log.info("RESULT %s: %s", env.bench.name, line)
    print(f"RESULT {env.bench.name}: {line}")
