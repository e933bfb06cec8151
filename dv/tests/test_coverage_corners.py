# Write-back buffer, pending-fill and partition corners reached from the ports

import random

import cocotb
from cocotb.triggers import ClockCycles

import crl_cov
from crl_env import FULL_STRB, OKAY, Env, random_line_data, user_bits
from crl_serial import _resp, check_counters, serial_op
from test_random import build_pool, random_traffic, read_back
from test_feedback import LEVEL_MAX, Intervals, Sideband, core_user, program, set_lines

PART_CONFIG = 0x200
PART_STRIDE = 0x20
WAYS = 16
WBB_ENTRIES = 16
PARTIAL = 0x00FF_0000_F0F0_000F


async def set_way_mask(env, part, mask):
    offset = PART_CONFIG + PART_STRIDE * part
    await env.reg_write(offset, mask)
    env.model.write_reg(offset, mask)


def pause_writes(env, paused):
    env.mem.aw.pause = paused
    env.mem.w.pause = paused


async def step(env, kind, addr, data=None, strb=FULL_STRB, user=0, ident=0, settle=40):
    """One request against the model's exact view, for when the downstream side cannot go idle."""
    env.sb.use_model = False
    if kind == "read":
        outcome = env.model.serial_read(addr, user)
        request = env.up.read(addr, ident, user)
        request.expect_data = bytes(outcome.data)
    else:
        outcome = env.model.serial_write(addr, data, strb, user)
        request = env.up.write(addr, data, strb, ident, user)
    request.expect_resp = _resp(outcome.resp)
    await env.wait_request(request)
    await ClockCycles(env.clock, settle)
    return outcome


async def wbb_read(env, line, user=0):
    """A demand read of a line waiting in the WBB: its data, no memory read, counted as a miss."""
    reads = len(env.mem.read_log)
    request = env.up.read(line, 0, user)
    request.expect_resp = OKAY
    request.expect_data = env.model.image(line)
    await env.wait_request(request)
    await ClockCycles(env.clock, 20)
    if any(seen == line for _, seen, _ in env.mem.read_log[reads:]):
        env.fail(f"read of {line:#x} in the WBB went to memory")
    env.model.count[user & 0xF]["misses"] += 1
    crl_cov.sample_outcome("wbb")


async def wait_written(env, line, count=1, limit=2000):
    for _ in range(limit):
        if sum(1 for _, seen, _, _ in env.mem.write_log if seen == line) >= count:
            return
        await ClockCycles(env.clock, 1)
    env.fail(f"write-back of {line:#x} not seen within {limit} cycles")


def memory_writes(env, line):
    return [data for _, seen, data, _ in env.mem.write_log if seen == line]


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_every_partition(dut):
    env = Env(dut)
    await env.start()
    rng = env.rng
    lines = [env.build.line_of(60 + part, 0x40 + part) for part in range(16)]
    for part, line in enumerate(lines):
        env.preload(line, random_line_data(rng))
        await serial_op(env, "read", line, user=user_bits(part=part, core=part))
        await serial_op(env, "write", line, random_line_data(rng), PARTIAL, user=user_bits(part=part))
        await serial_op(env, "read", line, user=user_bits(part=(part + 5) % 16))
    await check_counters(env, range(16))
    env.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_way_mask_noalloc(dut):
    env = Env(dut)
    await env.start()
    rng = env.rng
    set_index = 70
    lines = [env.build.line_of(set_index, tag) for tag in range(1, 6)]
    for line in lines:
        env.preload(line, random_line_data(rng))

    # Partition 3 may allocate nowhere, so it reads and writes around the cache
    await set_way_mask(env, 3, 0)
    masked = user_bits(part=3)
    await serial_op(env, "read", lines[0], user=masked)
    await serial_op(env, "read", lines[1], user=masked | user_bits(prefetch=True))
    await serial_op(env, "write", lines[2], random_line_data(rng), PARTIAL, user=masked)
    await serial_op(env, "write", lines[3], random_line_data(rng), FULL_STRB, user=masked)

    # Lines of partition 0 still hit for partition 3
    await serial_op(env, "read", lines[4])
    await serial_op(env, "write", lines[4], random_line_data(rng), PARTIAL, user=masked)
    for line in lines:
        await serial_op(env, "read", line)
    await check_counters(env, [0, 3])
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_wbb_unsent_entries(dut):
    env = Env(dut)
    await env.start()
    rng = env.rng
    full_set, spill_set = 80, 84
    first = [env.build.line_of(full_set, tag) for tag in range(1, WAYS + 1)]
    second = [env.build.line_of(spill_set, tag) for tag in range(1, WAYS + 1)]

    # Two partitions share the work, because one partition may hold only 12 WBB entries
    for index, line in enumerate(first + second):
        await serial_op(env, "write", line, random_line_data(rng), FULL_STRB, user=user_bits(part=index % 2))
    await set_way_mask(env, 5, 0)

    # Sixteen dirty victims wait in the WBB while memory takes no writes
    pause_writes(env, True)
    newcomers = [env.build.line_of(full_set, tag) for tag in range(0x100, 0x100 + WAYS)]
    for line in newcomers:
        env.preload(line, random_line_data(rng))
    for index, line in enumerate(newcomers[:3]):
        await step(env, "read", line, user=user_bits(part=index % 2))

    # Reads are served from the unsent entries, a partial write merges into one and a
    # full-line write takes its line back and cancels the entry
    await wbb_read(env, first[0])
    await wbb_read(env, first[1], user_bits(part=2))
    merged = random_line_data(rng)
    env.model.apply_write(first[1], merged, PARTIAL, 0)
    env.model.count[0]["misses"] += 1
    request = env.up.write(first[1], merged, PARTIAL)
    await env.wait_request(request)
    await wbb_read(env, first[1])
    cancelled = random_line_data(rng)
    await step(env, "write", first[2], cancelled, FULL_STRB)
    await step(env, "read", first[2])

    for index, line in enumerate(newcomers[3:]):
        await step(env, "read", line, user=user_bits(part=index % 2))

    # A partition that may not allocate overwrites a queued entry instead
    overwrite = random_line_data(rng)
    env.model.apply_write(first[12], overwrite, FULL_STRB, 0)
    env.model.count[5]["misses"] += 1
    request = env.up.write(first[12], overwrite, FULL_STRB, user=user_bits(part=5))
    await env.wait_request(request)
    await wbb_read(env, first[12])

    # WBB hits pile up behind a stalled R channel
    env.sb.use_model = True
    env.up.r.pause = True
    stalled = [env.up.read(line, ident=10 + index) for index, line in enumerate(first[4:12])]
    await ClockCycles(env.clock, 100)
    env.up.r.pause = False
    for request in stalled:
        await env.wait_request(request)

    # The WBB is full, so a dirty eviction and a noalloc write wait for room
    spill = [env.build.line_of(spill_set, tag) for tag in range(0x200, 0x204)]
    waiting = [env.up.read(spill[0], ident=1, user=user_bits(part=2)),
               env.up.read(spill[1], ident=2, user=user_bits(part=2, prefetch=True))]
    noalloc = env.build.line_of(90, 0x33)
    waiting.append(env.up.write(noalloc, random_line_data(rng), PARTIAL, ident=3, user=user_bits(part=5)))
    waiting.append(env.up.read(spill[2], ident=4, user=user_bits(part=3)))
    waiting.append(env.up.read(spill[3], ident=5, user=user_bits(part=3)))
    waiting.append(env.up.read(first[3], ident=6))
    await ClockCycles(env.clock, 300)
    if env.mem.write_log:
        env.fail("memory accepted a write while AWREADY and WREADY were held low")

    pause_writes(env, False)
    for request in waiting:
        await env.wait_request(request)
    await env.quiesce()
    if any(data != cancelled for data in memory_writes(env, first[2])):
        env.fail(f"cancelled write-back of {first[2]:#x} reached memory with the old data")
    await read_back(env, set(first + second + newcomers + spill + [noalloc]))
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_wbb_sent_entry_overtaken(dut):
    env = Env(dut)
    await env.start()
    rng = env.rng
    set_index = 96
    target = env.build.line_of(set_index, 1)
    others = [env.build.line_of(set_index, tag) for tag in range(2, WAYS + 1)]
    for line in others:
        env.preload(line, random_line_data(rng))

    # The target is the only dirty line and sits in way 0, so the next miss evicts it
    old = random_line_data(rng)
    await serial_op(env, "write", target, old, FULL_STRB)
    for line in others:
        await serial_op(env, "read", line)

    # Its write-back is sent but gets no B, then a full-line write brings it back
    env.mem.b.pause = True
    await step(env, "read", env.build.line_of(set_index, 0x300))
    await wait_written(env, target)
    new = random_line_data(rng)
    await step(env, "write", target, new, FULL_STRB)

    # Misses evict it again while the first write-back still waits for its B
    tag = 0x301
    while env.model.line_state(target) is not None:
        outcome = await step(env, "read", env.build.line_of(set_index, tag), settle=10)
        tag += 1
        if tag > 0x301 + 3 * WAYS:
            env.fail(f"model never evicted {target:#x}")
    await ClockCycles(env.clock, 100)
    if len(memory_writes(env, target)) != 1:
        env.fail(f"second write-back of {target:#x} left before the B of the first")
    await wbb_read(env, target)

    env.mem.b.pause = False
    await env.quiesce()
    writes = memory_writes(env, target)
    if writes != [old, new]:
        env.fail(f"memory saw {len(writes)} writes of {target:#x}, expected the old line then the new one")
    if env.mem.data(target) != env.model.image(target):
        env.fail(f"memory holds the wrong value for {target:#x} after the drain ({outcome.kind})")
    await check_counters(env, [0])
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_all_ways_pending(dut):
    env = Env(dut)
    await env.start()
    rng = env.rng
    set_index = 110
    held = [env.build.line_of(set_index, tag) for tag in range(1, WAYS + 1)]
    late = env.build.line_of(set_index, 0x55)
    prefetch = env.build.line_of(set_index, 0x56)
    for line in held + [late, prefetch]:
        env.preload(line, random_line_data(rng))
    for line in held:
        env.mem.hold(line)

    # Every way of the set waits for a fill
    misses = [env.up.read(line, ident=index) for index, line in enumerate(held)]
    for _ in range(400):
        if len(env.mem.read_log) == WAYS:
            break
        await ClockCycles(env.clock, 1)
    else:
        env.fail(f"{len(env.mem.read_log)} of {WAYS} misses reached memory")

    # A demand miss must wait for one of those fills, so it reads nothing yet
    waiter = env.up.read(late, ident=20)
    env.up.read(prefetch, ident=21, user=user_bits(prefetch=True))
    await ClockCycles(env.clock, 300)
    if waiter.done.is_set() or any(line == late for _, line, _ in env.mem.read_log):
        env.fail(f"read of {late:#x} did not wait for a way of set {set_index}")

    for line in held[::-1]:
        env.mem.release(line)
        await ClockCycles(env.clock, 7)
    for request in misses + [waiter]:
        await env.wait_request(request)
    await env.drain()
    env.finish()


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_random_noalloc_partitions(dut):
    # Two of four partitions allocate nowhere, so their writes reach the WBB beside dirty victims
    env = Env(dut, latency=30)
    rng = random.Random(env.build.seed * 1000 + 7)
    await env.start()
    await set_way_mask(env, 2, 0)
    await set_way_mask(env, 3, 0)
    env.up.set_backpressure(rng, 0.3)
    env.up.set_gaps(rng, 0.1)
    env.mem.set_backpressure(rng, 0.4)
    pool = build_pool(env, rng, [8, 12, 16], 20, 8)
    written = await random_traffic(env, rng, pool, 800)
    await read_back(env, written)
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_noalloc_read_with_mshrs_busy(dut):
    env = Env(dut)
    await env.start()
    rng = env.rng
    await set_way_mask(env, 4, 0)
    held = [env.build.line_of(200 + index, 0x10 + index) for index in range(env.build.mshrs)]
    for line in held:
        env.preload(line, random_line_data(rng))
        env.mem.hold(line)
    misses = [env.up.read(line, ident=index) for index, line in enumerate(held)]
    for _ in range(1000):
        if len(env.mem.read_log) == len(held):
            break
        await ClockCycles(env.clock, 1)
    else:
        env.fail(f"{len(env.mem.read_log)} of {len(held)} misses reached memory")

    # Every MSHR is busy, so the noalloc read has to wait for one
    around = env.build.line_of(300, 0x77)
    env.preload(around, random_line_data(rng))
    waiter = env.up.read(around, ident=100, user=user_bits(part=4))
    await ClockCycles(env.clock, 200)
    if any(line == around for _, line, _ in env.mem.read_log):
        env.fail(f"noalloc read of {around:#x} reached memory with every MSHR busy")
    for line in held:
        env.mem.release(line)
    for request in misses + [waiter]:
        await env.wait_request(request)
    await env.drain()
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_read_behind_partial_noalloc_write(dut):
    env = Env(dut)
    await env.start()
    rng = env.rng
    await set_way_mask(env, 3, 0)
    masked = user_bits(part=3)
    line = env.build.line_of(120, 0x21)
    env.preload(line, random_line_data(rng))
    await serial_op(env, "read", line, user=masked)

    # The partial write waits in the WBB, and the read behind it must see the merged line
    pause_writes(env, True)
    env.sb.use_model = True
    env.up.write(line, random_line_data(rng), PARTIAL, ident=1, user=masked)
    reader = env.up.read(line, ident=2, user=masked)
    await ClockCycles(env.clock, 200)
    pause_writes(env, False)
    await env.wait_request(reader)
    await env.drain()
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_feedback_levels_held_at_limits(dut):
    env = Env(dut)
    await env.start()
    sideband = Sideband(env)
    accurate, useless = 6, 7
    cores = [accurate, useless]

    # Levels start at the maximum, which is also the minimum here. A zero late threshold lets
    # the accurate core step up, and a zero pollution threshold makes the other core step down.
    await program(env, accuracy_low=0, accuracy_high=50, late_high=0, pollution_high=0, min_level=LEVEL_MAX)
    intervals = Intervals(env, sideband, 4000, cores)
    await intervals.begin()
    tag = 0x900
    for step in range(3):
        used, unused = set_lines(env, 90 + step, (tag, tag + 1))
        tag += 2
        await intervals.op(serial_op, env, "read", used, user=core_user(accurate, prefetch=True))
        await intervals.op(serial_op, env, "read", used, user=core_user(accurate))
        await intervals.op(serial_op, env, "read", unused, user=core_user(useless, prefetch=True))
    await intervals.close()

    if env.build.feedback:
        rules = env.model.feedback_unit.rules
        if (rules[accurate], rules[useless]) != ("step up", "step down"):
            env.fail(f"model: rules {rules[accurate]} and {rules[useless]}, the case needs a step up and a step down")
        if env.model.feedback_unit.levels[accurate] != LEVEL_MAX or env.model.feedback_unit.levels[useless] != LEVEL_MAX:
            env.fail("model: a level left the maximum")
        crl_cov.sample_feedback_limit("step up at maximum")
        crl_cov.sample_feedback_limit("step down at minimum")
    env.finish()
