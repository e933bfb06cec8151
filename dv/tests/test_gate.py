# Gate-level run of a netlist of the small build, started from unknown values

import cocotb
from cocotb.triggers import FallingEdge, Timer

from crl_env import CONTROL_OUTPUTS, FULL_STRB, Env, random_line_data, user_bits
from crl_serial import check_counters, check_register, serial_op

REG_ID = 0x000
REG_BUILD = 0x008
REG_STASH_PART = 0x010
PART_CONFIG = 0x200
PART_STRIDE = 0x20
WAY_MASK = 0x00
WEIGHT = 0x10
PARTIAL = 0x0F0F_0000_FFFF_00F0
WAYS = 16

# Payload outputs and the valid or ready that qualifies them
PAYLOADS = {
    "s_axi_bvalid": ("s_axi_bid", "s_axi_bresp"),
    "s_axi_rvalid": ("s_axi_rid", "s_axi_rdata", "s_axi_rresp", "s_axi_rlast"),
    "m_axi_awvalid": ("m_axi_awid", "m_axi_awaddr", "m_axi_awlen", "m_axi_awsize", "m_axi_awburst",
                      "m_axi_awlock", "m_axi_awcache", "m_axi_awprot", "m_axi_awqos"),
    "m_axi_wvalid": ("m_axi_wdata", "m_axi_wstrb", "m_axi_wlast"),
    "m_axi_arvalid": ("m_axi_arid", "m_axi_araddr", "m_axi_arlen", "m_axi_arsize", "m_axi_arburst",
                      "m_axi_arlock", "m_axi_arcache", "m_axi_arprot", "m_axi_arqos"),
    "apb_pready": ("apb_prdata", "apb_pslverr"),
    "throttle_valid": ("throttle_level",),
}
OUTPUTS = CONTROL_OUTPUTS + tuple(name for names in PAYLOADS.values() for name in names)
EVERY_OUTPUT_CYCLES = 64

# Inputs that the drivers leave unknown until their first transfer
IDLE_INPUTS = (
    "s_axi_awid", "s_axi_awaddr", "s_axi_awlen", "s_axi_awsize", "s_axi_awburst", "s_axi_awlock",
    "s_axi_awcache", "s_axi_awprot", "s_axi_awqos", "s_axi_awuser", "s_axi_wdata", "s_axi_wstrb", "s_axi_wlast",
    "s_axi_arid", "s_axi_araddr", "s_axi_arlen", "s_axi_arsize", "s_axi_arburst", "s_axi_arlock",
    "s_axi_arcache", "s_axi_arprot", "s_axi_arqos", "s_axi_aruser",
    "m_axi_bid", "m_axi_bresp", "m_axi_rid", "m_axi_rdata", "m_axi_rresp", "m_axi_rlast",
    "apb_paddr", "apb_pwdata", "apb_pstrb", "apb_pprot", "apb_pwrite",
)


def unknown(handles):
    return [name for name, handle in handles if not handle.value.is_resolvable]


async def after_reset(env):
    while env.reset_release_cycle is None or env.cycle < env.reset_release_cycle:
        await FallingEdge(env.clock)


# Control outputs on every falling edge from the first cycle after reset, and payloads
# whenever their valid is high
async def watch_outputs(env):
    dut = env.dut
    controls = [(name, getattr(dut, name)) for name in CONTROL_OUTPUTS]
    payloads = [(getattr(dut, valid), [(name, getattr(dut, name)) for name in names])
                for valid, names in PAYLOADS.items()]
    await after_reset(env)
    while True:
        bad = unknown(controls)
        for valid, handles in payloads:
            if valid.value == 1:
                bad += unknown(handles)
        if bad:
            env.soft_fail(f"outputs not known after reset: {', '.join(bad)}")
            return
        await FallingEdge(env.clock)


# ARREADY and AWREADY follow the partition and length of the request on offer even while its
# valid is low, so idle fields are driven to zero as a real master would drive them. Left
# unknown, they would make both ready outputs unknown once the init walk ends. The drivers
# set their fields unknown when they are built, so this waits a step for that to settle.
async def drive_idle_inputs(dut):
    await Timer(1, "ns")
    for name in IDLE_INPUTS:
        handle = getattr(dut, name)
        if not handle.value.is_resolvable:
            handle.value = 0


async def write_register(env, offset, value):
    await env.reg_write(offset, value)
    env.model.write_reg(offset, value)
    await check_register(env, offset)


async def expect(env, kind, addr, outcome_kind, data=None, strb=FULL_STRB, user=0):
    outcome, _ = await serial_op(env, kind, addr, data, strb, user=user)
    if outcome.kind != outcome_kind:
        env.fail(f"{kind} of {addr:#x} was a {outcome.kind} in the model, the test wants a {outcome_kind}")
    return outcome


# Every output bit, payloads too, must be 0 or 1 from the first cycle after reset
@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_gate_every_output_known(dut):
    env = Env(dut)
    await drive_idle_inputs(dut)
    await env.start(wait_init=False)
    await after_reset(env)
    handles = [(name, getattr(dut, name)) for name in OUTPUTS]
    seen = set()
    for _ in range(EVERY_OUTPUT_CYCLES):
        seen.update(unknown(handles))
        await FallingEdge(env.clock)
    if seen:
        env.fail(f"outputs not known in the first {EVERY_OUTPUT_CYCLES} cycles after reset: "
                 f"{', '.join(name for name in OUTPUTS if name in seen)}")
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_gate_reset_and_traffic(dut):
    env = Env(dut)
    await drive_idle_inputs(dut)
    watch = cocotb.start_soon(watch_outputs(env))
    await env.start()
    rng = env.rng
    sets = env.build.sets

    # Registers
    await check_register(env, REG_ID)
    await check_register(env, REG_BUILD)
    await write_register(env, PART_CONFIG + PART_STRIDE * 2 + WAY_MASK, 0x00FF)
    await write_register(env, PART_CONFIG + PART_STRIDE * 2 + WEIGHT, 5)
    await write_register(env, REG_STASH_PART, 2)

    # Misses with fills, then hits
    lines = [env.build.line_of(rng.randrange(sets), rng.randrange(1, 1 << 20)) for _ in range(4)]
    for line in lines:
        env.preload(line, random_line_data(rng))
    for line in lines:
        await expect(env, "read", line, "miss")
    for line in lines:
        await expect(env, "read", line, "hit")
    await expect(env, "write", lines[0], "hit", random_line_data(rng), PARTIAL)

    # Dirty lines fill one set, and the next misses there evict them with write-backs
    crowded = env.build.set_of(lines[0]) ^ 1
    tags = rng.sample(range(1, 1 << 20), WAYS + 3)
    writes_before = len(env.mem.write_log)
    for tag in tags:
        line = env.build.line_of(crowded, tag)
        env.preload(line, random_line_data(rng))
        await serial_op(env, "write", line, random_line_data(rng), PARTIAL)
    if len(env.mem.write_log) == writes_before:
        env.fail(f"{len(tags)} dirty lines in set {crowded} gave no write-back")
    for tag in tags[-4:]:
        await expect(env, "read", env.build.line_of(crowded, tag), "hit")

    # Stash writes, a miss into the stash partition and a hit on a line of partition 0
    stash = user_bits(part=3, core=3, stash=True)
    fresh = env.build.line_of(rng.randrange(sets), rng.randrange(1, 1 << 20))
    env.preload(fresh, random_line_data(rng))
    await serial_op(env, "write", fresh, random_line_data(rng), FULL_STRB, user=stash)
    await expect(env, "read", fresh, "hit", user=user_bits(part=3))
    await expect(env, "write", lines[1], "hit", random_line_data(rng), PARTIAL, user=stash)
    await expect(env, "read", lines[1], "hit")

    await check_counters(env, [0, 2])
    await env.quiesce()
    watch.cancel()
    env.finish()
