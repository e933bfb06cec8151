# Serialized requests compared with the model's exact outcome

import cocotb

from crl_env import FULL_STRB, Env, random_line_data, random_strobe, user_bits
from crl_serial import check_counters, check_register, serial_op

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
