# Victim partition isolation against a streaming aggressor

import math
import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from crl_env import Env, random_line_data, user_bits
from test_partitions import configure

VICTIM = 1
AGGRESSOR = 2
VICTIM_MASK = 0x000F
AGGRESSOR_MASK = 0xFFF0
VICTIM_RESERVE = 4
WAYS = 16

# Loaded DRAM latency of 240 ns at 425 MHz
MEMORY_LATENCY = 102

# At the top prefetch level (7, which every core reads while feedback holds the levels) the
# aggressor's core prefetches each line of its stream this many lines ahead of the demand read.
PREFETCH_DISTANCE = 8
AGGRESSOR_OUTSTANDING = 16
VICTIM_OUTSTANDING = 4
VICTIM_GAP = 24
MEASURE_READS = 2000
STREAM_CAPACITIES = 4

HIT_RATE_DROP_TARGET = 2.0
WAIT_P99_TARGET = 8


def working_set(env):
    """80% of the victim's four ways in every set: three lines per set, four in a fifth of them."""
    sets = env.build.sets
    target = round(0.8 * 4 * sets)
    fours = set(range(0, sets, 5)[: target - 3 * sets])
    lines = []
    for set_index in range(sets):
        for tag in range(4 if set_index in fours else 3):
            line = env.build.line_of(set_index, 0x100 + tag)
            env.preload(line, random_line_data(env.rng))
            lines.append(line)
    return lines


def aggressor_line(env, index):
    return env.build.line_of(index % env.build.sets, 0x4000 + index // env.build.sets)


async def program(env):
    await configure(env, VICTIM, way_mask=VICTIM_MASK, mshr_reserve=VICTIM_RESERVE)
    await configure(env, AGGRESSOR, way_mask=AGGRESSOR_MASK)


class Aggressor:
    def __init__(self, env):
        self.env = env
        self.lines = 0
        self.stop = False
        self.capacity = env.build.sets * WAYS
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        demand = user_bits(part=AGGRESSOR, core=2)
        prefetch = user_bits(part=AGGRESSOR, core=2, prefetch=True)
        active = deque()
        ident = 0

        async def send(line, user):
            nonlocal ident
            while len(active) >= AGGRESSOR_OUTSTANDING:
                await RisingEdge(env.clock)
                while active and active[0].done.is_set():
                    active.popleft()
            active.append(env.up.read(line, 16 + ident % 16, user))
            ident += 1

        for index in range(PREFETCH_DISTANCE):
            await send(aggressor_line(env, index), prefetch)
        index = 0
        while not (self.stop and self.lines >= STREAM_CAPACITIES * self.capacity):
            await send(aggressor_line(env, index + PREFETCH_DISTANCE), prefetch)
            await send(aggressor_line(env, index), demand)
            index += 1
            self.lines = index

    async def finish(self):
        self.stop = True
        await self.task


def first_reads(env, since):
    cycles = {}
    for cycle, line, _ in env.mem.read_log[since:]:
        cycles.setdefault(line, []).append(cycle)
    return cycles


async def victim_reads(env, lines, gap=0):
    user = user_bits(part=VICTIM, core=1)
    requests = []
    active = deque()
    for index, line in enumerate(lines):
        while len(active) >= VICTIM_OUTSTANDING:
            await RisingEdge(env.clock)
            while active and active[0].done.is_set():
                active.popleft()
        request = env.up.read(line, index % VICTIM_OUTSTANDING, user)
        active.append(request)
        requests.append(request)
        if gap:
            await ClockCycles(env.clock, gap)
    for request in requests:
        await env.wait_request(request, limit=20000)
    return requests


async def run_phase(env, lines, aggressor):
    rng = random.Random(env.build.seed * 1000 + 31)
    warm_order = rng.sample(lines, len(lines))
    measure_order = [rng.choice(lines) for _ in range(4 * MEASURE_READS)]
    stream = None
    if aggressor:
        stream = Aggressor(env)
        while stream.lines < stream.capacity:
            await ClockCycles(env.clock, 100)

    # Cold misses of the working set, timed from upstream AR to downstream AR
    since = len(env.mem.read_log)
    warm = await victim_reads(env, warm_order)
    fetched = first_reads(env, since)
    latencies = []
    for request in warm:
        cycle = next((cycle for cycle in fetched.get(request.line, []) if cycle >= request.accept_cycle), None)
        if cycle is not None:
            latencies.append(cycle - request.accept_cycle)

    # Hit rate over the measured reads, counted from memory reads of victim lines
    victim_set = set(lines)
    since = len(env.mem.read_log)
    count = MEASURE_READS
    if aggressor:
        measured = []
        while len(measured) < MEASURE_READS or stream.lines < STREAM_CAPACITIES * stream.capacity:
            batch = measure_order[len(measured) % len(measure_order):][:200]
            measured += await victim_reads(env, batch, VICTIM_GAP)
        count = len(measured)
        await stream.finish()
    else:
        await victim_reads(env, measure_order[:MEASURE_READS])
    misses = sum(1 for _, line, _ in env.mem.read_log[since:] if line in victim_set)
    await env.drain(limit=400000)
    await env.quiesce()
    return {
        "hit_rate": 100.0 * (count - misses) / count,
        "reads": count,
        "latencies": latencies,
        "streamed": stream.lines if stream else 0,
    }


def percentile(values, fraction):
    ordered = sorted(values)
    return ordered[max(0, math.ceil(fraction * len(ordered)) - 1)]


# The full-size slice needs about 260,000 aggressor reads for four capacities, more than half an
# hour in the simulator, so the make target runs this at 256 sets and 16 MSHRs. The targets stay.
@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def test_victim_isolation(dut):
    env = Env(dut, latency=MEMORY_LATENCY)
    env.watchdog_limit = 20000
    await env.start()
    lines = working_set(env)
    await program(env)
    solo = await run_phase(env, lines, aggressor=False)

    await env.reset()
    await program(env)
    shared = await run_phase(env, lines, aggressor=True)

    # We time each cold victim miss from its upstream AR handshake to the downstream AR of its
    # line and subtract the smallest such time of the solo run, which is the unloaded path. What
    # remains is the MSHR wait plus any extra time in ingress, replay or the downstream AR queue.
    if not solo["latencies"] or not shared["latencies"]:
        env.fail("no victim miss reached memory, the wait cannot be measured")
    floor = min(solo["latencies"])
    waits = [latency - floor for latency in shared["latencies"]]
    p99 = percentile(waits, 0.99)
    solo_p99 = percentile([latency - floor for latency in solo["latencies"]], 0.99)
    drop = solo["hit_rate"] - shared["hit_rate"]
    capacities = shared["streamed"] / (env.build.sets * WAYS)
    env.record("isolation victim hit rate solo, %", round(solo["hit_rate"], 2))
    env.record("isolation victim hit rate shared, %", round(shared["hit_rate"], 2))
    env.record("isolation victim reads measured, shared", shared["reads"])
    env.record("isolation victim hit rate drop, points", round(drop, 2), f"<= {HIT_RATE_DROP_TARGET}",
               drop <= HIT_RATE_DROP_TARGET)
    env.record("isolation aggressor stream, capacities", round(capacities, 2), f">= {STREAM_CAPACITIES}",
               capacities >= STREAM_CAPACITIES)
    env.record("isolation unloaded AR to AR, cycles", floor)
    env.record("isolation victim misses timed", len(waits))
    env.record("isolation victim AR to AR above unloaded p99 solo, cycles", solo_p99)
    env.record("isolation victim AR to AR above unloaded max, cycles", max(waits))
    env.record("isolation victim AR to AR above unloaded p99, cycles", p99, f"<= {WAIT_P99_TARGET}",
               p99 <= WAIT_P99_TARGET)
    env.finish()
    if capacities < STREAM_CAPACITIES:
        env.fail(f"aggressor streamed only {capacities:.1f} slice capacities")
    if drop > HIT_RATE_DROP_TARGET:
        env.fail(f"victim hit rate {shared['hit_rate']:.2f}% with the aggressor, {solo['hit_rate']:.2f}% "
                 f"alone, target within {HIT_RATE_DROP_TARGET} points")
    if p99 > WAIT_P99_TARGET:
        env.fail(f"victim AR to AR p99 {p99} cycles above unloaded, MSHR wait target {WAIT_P99_TARGET}")
