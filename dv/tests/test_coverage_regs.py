# Every register, byte strobes and refused accesses, checked against the model's register view

import cocotb

from crl_env import Env
from crl_model import RegisterError

VERSION = 0x004
PIPE_REPLAYS = 0x02C
# VERSION and PIPE_REPLAYS changed with the current register map and have a test of their own
GLOBAL_OFFSETS = [offset for offset in range(0x000, 0x030, 4) if offset not in (VERSION, PIPE_REPLAYS)]
READ_ONLY = (0x000, 0x008, 0x00C, 0x024, 0x028)
RW_GLOBALS = (0x010, 0x014, 0x018)
COUNTER_CLEAR = 0x01C
ERROR_STATUS = 0x020
PART_CONFIG = 0x200
PART_COUNTERS = 0x400
PART_STRIDE = 0x20
PARTS = 16
CONFIG_WORDS = 5
COUNTER_WORDS = 5

# Unmapped gaps, reserved partition words, feedback block and the top half. The maintenance
# registers at 0x100 to 0x10C have tests of their own.
REFUSED = (0x030, 0x080, 0x0FC, 0x110, 0x180, 0x1FC, 0x214, 0x218, 0x21C, 0x3F4, 0x3FC,
           0x414, 0x418, 0x5FC, 0x600, 0x6A0, 0x7FC, 0x800, 0xA04, 0xFFC)


async def expect_read(env, offset):
    address = offset | env.rng.randrange(4)
    try:
        expected = env.model.read_reg(offset)
        refused = False
    except RegisterError:
        expected, refused = 0, True
    seen = await env.reg_read(address, error=refused)
    if seen != expected:
        env.fail(f"read of {address:#05x} gave {seen:#x}, model says {expected:#x}")


async def write(env, offset, value, strb=0xF):
    try:
        env.model.write_reg(offset, value, strb)
        refused = False
    except RegisterError:
        refused = True
    await env.apb.write(offset, value, strb=strb, error_expected=refused)
    return refused


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_register_map(dut):
    env = Env(dut)
    await env.start()
    rng = env.rng

    # Reset values
    for offset in GLOBAL_OFFSETS:
        await expect_read(env, offset)
    for part in range(PARTS):
        for word in range(CONFIG_WORDS):
            await expect_read(env, PART_CONFIG + PART_STRIDE * part + 4 * word)
        for word in range(COUNTER_WORDS):
            await expect_read(env, PART_COUNTERS + PART_STRIDE * part + 4 * word)

    # Unmapped and reserved offsets, and read-only registers
    for offset in REFUSED:
        await expect_read(env, offset)
        await write(env, offset, rng.getrandbits(32))
        await expect_read(env, offset)
    for offset in READ_ONLY + (PART_COUNTERS, PART_COUNTERS + 0x10, PART_COUNTERS + PART_STRIDE * 15 + 0x0C):
        await write(env, offset, rng.getrandbits(32))
        await expect_read(env, offset)

    # Writable registers under random strobes
    offsets = list(RW_GLOBALS)
    offsets += [PART_CONFIG + PART_STRIDE * part + 4 * word for part in range(PARTS) for word in range(CONFIG_WORDS)]
    for _ in range(3):
        rng.shuffle(offsets)
        for offset in offsets:
            await write(env, offset, rng.getrandbits(32), rng.choice((0xF, 0x1, 0x2, 0x3, 0xE, 0x0)))
            await expect_read(env, offset)
    for offset in offsets:
        await expect_read(env, offset)

    # Clear-only registers
    await write(env, COUNTER_CLEAR, rng.getrandbits(32))
    await write(env, ERROR_STATUS, 0x3, strb=0xE)
    await write(env, ERROR_STATUS, 0x3)
    for offset in (COUNTER_CLEAR, ERROR_STATUS):
        await expect_read(env, offset)
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_version_and_replay_count(dut):
    env = Env(dut)
    await env.start()
    for offset in (VERSION, PIPE_REPLAYS):
        await expect_read(env, offset)
        await write(env, offset, env.rng.getrandbits(32))
        await expect_read(env, offset)
    for offset in (0x030, 0x0FC, 0x110):
        await expect_read(env, offset)
    env.finish()
