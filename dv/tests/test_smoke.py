# Reset, init walk and first accesses

import cocotb
from cocotb.triggers import RisingEdge

import crl_cov
from crl_env import FULL_STRB, OKAY, Env, random_line_data, user_bits

REG_ID = 0x000
REG_BUILD = 0x008
REG_STATUS = 0x00C
ID_VALUE = 0x4352_4C4C

# The walk clears one set per cycle, or takes 2,048 cycles in a smaller build whose predictor clears
# its counters eight a cycle. The registered ready may rise a few cycles later.
WALK_SLACK = 3


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_init_walk_first_access(dut):
    env = Env(dut)
    await env.start(wait_init=False)
    release = env.reset_release_cycle
    walk_length = env.build.init_walk

    line = env.build.line_of(5, 0x123)
    env.preload(line, random_line_data(env.rng))
    read = env.up.read(line, ident=3)
    write = env.up.write(env.build.line_of(6, 0x77), random_line_data(env.rng), FULL_STRB, ident=4)

    handles = {name: getattr(dut, name) for name in
               ("s_axi_arready", "s_axi_awready", "s_axi_wready", "m_axi_arvalid", "m_axi_awvalid",
                "m_axi_wvalid")}
    first_ready = None
    while first_ready is None:
        await RisingEdge(dut.clk)
        if env.cycle - release > walk_length + 200:
            env.fail("no ready after the init walk")
        for name in ("m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid"):
            if handles[name].value == 1:
                env.fail(f"{name} high during the init walk, {env.cycle - release} cycles after reset")
        if any(handles[name].value == 1 for name in ("s_axi_arready", "s_axi_awready", "s_axi_wready")):
            first_ready = env.cycle

    walk = first_ready - release
    dut._log.info("first ready %d cycles after reset (SETS=%d)", walk, env.build.sets)
    if not walk_length <= walk <= walk_length + WALK_SLACK:
        env.fail(f"first ready {walk} cycles after reset, expected {walk_length} to {walk_length + WALK_SLACK}")

    await env.wait_request(read)
    await env.wait_request(write)
    first = min(read.accept_cycle, write.accept_cycle)
    if first != first_ready:
        env.fail(f"first request accepted at {first}, ready rose at {first_ready}")
    crl_cov.sample_first_cycle("read" if read.accept_cycle == first else "write")
    check = env.up.read(write.addr, ident=4)
    await env.wait_request(check)
    if read.resp != OKAY or check.resp != OKAY:
        env.fail("first accesses not OKAY")
    env.finish()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_apb_first_cycle(dut):
    env = Env(dut)
    reads = []

    # Queue the read one edge before reset ends, so that the host's setup phase is
    # sampled on the first edge out of reset.
    await env.start(wait_init=False, before_release=lambda: reads.append(cocotb.start_soon(env.reg_read(REG_ID))))
    release = env.reset_release_cycle
    value = await reads[0]
    if value != ID_VALUE:
        env.fail(f"ID read {value:#x} in the first cycle after reset, expected {ID_VALUE:#x}")
    if env.cycle - release > 3:
        env.fail(f"ID read took until cycle {env.cycle - release} after reset")
    crl_cov.sample_first_cycle("apb")

    status = await env.reg_read(REG_STATUS)
    if status & 1:
        env.fail("STATUS.INIT_DONE set during the init walk")
    build = await env.reg_read(REG_BUILD)
    expected = env.model.read_reg(REG_BUILD)
    if build != expected:
        env.fail(f"BUILD read {build:#x}, expected {expected:#x}")

    await env.wait_init()
    status = await env.reg_read(REG_STATUS)
    if not status & 1:
        env.fail("STATUS.INIT_DONE clear after the init walk")
    env.finish()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_basic_traffic(dut):
    env = Env(dut)
    await env.start()
    rng = env.rng
    lines = [env.build.line_of(rng.randrange(env.build.sets), rng.randrange(1, 1 << 20)) for _ in range(8)]
    for line in lines:
        env.preload(line, random_line_data(rng))
    for index, line in enumerate(lines):
        env.up.read(line, ident=index)
    for index, line in enumerate(lines[:4]):
        env.up.write(line + 8, random_line_data(rng), 0xFF << 8, ident=index, user=user_bits(part=1))
    for index, line in enumerate(lines):
        env.up.read(line, ident=index)
    await env.drain()
    if env.sb.read_count != 16 or env.sb.write_count != 4:
        env.fail(f"accepted {env.sb.read_count} reads and {env.sb.write_count} writes, sent 16 and 4")
    env.finish()
