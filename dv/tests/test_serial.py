# Serialized requests compared with the model's exact outcome

import cocotb

from crl_env import FULL_STRB, LINE_BYTES, OKAY, Env, random_line_data, random_strobe, user_bits
from crl_maint_model import (OP_FLUSH, REG_MAINT_CMD, REG_MAINT_STATUS, REG_MAINT_TARGET, SCOPE_PARTITION,
                             STATUS_DONE, command_value, target_value)
from crl_serial import check_counters, check_parts, check_register, serial_op

REG_ERROR_STATUS = 0x020


def preload_pool(env, sets, tags):
    pool = []
    for set_index in sets:
        for tag in tags:
            line = env.build.line_of(set_index, tag)
            env.preload(line, random_line_data(env.rng))
            pool.append(line)
    return pool


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_directed_sequence(dut):
    env = Env(dut)
    env.check_partitions()
    await env.start()
    rng = env.rng
    set_index = 9
    lines = preload_pool(env, [set_index], range(1, 19))
    user = user_bits(core=2, signature=0x155)

    await serial_op(env, "read", lines[0], user=user)
    await serial_op(env, "read", lines[0], user=user)
    await serial_op(env, "write", lines[0], random_line_data(rng), FULL_STRB, user=user)
    await serial_op(env, "write", lines[1], random_line_data(rng), 0x00FF_0000_0000_FF00, user=user)
    await serial_op(env, "write", lines[2], random_line_data(rng), FULL_STRB, user=user)
    await serial_op(env, "write", lines[3], random_line_data(rng), 0, user=user)
    await serial_op(env, "read", lines[4], user=user_bits(core=3, prefetch=True))
    await serial_op(env, "read", lines[4], user=user_bits(core=3, prefetch=True))
    await serial_op(env, "read", lines[4], user=user)
    for line in lines[5:18]:
        await serial_op(env, "write", line, random_line_data(rng), FULL_STRB, user=user)
    for line in lines:
        await serial_op(env, "read", line, user=user)
    await check_counters(env, [0])
    await check_register(env, REG_ERROR_STATUS)
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_random_serial(dut):
    env = Env(dut)
    env.check_partitions()
    await env.start()
    rng = env.rng
    sets = [3, 4, env.build.sets - 1]
    pool = preload_pool(env, sets, range(0x10, 0x24))
    for _ in range(160):
        line = rng.choice(pool)
        user = user_bits(core=rng.randrange(4), signature=rng.randrange(1 << 14))
        choice = rng.random()
        if choice < 0.4:
            await serial_op(env, "read", line, user=user, ident=rng.randrange(4))
        elif choice < 0.5:
            await serial_op(env, "read", line, user=user | user_bits(prefetch=True), ident=rng.randrange(4))
        else:
            if rng.random() < 0.1:
                user |= user_bits(stash=True)
            await serial_op(env, "write", line + rng.randrange(64), random_line_data(rng),
                            random_strobe(rng), user=user, ident=rng.randrange(4))
    await check_counters(env, [0])
    for line in pool:
        await serial_op(env, "read", line, user=user_bits())
    await check_counters(env, [0])
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_promoted_prefetch_partition(dut):
    # Hold the memory's ARREADY low so that the demand requests merge before the prefetch's AR is
    # sent. The AR and the later write-back must still carry the prefetch's partition.
    env = Env(dut)
    env.check_partitions()
    await env.start()
    rng = env.rng
    model = env.model
    set_index = 21
    line, *others = preload_pool(env, [set_index], range(0x40, 0x51))
    prefetch_user = user_bits(part=5, core=5, prefetch=True)
    demand_user = user_bits(part=1, core=1)
    data = random_line_data(rng)

    env.sb.use_model = False
    model.hold_fill(line)
    expected = model.serial_read(line, prefetch_user)
    model.serial_write(line, data, 0xFF00, demand_user)
    merged = model.serial_read(line, demand_user)
    model.release_fill(line)

    reads_before = len(env.mem.read_log)
    env.mem.ar.pause = True
    prefetch = env.up.read(line, 1, prefetch_user)
    prefetch.expect_resp, prefetch.expect_data = OKAY, bytes(LINE_BYTES)
    await env.cycles(60)
    env.up.write(line, data, 0xFF00, 2, demand_user)
    await env.cycles(60)
    read = env.up.read(line, 3, demand_user)
    read.expect_resp, read.expect_data = OKAY, merged.data
    await env.cycles(60)
    if len(env.mem.read_log) != reads_before:
        env.fail("memory took an AR while its ARREADY was held low")
    env.mem.ar.pause = False
    await env.wait_request(read)
    await env.quiesce()

    seen = [(logged, part) for (_, logged, _), part in
            zip(env.mem.read_log[reads_before:], env.mem.read_parts[reads_before:])]
    want = list(zip(expected.mem_reads, expected.read_parts))
    if seen != want:
        env.fail(f"memory reads of the promoted prefetch {[(hex(a), p) for a, p in seen]}, "
                 f"model says {[(hex(a), p) for a, p in want]}")

    # Evict the line, which the write made dirty, so that its write-back shows the owner.
    evicted = False
    for other in others:
        outcome, _ = await serial_op(env, "read", other, user=demand_user)
        evicted = evicted or outcome.victim == line
    if not evicted:
        env.fail(f"line {line:#x} was never evicted, so its write-back was not seen")
    env.finish()


PART_CONFIG = 0x200
PART_STRIDE = 0x20
REG_STASH_PART = 0x010
REG_JOIN_CTRL = 0x014


async def set_register(env, offset, value):
    await env.reg_write(offset, value)
    env.model.write_reg(offset, value)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_partition_of_each_memory_request(dut):
    # One case for each rule of AxUSER downstream, each from a partition other than zero
    env = Env(dut)
    env.check_partitions()
    await env.start()
    rng = env.rng
    build = env.build
    lines = preload_pool(env, [40, 41, 42, 43], range(0x60, 0x63))

    # Failed fill of a partial write: the write bytes go out with the writer's partition.
    env.mem.read_error_lines.add(lines[0])
    env.model.fill_error(lines[0])
    await serial_op(env, "write", lines[0], random_line_data(rng), 0x0F0F_0000_0000_FF00,
                    user=user_bits(part=6, core=6))
    env.mem.read_error_lines.discard(lines[0])
    await set_register(env, 0x020, 0x3)

    # Stash write miss, allocated in STASH_PART, then written back as its owner
    await set_register(env, REG_STASH_PART, 9)
    await serial_op(env, "write", lines[3], random_line_data(rng), 0xFF, user=user_bits(part=2, stash=True))

    # Noalloc read and write of a partition without ways, and a stash write into it
    await set_register(env, PART_CONFIG + PART_STRIDE * 4, 0)
    await serial_op(env, "read", lines[4], user=user_bits(part=4, core=4))
    await serial_op(env, "write", lines[5], random_line_data(rng), 0xF0F0, user=user_bits(part=4, core=4))
    await set_register(env, REG_STASH_PART, 4)
    outcome, _ = await serial_op(env, "write", lines[6], random_line_data(rng), 0xF000,
                                 user=user_bits(part=3, stash=True))
    if outcome.kind != "noalloc":
        env.fail(f"stash write into a partition without ways was {outcome.kind} in the model")

    # Join build, allocated in the join partition
    if build.join:
        await set_register(env, PART_CONFIG + PART_STRIDE * 7, 0xF000)
        await set_register(env, REG_JOIN_CTRL, 7 << 4 | 1)
        await serial_op(env, "write", lines[9], random_line_data(rng), 0xFF00, user=user_bits(part=1, join=True))
        await serial_op(env, "read", lines[10], user=user_bits(part=5, join=True))

    # Victims of every owner above, by filling their sets from partition 8
    victims = set()
    for set_index in (40, 41, 42, 43):
        for tag in range(0x70, 0x82):
            line = build.line_of(set_index, tag)
            outcome, _ = await serial_op(env, "write", line, random_line_data(rng), FULL_STRB, user=user_bits(part=8))
            victims.add(outcome.victim)
    if lines[3] not in victims:
        env.fail(f"the stash line {lines[3]:#x} was never evicted, so its write-back was not seen")

    # Join lines are never victims, so a flush of the join partition writes them back.
    if build.join:
        await set_register(env, REG_MAINT_TARGET, target_value(part=7))
        reads_before, writes_before = len(env.mem.read_log), len(env.mem.write_log)
        command = command_value(OP_FLUSH, SCOPE_PARTITION)
        await env.reg_write(REG_MAINT_CMD, command)
        flush = env.model.write_reg(REG_MAINT_CMD, command)
        for _ in range(100):
            await env.cycles(build.sets)
            if await env.reg_read(REG_MAINT_STATUS) & STATUS_DONE:
                break
        else:
            env.fail("flush of the join partition not done")
        env.model.maint.complete()
        await env.quiesce()
        if len(flush.mem_writes) != 1:
            env.fail(f"the model flushes {len(flush.mem_writes)} join lines, the case needs one")
        check_parts(env, "flush of the join partition", flush, reads_before, writes_before)
    env.finish()
