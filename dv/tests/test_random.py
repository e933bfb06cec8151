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
