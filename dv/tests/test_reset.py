# Reset under traffic, in a maintenance walk and for one cycle, its first cycle and the first accesses after it

import logging
import os
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.axi.axi_channels import AxiWTransaction

import crl_cov
from crl_env import (CONTROL_OUTPUTS, FULL_STRB, LINE_BYTES, OKAY, SLVERR, Env, Request, Scoreboard,
                     first_difference, pause_pattern, random_line_data, random_strobe, to_int, user_bits)
from crl_maint_model import (OP_FLUSH, REG_MAINT_CMD, REG_MAINT_STATUS, REG_MAINT_TARGET, SCOPE_PARTITION,
                             SCOPE_SLICE, STATUS_BUSY, STATUS_DONE, command_value, target_value)
from test_maint import (ApbPort, Placed, expect_reg, maint_env, racing_traffic, reg_read, spread,
                        spread_sets, start_command, take_over, wait_done, walk_limit)
from test_random import build_pool, random_traffic, read_back

WALK_SLACK = 3
REG_IRQ_ENABLE = 0x018
REG_ERROR_STATUS = 0x020
REG_FB_INTERVAL = 0x600
STROBE_INTERVAL = 200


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


# First cycle of reset with a transfer held
SETTLE_PS = 200
HELD_CYCLES = 3
HANDSHAKES = (
    ("upstream R", "s_axi_rvalid", "s_axi_rready"),
    ("upstream B", "s_axi_bvalid", "s_axi_bready"),
    ("downstream AR", "m_axi_arvalid", "m_axi_arready"),
    ("downstream AW", "m_axi_awvalid", "m_axi_awready"),
    ("downstream W", "m_axi_wvalid", "m_axi_wready"),
)


def hold_channel(channel, held):
    channel.clear_pause_generator()
    channel.pause = held


async def settled_edge(env):
    """The next rising edge, once the registers it loads show on the outputs."""
    await RisingEdge(env.clock)
    await Timer(SETTLE_PS, "ps")


async def wait_held(env, valids, readies, what, cycles=HELD_CYCLES, limit=4000):
    """Wait until every valid has been high, with its peer's ready low, for `cycles` cycles."""
    dut = env.dut
    run = 0
    for _ in range(limit):
        await settled_edge(env)
        held = all(getattr(dut, name).value == 1 for name in valids)
        held = held and all(getattr(dut, name).value == 0 for name in readies)
        run = run + 1 if held else 0
        if run >= cycles:
            return
    env.fail(f"{what}: {', '.join(valids)} not held high for {cycles} cycles within {limit} cycles")


async def watch_reset(env, what):
    """Every control output low at the falling edge of every later cycle of reset."""
    while True:
        await FallingEdge(env.clock)
        if env.reset_signal.value == 1:
            return
        env.check_outputs(f"in reset ({what})", must_be_low=True)


async def reset_in_held_cycle(env, readies, what, taken, release=()):
    """Lower reset in the current cycle and raise the held channels' readies in it too.

    Every control output must be low within the cycle, and no handshake may complete on the edge
    that samples the reset. `taken` gives what the peers' models have taken so far.
    """
    dut = env.dut
    before = taken()
    env.reset_signal.value = 0
    for name in readies:
        getattr(dut, name).value = 1

    # The drivers lower their readies when they see the reset, so ours are raised again after them.
    await Timer(SETTLE_PS, "ps")
    for name in readies:
        getattr(dut, name).value = 1
    await Timer(SETTLE_PS, "ps")
    for name in readies:
        if getattr(dut, name).value != 1:
            env.fail(f"{what}: the testbench could not raise {name} in the first cycle of reset")
    high = [name for name in CONTROL_OUTPUTS if str(getattr(dut, name).value) != "0"]
    if high:
        env.soft_fail(f"{what}: {', '.join(high)} not low in the first cycle of reset")

    # The pins as the edge that samples the reset sees them
    await FallingEdge(env.clock)
    done = [label for label, valid, ready in HANDSHAKES
            if getattr(dut, valid).value == 1 and getattr(dut, ready).value == 1]
    await settled_edge(env)
    if done:
        env.soft_fail(f"{what}: {', '.join(done)} completed on the edge that samples the reset")
    if taken() != before:
        env.soft_fail(f"{what}: a transfer was taken on the edge that samples the reset")

    watch = cocotb.start_soon(watch_reset(env, what))

    def give_back():
        for channel in release:
            hold_channel(channel, False)

    await env.reset(cycles=4, wait_init=False, before_release=give_back)
    await watch
    await env.wait_init()


async def check_refetched(env, lines, what):
    """After the reset every line is a miss, and its data is what memory held at the reset."""
    reads = len(env.mem.read_log)
    for index, line in enumerate(lines):
        env.up.read(line, ident=index % 8)
    await env.drain()
    fetched = {line for _, line, _ in env.mem.read_log[reads:]}
    kept = sorted(hex(line) for line in set(lines) - fetched)
    if kept:
        env.fail(f"{what}: {', '.join(kept)} still cached after the reset")


async def held_r(env):
    line = env.build.line_of(70, 0x2100)
    env.preload(line, random_line_data(env.rng))
    await env.wait_request(env.up.read(line, ident=3))
    hold_channel(env.up.r, True)
    request = env.up.read(line, ident=3)
    await wait_held(env, ["s_axi_rvalid"], ["s_axi_rready"], "read hit")
    return ["s_axi_rready"], lambda: request.done.is_set(), [env.up.r], [line]


async def held_b(env):
    line = env.build.line_of(71, 0x2200)
    env.preload(line, random_line_data(env.rng))
    hold_channel(env.up.b, True)
    request = env.up.write(line, random_line_data(env.rng), FULL_STRB, ident=4)
    await wait_held(env, ["s_axi_bvalid"], ["s_axi_bready"], "write")
    return ["s_axi_bready"], lambda: request.done.is_set(), [env.up.b], [line]


async def held_ar(env):
    line = env.build.line_of(72, 0x2300)
    env.preload(line, random_line_data(env.rng))
    hold_channel(env.mem.ar, True)
    env.up.read(line, ident=5)
    await wait_held(env, ["m_axi_arvalid"], ["m_axi_arready"], "read miss")
    return ["m_axi_arready"], lambda: len(env.mem.read_log), [env.mem.ar], [line]


async def held_write_back(env):
    """A set full of dirty lines, then a miss to it whose victim's write-back meets AWREADY and WREADY low."""
    lines = [env.build.line_of(73, 0x2400 + index) for index in range(17)]
    for line in lines:
        env.preload(line, random_line_data(env.rng))
    for index, line in enumerate(lines[:16]):
        env.up.write(line, random_line_data(env.rng), FULL_STRB, ident=index % 8)
    await env.drain()
    await env.quiesce()
    hold_channel(env.mem.aw, True)
    hold_channel(env.mem.w, True)
    env.up.read(lines[16], ident=6)
    await wait_held(env, ["m_axi_awvalid", "m_axi_wvalid"], ["m_axi_awready", "m_axi_wready"],
                    "write-back of a dirty victim")
    return ["m_axi_awready", "m_axi_wready"], lambda: len(env.mem.write_log), [env.mem.aw, env.mem.w], lines


async def reset_with_transfer_held(dut, setup, what):
    env = Env(dut)
    await env.start()
    readies, taken, release, lines = await setup(env)
    memory = {line: env.mem.data(line) for line in lines}
    await reset_in_held_cycle(env, readies, what, taken, release)

    # Memory keeps what it held, and the slice starts empty
    for line in lines:
        if env.mem.data(line) != memory[line]:
            env.fail(f"{what}: memory of {line:#x} changed across the reset, "
                     f"{first_difference(memory[line], env.mem.data(line))}")
    await check_refetched(env, lines, what)
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_reset_first_cycle_upstream_r(dut):
    await reset_with_transfer_held(dut, held_r, "R held by RREADY")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_reset_first_cycle_upstream_b(dut):
    await reset_with_transfer_held(dut, held_b, "B held by BREADY")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_reset_first_cycle_downstream_ar(dut):
    await reset_with_transfer_held(dut, held_ar, "AR held by ARREADY")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_reset_first_cycle_write_back(dut):
    await reset_with_transfer_held(dut, held_write_back, "write-back held by AWREADY and WREADY")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_reset_first_cycle_interrupt(dut):
    env = Env(dut)
    await env.start()
    await env.reg_write(REG_IRQ_ENABLE, 0x3)
    env.model.write_reg(REG_IRQ_ENABLE, 0x3)
    line = env.build.line_of(74, 0x2500)
    env.preload(line, random_line_data(env.rng))
    env.mem.read_error_lines.add(line)
    env.model.fill_error(line)
    request = env.up.read(line, ident=2)
    request.expect_resp = SLVERR
    request.expect_data = bytes(LINE_BYTES)
    await env.wait_request(request)
    await wait_held(env, ["irq"], [], "interrupt of a fill error")
    await reset_in_held_cycle(env, [], "interrupt", lambda: None)

    env.mem.read_error_lines.clear()
    for offset in (REG_IRQ_ENABLE, REG_ERROR_STATUS):
        await expect_reg(env, offset, "after reset: ")
    if env.dut.irq.value != 0:
        env.fail("interrupt high after reset")
    env.finish()


async def test_reset_first_cycle_throttle_strobe(dut):
    env = Env(dut)
    await env.start()
    await env.reg_write(REG_FB_INTERVAL, STROBE_INTERVAL)
    env.model.write_reg(REG_FB_INTERVAL, STROBE_INTERVAL)
    await wait_held(env, ["throttle_valid"], [], "throttle strobe", cycles=1, limit=3 * STROBE_INTERVAL)
    await reset_in_held_cycle(env, [], "throttle strobe", lambda: None)

    # FB_INTERVAL is zero again, so no interval runs
    await expect_reg(env, REG_FB_INTERVAL, "after reset: ")
    for _ in range(3 * STROBE_INTERVAL):
        await settled_edge(env)
        if env.dut.throttle_valid.value != 0:
            env.fail("throttle strobe after reset with FB_INTERVAL at zero")
    env.finish()


# The lean build has no feedback unit and its strobe never fires, so the case exists only where
# feedback is built.
if os.environ.get("CRL_FEEDBACK", "1") == "1":
    test_reset_first_cycle_throttle_strobe = cocotb.test(timeout_time=20, timeout_unit="ms")(
        test_reset_first_cycle_throttle_strobe)


# One-cycle reset with many reads outstanding
READS_OUTSTANDING = 24
LOADED_OUTSTANDING = 40
FILL_LATENCY = 160
LATENCY_AFTER = 40
REQUESTS_AFTER = 400
LOAD_LIMIT = 3000


def reads_outstanding(env):
    parked = int(env.parked["ar"] is not None)
    return parked + sum(len(queue) for queue in env.sb.reads.values())


async def loaded_traffic(env, rng, pool):
    """Three reads to a write until cancelled, with up to LOADED_OUTSTANDING requests in flight."""
    while True:
        while env.sb.outstanding() + len(env.up.sent_reads) + len(env.up.sent_writes) >= LOADED_OUTSTANDING:
            await ClockCycles(env.clock, 1)
        line = rng.choice(pool)
        ident = rng.randrange(8)
        user = user_bits(part=rng.randrange(4), core=rng.randrange(16), signature=rng.randrange(1 << 14))
        if rng.random() < 0.75:
            env.up.read(line + rng.randrange(64), ident, user)
        else:
            env.up.write(line + rng.randrange(64), random_line_data(rng), random_strobe(rng), ident, user)
        if rng.random() < 0.1:
            await ClockCycles(env.clock, 1)


def fills_pending(env):
    return reads_outstanding(env) >= READS_OUTSTANDING and len(env.mem.reads_in_flight) >= 8


def r_stalled(env):
    dut = env.dut
    return (reads_outstanding(env) >= READS_OUTSTANDING and dut.s_axi_rvalid.value == 1
            and dut.s_axi_rready.value == 0)


def writes_waiting(env):
    return (len(env.sb.writes) >= 6 and reads_outstanding(env) >= READS_OUTSTANDING // 2
            and env.dut.s_axi_bvalid.value == 1)


def load_for(env, rng, point):
    """Backpressure and memory latency that build the state named by point."""
    env.mem.latency = FILL_LATENCY if point == "fills" else LATENCY_AFTER
    env.up.set_backpressure(rng, 0.3)
    env.mem.set_backpressure(rng, 0.2)
    if point == "r_stalled":
        hold_channel(env.up.r, True)
    elif point == "writes":
        hold_channel(env.up.b, True)
        for channel in (env.mem.aw, env.mem.w):
            channel.set_pause_generator(pause_pattern(rng, 0.7))


async def flush_and_compare(env, lines, what):
    """Flush the slice and compare memory with the model's image of every line."""
    await env.reg_write(REG_MAINT_TARGET, target_value())
    await env.reg_write(REG_MAINT_CMD, command_value(OP_FLUSH, SCOPE_SLICE))
    start = env.cycle
    while not await env.reg_read(REG_MAINT_STATUS) & STATUS_DONE:
        if env.cycle - start > walk_limit(env, len(lines)):
            env.fail(f"{what}: slice flush not done {env.cycle - start} cycles after its start")
    await env.quiesce()
    differ = [line for line in lines if env.mem.data(line) != env.model.image(line)]
    if differ:
        line = differ[0]
        env.fail(f"{what}: after the flush memory differs from the model in {len(differ)} of {len(lines)} "
                 f"lines, {line:#x} first, {first_difference(env.model.image(line), env.mem.data(line))}")


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_one_cycle_reset_with_reads_outstanding(dut):
    env = Env(dut, latency=LATENCY_AFTER)
    rng = random.Random(env.build.seed * 83)
    await env.start()
    pool = build_pool(env, rng, [40, 44, 48], 20, 16)
    log = logging.getLogger("cocotb.reset")
    log.setLevel(logging.INFO)
    conditions = {"fills": fills_pending, "r_stalled": r_stalled, "writes": writes_waiting}

    for point, condition in conditions.items():
        load_for(env, rng, point)
        traffic = cocotb.start_soon(loaded_traffic(env, rng, pool))
        most = 0
        for _ in range(LOAD_LIMIT):
            await RisingEdge(env.clock)
            most = max(most, reads_outstanding(env))
            if condition(env):
                break
        else:
            env.fail(f"{point}: state not reached in {LOAD_LIMIT} cycles, at most {most} reads outstanding")
        traffic.cancel()
        log.info("%s: one-cycle reset with %d reads, %d writes outstanding and %d fills pending", point,
                 reads_outstanding(env), len(env.sb.writes), len(env.mem.reads_in_flight))
        await env.reset_one_cycle(wait_init=False)

        # New traffic on top of what memory held at the reset
        env.mem.latency = LATENCY_AFTER
        env.up.set_backpressure(rng, 0.2)
        env.mem.set_backpressure(rng, 0.2)
        await env.wait_init()
        await random_traffic(env, rng, pool, REQUESTS_AFTER)
        await env.quiesce()
        await flush_and_compare(env, pool, point)
    env.finish()
