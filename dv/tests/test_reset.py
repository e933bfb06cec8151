# Reset under traffic and in a maintenance walk, and the first accesses after it

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotbext.axi.axi_channels import AxiWTransaction

import crl_cov
from crl_env import FULL_STRB, OKAY, Env, Request, Scoreboard, random_line_data, to_int, user_bits
from crl_maint_model import (OP_FLUSH, REG_MAINT_CMD, REG_MAINT_STATUS, REG_MAINT_TARGET, SCOPE_PARTITION,
                             SCOPE_SLICE, STATUS_BUSY)
from test_maint import (ApbPort, Placed, expect_reg, maint_env, racing_traffic, reg_read, spread,
                        spread_sets, start_command, take_over, wait_done, walk_limit)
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
        if env.cycle - release > env.build.init_walk + 200:
            env.fail("no ready after the init walk")
    walk = env.cycle - release
    expected = env.build.init_walk
    if not expected <= walk <= expected + WALK_SLACK:
        env.fail(f"ready {walk} cycles after reset, expected {expected} to {expected + WALK_SLACK}")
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


# Maintenance walk cut by reset
@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_reset_during_maintenance(dut):
    env = maint_env(dut, latency=30)
    await env.start()
    rng = random.Random(env.build.seed * 79)
    placed = Placed(env)
    spread(env, placed, [1, 2], spread_sets(env, 8), 6, rng, kinds=("write", "partial"))
    await placed.install()
    lines = sorted(placed.owner)
    before = {line: {env.mem.data(line), env.model.image(line)} for line in lines}

    # Reset halfway through a partition flush
    others = [env.build.line_of(set_index, 0x1200 + index) for index, set_index in enumerate(spread_sets(env, 6, 5))]
    for line in others:
        env.preload(line, random_line_data(rng))
    take_over(env, placed, write_backs=True)
    stop = {"now": False}
    traffic = cocotb.start_soon(racing_traffic(env, rng, [(3, others, True)], stop))
    await start_command(env, OP_FLUSH, SCOPE_PARTITION, part=1)
    await ClockCycles(env.clock, env.build.sets // 2)
    status = await reg_read(env, REG_MAINT_STATUS)
    if not status & STATUS_BUSY:
        env.fail(f"MAINT_STATUS {status:#x} halfway through a partition flush, BUSY expected")
    traffic.cancel()
    await env.reset(wait_init=False)
    env.sb = Scoreboard(env)
    env.sb.model = env.model
    env.model.maint.exact = True

    # Reset values, then an empty slice
    for offset in (REG_MAINT_STATUS, REG_MAINT_CMD, REG_MAINT_TARGET):
        await expect_reg(env, offset, "after reset in a walk: ")
    await env.wait_init()
    for line in lines:
        if env.mem.data(line) not in before[line]:
            env.fail(f"memory of {line:#x} after reset holds neither its old nor its written value")
    reads = len(env.mem.read_log)
    for index, line in enumerate(lines):
        env.up.read(line, ident=index % 8)
    await env.drain()
    fetched = {line for _, line, _ in env.mem.read_log[reads:]}
    if fetched != set(lines):
        env.fail(f"{len(set(lines) - fetched)} lines still cached after reset")

    # Engine usable again
    run = await start_command(env, OP_FLUSH, SCOPE_SLICE)
    await wait_done(env, run, walk_limit(env))
    await expect_reg(env, REG_MAINT_STATUS, "flush after reset: ")
    env.finish()


# Accesses in the first cycle after reset
async def apb_in_first_cycle(env, offset, value=None):
    await RisingEdge(env.reset_signal)
    return await ApbPort(env).transfer(offset, value, setup_now=True)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_apb_first_cycle_after_reset(dut):
    env = Env(dut)
    await env.start()

    for offset, value in ((0x000, None), (0x010, 0x0000_0009), (0x00C, None), (0x018, 0x3)):
        access = cocotb.start_soon(apb_in_first_cycle(env, offset, value))
        await env.reset(wait_init=False)
        data, error, closing = await access
        if closing != env.reset_release_cycle + 1:
            env.fail(f"access to {offset:#05x} closed in cycle {closing}, reset ended in {env.reset_release_cycle}")
        if error:
            env.fail(f"access to {offset:#05x} in the first cycle after reset answered PSLVERR")
        if value is None:
            expected = 0 if offset == 0x00C else env.model.read_reg(offset)
            if data != expected:
                env.fail(f"read of {offset:#05x} in the first cycle after reset gave {data:#x}, expected {expected:#x}")
        else:
            env.model.write_reg(offset, value)
            seen = await env.reg_read(offset)
            if seen != env.model.read_reg(offset):
                env.fail(f"{offset:#05x} reads {seen:#x} after its write in the first cycle after reset")
        crl_cov.sample_first_cycle("apb")
        await env.wait_init()
    env.finish()


def drive_address(env, channel, line, ident, user):
    """Put one AR or AW beat on the pins and raise its valid."""
    dut = env.dut
    for name, value in (("addr", line), ("id", ident), ("len", 0), ("size", 6), ("burst", 1),
                        ("cache", 3), ("user", user), ("lock", 0), ("prot", 0), ("qos", 0)):
        getattr(dut, f"s_axi_{channel}{name}").value = value
    getattr(dut, f"s_axi_{channel}valid").value = 1


def drive_read(env, line, ident, user=0):
    """Put a read on the AR pins directly and hand it to the monitor."""
    request = Request("read", line, ident, user, 0)
    env.up.sent_reads.append(request)
    drive_address(env, "ar", line, ident, user)
    return request


def drive_write(env, line, data, ident, user=0):
    request = Request("write", line, ident, user, 0, data, FULL_STRB)
    env.up.sent_writes.append(request)
    drive_address(env, "aw", line, ident, user)
    env.up.w.send_nowait(AxiWTransaction(wdata=to_int(data), wstrb=FULL_STRB, wlast=1))
    return request


async def held_until_accepted(env, request, valid, limit):
    for _ in range(limit):
        await FallingEdge(env.clock)
        if request.accept_cycle is not None:
            valid.value = 0
            return
    env.fail(f"{request.describe()} not accepted within {limit} cycles")


async def request_at(env, kind, line, data, after_walk=None):
    """Drive a request from the end of reset, or from the cycle `after_walk` cycles after it."""
    dut = env.dut
    await RisingEdge(env.reset_signal)
    if after_walk is not None:
        while env.cycle < env.reset_release_cycle + after_walk - 1:
            await FallingEdge(env.clock)
    if kind == "read":
        request = drive_read(env, line, ident=5, user=user_bits(part=2))
        valid = dut.s_axi_arvalid
    else:
        request = drive_write(env, line, data, ident=5, user=user_bits(part=2))
        valid = dut.s_axi_awvalid
    await held_until_accepted(env, request, valid, env.build.init_walk + 400)
    return request


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_axi_first_cycle_after_reset_and_walk(dut):
    env = Env(dut)
    await env.start()
    rng = env.rng
    lines = [env.build.line_of(60 + index, 0x1300) for index in range(4)]
    for line in lines:
        env.preload(line, random_line_data(rng))

    # Valid from the end of reset
    walks = {}
    for kind, line in (("read", lines[0]), ("write", lines[1])):
        task = cocotb.start_soon(request_at(env, kind, line, random_line_data(rng), None))
        await env.reset(wait_init=False)
        request = await task
        walks[kind] = request.accept_cycle - env.reset_release_cycle
        dut._log.info("%s held from reset accepted %d cycles after it (init walk %d)", kind, walks[kind],
                      env.build.init_walk)
        await env.wait_request(request)
        if request.resp != OKAY:
            env.fail(f"{kind} held from reset answered {request.resp}")
        if not env.build.init_walk <= walks[kind] <= env.build.init_walk + WALK_SLACK:
            env.fail(f"{kind} held from reset accepted {walks[kind]} cycles after it, the walk takes "
                     f"{env.build.init_walk}")
        crl_cov.sample_first_cycle(kind)
        await env.drain()
        await env.quiesce()
        await read_back(env, lines)
    if walks["read"] != walks["write"]:
        env.fail(f"ARREADY rose {walks['read']} and AWREADY {walks['write']} cycles after reset, both rise "
                 f"one cycle after the walk")

    # Valid from the end of the walk
    for kind, line in (("read", lines[2]), ("write", lines[3])):
        task = cocotb.start_soon(request_at(env, kind, line, random_line_data(rng), walks[kind]))
        await env.reset(wait_init=False)
        request = await task
        if request.accept_cycle != env.reset_release_cycle + walks[kind]:
            env.fail(f"{kind} valid from the walk's end accepted {request.accept_cycle - env.reset_release_cycle} "
                     f"cycles after reset, the channel became ready at {walks[kind]}")
        await env.wait_request(request)
        await env.drain()
        await env.quiesce()
        await read_back(env, lines)
    env.finish()
