# Random traffic on every partition and both channels under changing budgets

import cocotb

from crl_mbr_model import (
    BURST,
    LIMIT,
    MAX_LEVEL,
    MAX_RATE,
    MIN_LEVEL,
    MIN_RATE,
    READ_BEATS,
    REG_CTRL,
    REG_ERR_ADDR_HI,
    REG_ERR_ADDR_LO,
    REG_ERR_COUNT,
    REG_ERR_ID,
    REG_ERR_STATUS,
    REG_IRQ_ENABLE,
    REG_PORT_LEVEL,
    REG_PORT_RATE,
    THROTTLED,
    WRITE_BEATS,
    part_reg,
    rate_code,
)
from mbr_env import MbrEnv

PHASES = 24
# Phases from here on let the master ignore its credits, so that requests park
PARKING_PHASE = 20
PHASE_CYCLES = 1500


async def random_budget(env, part):
    rng = env.rng
    choice = rng.random()
    strb = rng.choice((0xF, 0xF, 0xF, 0x1, 0x2, 0x3))
    if choice < 0.3:
        await env.reg_write(part_reg(part, MIN_RATE), rng.randint(0, 0x600), strb)
    elif choice < 0.6:
        await env.reg_write(part_reg(part, MAX_RATE), rng.randint(0x100, 0x2000), strb)
    elif choice < 0.8:
        await env.reg_write(part_reg(part, BURST), rng.choice((0, 1, 2, 4, 8, 16, 32, 64)), strb)
    else:
        await env.reg_write(part_reg(part, LIMIT), int(rng.random() < 0.4), strb)


async def read_state(env):
    rng = env.rng
    for part in rng.sample(range(env.config.parts), 3):
        for offset in (READ_BEATS, WRITE_BEATS, THROTTLED, MIN_LEVEL, MAX_LEVEL):
            await env.reg_read(part_reg(part, offset))
    for addr in (REG_PORT_LEVEL, REG_ERR_STATUS, REG_ERR_COUNT, REG_ERR_ADDR_LO, REG_ERR_ADDR_HI, REG_ERR_ID):
        await env.reg_read(addr)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_random(dut):
    env = MbrEnv(dut)
    rng = env.rng
    parts = env.config.parts
    env.ctrl.latency = (1, rng.choice((4, 12, 30)))
    env.ctrl.stall = rng.choice((0.0, 0.1, 0.3))
    env.ctrl.response_stall = 0.1
    env.ctrl.error_rate = 0.02
    env.up.r_stall = 0.1
    env.up.b_stall = 0.1
    env.up.gap = 0.05
    await env.start()
    await env.reg_write(REG_IRQ_ENABLE, 1)

    # Budgets: a few partitions under a hard limit, some guaranteed bandwidth
    for part in range(parts):
        await env.configure(part, min_rate=rng.choice((0, 0, 0.05, 0.1)), max_rate=rng.choice((0.05, 0.2, 0.5, 2.0)),
                            burst=rng.choice((1, 4, 16, 64)), hard_limit=rng.random() < 0.3)
    await env.reg_write(REG_PORT_RATE, rate_code(rng.choice((0.6, 0.94, 1.5))))

    # Shared small ID pool on half of the partitions, so that same-ID links form across them
    shared = [rng.getrandbits(env.config.id_w) for _ in range(6)]
    for part in range(parts):
        ids = shared if part % 2 else None
        for channel in ("ar", "aw"):
            env.stream(part, channel, ids=ids, burst_chance=0.03, backlog=rng.randint(1, 3), random_fields=True,
                       partial_chance=0.3)

    parking = rng.random() < 0.5
    for phase in range(PHASES):
        if parking and phase == PARKING_PHASE:
            env.set_credit_mode(False)
        for _ in range(rng.randint(2, 6)):
            await random_budget(env, rng.randrange(parts))
            await env.cycles(rng.randint(0, 40))
        if rng.random() < 0.3:
            await env.reg_write(REG_PORT_RATE, rate_code(rng.choice((0.3, 0.94, 2.0))))
        if rng.random() < 0.2:
            await env.reg_write(REG_CTRL, 0)
            await env.cycles(rng.randint(50, 300))
            await env.reg_write(REG_CTRL, 1)
        # Controller behaviour for the phase
        env.ctrl.beat_rate = 0.94 if rng.random() < 0.25 else None
        env.ctrl.stall = rng.choice((0.0, 0.1, 0.3))
        env.up.r_stall = env.up.b_stall = rng.choice((0.0, 0.1, 0.5))
        env.up.w_lead = rng.choice((0, 0, 1, 2))
        if rng.random() < 0.3:
            part = rng.randrange(parts)
            await env.reg_write(part_reg(part, rng.choice((READ_BEATS, WRITE_BEATS, THROTTLED))), 0)
        await read_state(env)
        await env.cycles(PHASE_CYCLES)

    # Wind down without limits so that every partition drains
    for flow in list(env.streams):
        flow.stop()
    for part in range(parts):
        await env.reg_write(part_reg(part, LIMIT), 0)
    await env.drain(limit=40000)
    await read_state(env)
    await env.reg_write(REG_ERR_STATUS, 1)
    await env.reg_read(REG_ERR_STATUS)
    env.finish()
