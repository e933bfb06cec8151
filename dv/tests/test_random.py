# Random traffic with backpressure on every channel, checked by the data view

import os
import random

import cocotb
from cocotb.triggers import ClockCycles

from crl_env import Env, random_line_data, random_strobe, user_bits

REQUESTS = int(os.environ.get("CRL_RANDOM_REQUESTS", "1500"))
OUTSTANDING = 24


def build_pool(env, rng, sets, tags_per_set, scattered):
    pool = []
    for set_index in sets:
        for tag in rng.sample(range(1, 1 << 16), tags_per_set):
            pool.append(env.build.line_of(set_index, tag))
    for _ in range(scattered):
        pool.append(env.build.line_of(rng.randrange(env.build.sets), rng.randrange(1, 1 << 16)))
    for line in pool:
        env.preload(line, random_line_data(rng))
    return pool


async def random_traffic(env, rng, pool, requests, ids=8, partitions=4):
    written = set()
    issued = 0
    while issued < requests:
        while env.sb.outstanding() + len(env.up.sent_reads) + len(env.up.sent_writes) >= OUTSTANDING:
            await ClockCycles(env.clock, 1)
        line = rng.choice(pool)
        ident = rng.randrange(ids)
        user = user_bits(part=rng.randrange(partitions), core=rng.randrange(16),
                         signature=rng.randrange(1 << 14))
        choice = rng.random()
        if choice < 0.40:
            env.up.read(line + rng.randrange(64), ident, user)
        elif choice < 0.50:
            env.up.read(line, ident, user | user_bits(prefetch=True))
        else:
            if rng.random() < 0.05:
                user |= user_bits(stash=True)
            env.up.write(line + rng.randrange(64), random_line_data(rng), random_strobe(rng), ident, user)
            written.add(line)
        issued += 1
        if rng.random() < 0.2:
            await ClockCycles(env.clock, rng.randrange(1, 4))
    await env.drain()
    return written


async def read_back(env, lines):
    env.up.set_backpressure(env.rng, 0)
    env.mem.set_backpressure(env.rng, 0)
    for index, line in enumerate(sorted(lines)):
        env.up.read(line, index % 16, user_bits())
        if index % OUTSTANDING == OUTSTANDING - 1:
            await env.drain()
    await env.drain()


async def run_seed(dut, seed, sets, tags_per_set, backpressure):
    env = Env(dut, latency=30)
    env.check_partitions()
    rng = random.Random(env.build.seed * 1000 + seed)
    await env.start()
    env.up.set_backpressure(rng, backpressure)
    env.up.set_gaps(rng, backpressure / 2)
    env.mem.set_backpressure(rng, backpressure)
    pool = build_pool(env, rng, sets, tags_per_set, 16)
    written = await random_traffic(env, rng, pool, REQUESTS)
    await read_back(env, written)
    dut._log.info("seed %d: %d reads, %d writes, %d memory reads, %d write-backs", seed,
                  env.sb.read_count, env.sb.write_count, len(env.mem.read_log), len(env.mem.write_log))
    env.finish()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_random_colliding_sets(dut):
    # Three sets of one bank, 20 lines each: victims, write-backs and WBB hits all the time.
    await run_seed(dut, 1, [8, 12, 16], 20, 0.3)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_random_spread(dut):
    await run_seed(dut, 2, [1, 2, 3, 5, 6, 7], 12, 0.5)


PART_CONFIG = 0x200
PART_COUNTERS = 0x400
PART_STRIDE = 0x20
REG_JOIN_CTRL = 0x014


class LimitWatch:
    """The one user of APB during traffic: polls every occupancy and applies queued setting writes.

    A lowered maximum does not evict, so a partition may stay above it. Its ceiling stays at the
    old maximum until a poll at least 16 cycles after the write finds it at or below the new one.
    """

    def __init__(self, env, parts, join_part, join_capacity):
        self.env = env
        self.parts = parts
        self.join_part = join_part
        self.join_capacity = join_capacity
        self.pending = []
        self.ceiling = {part: env.model.parts[part].max_lines for part in parts}
        self.last = {}
        self.lowered = {}
        self.samples = 0
        self.writes = 0
        self.running = True
        self.task = cocotb.start_soon(self._run())

    def queue(self, part, field_offset, value):
        self.pending.append((part, field_offset, value))

    async def _run(self):
        env = self.env
        while self.running:
            while self.pending:
                part, field_offset, value = self.pending.pop(0)
                offset = PART_CONFIG + PART_STRIDE * part + field_offset
                await env.reg_write(offset, value)
                env.model.write_reg(offset, value)
                if field_offset == 0x08:
                    self.ceiling[part] = max(self.ceiling[part], value)
                    self.lowered[part] = env.cycle
                self.writes += 1
            for part in self.parts:
                seen = await env.reg_read(PART_COUNTERS + PART_STRIDE * part + 0x10)
                config = env.model.parts[part]
                if seen > self.ceiling[part]:
                    env.fail(f"partition {part} occupancy {seen}, above its maximum {self.ceiling[part]}")
                # Allocations decided before the write may still reach the count for a few cycles.
                settled = env.cycle - self.lowered.get(part, -100) >= 16
                if seen <= config.max_lines and settled:
                    self.ceiling[part] = config.max_lines
                floor = min(self.last.get(part, 0), config.min_lines)
                if seen < floor:
                    env.fail(f"partition {part} occupancy fell from {self.last[part]} to {seen}, "
                             f"below its minimum {config.min_lines}")
                if part == self.join_part:
                    # Nothing evicts a join line and nothing else releases one here.
                    if seen < self.last.get(part, 0):
                        env.fail(f"join partition occupancy fell from {self.last[part]} to {seen}")
                    if seen > self.join_capacity:
                        env.fail(f"join partition holds {seen} lines in {self.join_capacity} join ways")
                self.last[part] = seen
                self.samples += 1

    async def stop(self):
        self.running = False
        await self.task
        if not self.samples:
            self.env.fail("limit watch took no sample")


async def hazard_run(dut, seed, join):
    # Bursts of back-to-back ops to one set, partitions at their limits, join builds when asked
    # for, and setting writes under traffic.
    env = Env(dut, latency=30)
    env.check_partitions()
    rng = random.Random(env.build.seed * 1000 + seed)
    await env.start()
    build = env.build
    join_part = 6 if join else None
    join_ways = 0xF000
    sets = [8, 12, 16]
    settings = {0: (0x0FFF, 0, 14), 1: (0x0FF0, 10, build.sets * 16), 2: (0xFFFF, 6, build.sets * 16),
                3: (0x00FF, 0, 12)}
    for part, (mask, minimum, maximum) in settings.items():
        for field_offset, value in ((0x00, mask), (0x04, minimum), (0x08, maximum)):
            offset = PART_CONFIG + PART_STRIDE * part + field_offset
            await env.reg_write(offset, value)
            env.model.write_reg(offset, value)
    if join_part is not None:
        offset = PART_CONFIG + PART_STRIDE * join_part
        await env.reg_write(offset, join_ways)
        env.model.write_reg(offset, join_ways)
        await env.reg_write(REG_JOIN_CTRL, join_part << 4 | 1)
        env.model.write_reg(REG_JOIN_CTRL, join_part << 4 | 1)
    env.up.set_backpressure(rng, 0.1)
    env.mem.set_backpressure(rng, 0.1)

    pools = {part: [build.line_of(sets[index % 3], 0x1000 * (part + 1) + index) for index in range(size)]
             for part, size in ((0, 24), (1, 20), (2, 16), (3, 20))}
    join_pool = [build.line_of(set_index, 0x8000 + index) for set_index in sets for index in range(6)]
    for line in join_pool + [line for pool in pools.values() for line in pool]:
        env.preload(line, random_line_data(rng))
    watched = list(settings) + ([join_part] if join_part is not None else [])
    watch = LimitWatch(env, watched, join_part, bin(join_ways).count("1") * len(sets))

    written = set()
    issued = 0
    while issued < REQUESTS:
        while env.sb.outstanding() + len(env.up.sent_reads) + len(env.up.sent_writes) >= OUTSTANDING:
            await ClockCycles(env.clock, 1)

        # Back-to-back ops to one set, queued together so that they are accepted in consecutive cycles
        set_index = rng.choice(sets)
        for _ in range(rng.randrange(2, 6)):
            part = rng.randrange(4)
            join = join_part is not None and rng.random() < 0.15
            candidates = [line for line in (join_pool if join else pools[part]) if build.set_of(line) == set_index]
            line = rng.choice(candidates)
            user = user_bits(part=part, core=part, signature=rng.randrange(1 << 14), join=join)
            ident = rng.randrange(8)
            choice = rng.random()
            if choice < 0.4:
                env.up.read(line, ident, user)
            elif choice < 0.5:
                env.up.read(line, ident, user | user_bits(prefetch=True))
            else:
                env.up.write(line, random_line_data(rng), random_strobe(rng), ident, user)
                written.add(line)
            issued += 1

        if issued % 60 < 5:
            choice = rng.randrange(3)
            if choice == 0:
                watch.queue(0, 0x08, rng.choice((10, 14, 18)))
            elif choice == 1:
                watch.queue(1, 0x00, rng.choice((0x0FF0, 0x00F0, 0xFFFF)))
            else:
                watch.queue(rng.randrange(4), 0x10, rng.randrange(16))
        if rng.random() < 0.3:
            await ClockCycles(env.clock, rng.randrange(1, 6))
    await env.drain()
    await env.quiesce()
    await watch.stop()
    dut._log.info("setting writes %d, occupancy samples %d", watch.writes, watch.samples)
    if not watch.writes:
        env.fail("no setting was written under traffic")
    if join_part is not None and not watch.last.get(join_part):
        env.fail("no join build allocated, so no join line was ever at risk")
    await read_back(env, written)
    env.finish()


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_random_pipeline_hazards(dut):
    await hazard_run(dut, 3, join=False)


async def test_random_pipeline_hazards_with_join(dut):
    await hazard_run(dut, 4, join=True)


# Registered only where the join partition is built, rather than reported as a skipped pass
if os.environ.get("CRL_JOIN", "1") == "1":
    test_random_pipeline_hazards_with_join = cocotb.test(timeout_time=400, timeout_unit="ms")(
        test_random_pipeline_hazards_with_join)
