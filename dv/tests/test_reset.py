# Reset under traffic, and the first access after the init walk

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import crl_cov
from crl_env import FULL_STRB, OKAY, Env, random_line_data
from test_random import build_pool, random_traffic, read_back

WALK_SLACK = 3


async def first_access_after_walk(env, channel):
    """Queue one request before the walk ends and check it goes in on the first ready edge."""
    rng = env.rng
    line = env.build.line_of(rng.randrange(env.build.sets), rng.randrange(1, 1 << 16))
    if channel == "read":
        request = env.up.read(line, ident=9)
        ready = env.dut.s_axi_arready
    else:
        request = env.up.write(line, random_line_data(rng), FULL_STRB, ident=9)
        ready = env.dut.s_axi_awready
    release = env.reset_release_cycle
    while ready.value != 1:
        await RisingEdge(env.clock)
        for name in ("m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid"):
            if getattr(env.dut, name).value == 1:
                env.fail(f"{name} high during the init walk")
        if env.cycle - release > env.build.sets + 200:
            env.fail("no ready after the init walk")
    walk = env.cycle - release
    if not env.build.sets <= walk <= env.build.sets + WALK_SLACK:
        env.fail(f"ready {walk} cycles after reset, expected {env.build.sets} to {env.build.sets + WALK_SLACK}")
    await env.wait_request(request)
    if request.accept_cycle - release != walk:
        env.fail(f"request accepted {request.accept_cycle - release} cycles after reset, ready rose at {walk}")
    if request.resp != OKAY:
        env.fail(f"first {channel} after reset answered {request.resp}")
    crl_cov.sample_first_cycle(channel)


async def reset_mid_traffic(env, rng, pool, channel, cycles_before):
    traffic = cocotb.start_soon(random_traffic(env, rng, pool, 100000))
    await ClockCycles(env.clock, cycles_before)
    traffic.cancel()
    await env.reset(wait_init=False)
    await first_access_after_walk(env, channel)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_reset_under_traffic(dut):
    env = Env(dut, latency=40)
    rng = random.Random(env.build.seed * 77)
    await env.start()
    env.up.set_backpressure(rng, 0.3)
    env.mem.set_backpressure(rng, 0.3)
    pool = build_pool(env, rng, [40, 44, 48], 20, 8)

    for index, channel in enumerate(("read", "write", "read")):
        await reset_mid_traffic(env, rng, pool, channel, 400 + 173 * index)
        env.up.set_backpressure(rng, 0.3)
        env.mem.set_backpressure(rng, 0.3)

    written = await random_traffic(env, rng, pool, 300)
    await read_back(env, written | set(pool))
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_reset_with_dirty_lines(dut):
    env = Env(dut)
    await env.start()
    rng = env.rng
    lines = [env.build.line_of(50, tag) for tag in range(1, 9)]
    for line in lines:
        env.preload(line, random_line_data(rng))
        env.up.write(line, random_line_data(rng), FULL_STRB)
    await env.drain()

    # Dirty lines are dropped by reset, so memory keeps its old bytes.
    await env.reset(wait_init=False)
    await first_access_after_walk(env, "write")
    for line in lines:
        env.up.read(line)
    await env.drain()
    env.finish()
