# Burst length errors, error fills and downstream write errors

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import crl_cov
from crl_env import FULL_STRB, OKAY, SLVERR, Env, random_line_data, user_bits
from crl_serial import check_counters, check_register, serial_op

REG_IRQ_ENABLE = 0x018
REG_ERROR_STATUS = 0x020
REG_ERROR_ADDR_LO = 0x024
REG_ERROR_ADDR_HI = 0x028


async def check_error_registers(env):
    for offset in (REG_ERROR_STATUS, REG_ERROR_ADDR_LO, REG_ERROR_ADDR_HI):
        await check_register(env, offset)


async def check_irq(env):
    await RisingEdge(env.clock)
    await ReadOnly()
    seen = int(env.dut.irq.value)
    if seen != int(env.model.irq):
        env.fail(f"irq is {seen}, model says {int(env.model.irq)}")
    await RisingEdge(env.clock)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_length_errors(dut):
    env = Env(dut)
    await env.start()
    rng = env.rng
    line = env.build.line_of(21, 0x456)
    env.preload(line, random_line_data(rng))
    await serial_op(env, "read", line)
    await serial_op(env, "write", line, random_line_data(rng), 0xF0F0)

    for length in (1, 3, 255):
        reads = len(env.mem.read_log)
        request = env.up.read(line, ident=7, length=length)
        await env.wait_request(request, limit=3000)
        crl_cov.sample_error("read_length")
        if len(request.beats) != length + 1 or any(resp != SLVERR for resp, _ in request.beats):
            env.fail(f"read len={length}: {len(request.beats)} beats, responses {[r for r, _ in request.beats][:4]}")
        if len(env.mem.read_log) != reads:
            env.fail(f"read len={length} reached memory")

    for length in (1, 7):
        request = env.up.write(line, random_line_data(rng), FULL_STRB, ident=5, length=length)
        await env.wait_request(request)
        crl_cov.sample_error("write_length")
        if request.resp != SLVERR:
            env.fail(f"write len={length}: BRESP {request.resp}, expected SLVERR")

    # The line must be untouched: still a hit with the old bytes.
    await env.quiesce()
    outcome, _ = await serial_op(env, "read", line)
    if outcome.kind != "hit":
        env.fail(f"line {line:#x} no longer a hit after length errors ({outcome.kind})")
    await check_counters(env, [0])
    env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_fill_errors(dut):
    env = Env(dut)
    await env.start()
    rng = env.rng
    await env.reg_write(REG_IRQ_ENABLE, 0x3)
    env.model.write_reg(REG_IRQ_ENABLE, 0x3)

    # Read miss with an error fill
    first = env.build.line_of(30, 0x101)
    env.preload(first, random_line_data(rng))
    env.mem.read_error_lines.add(first)
    env.model.fill_error(first)
    outcome, request = await serial_op(env, "read", first)
    crl_cov.sample_error("fill_error")
    if request.resp != SLVERR:
        env.fail(f"read of {first:#x} with an error fill answered {request.resp}")
    await check_error_registers(env)
    await check_irq(env)

    # The line was not installed, so the next read goes to memory again.
    env.mem.read_error_lines.discard(first)
    await serial_op(env, "read", first)

    # Partial write miss with an error fill: the merged bytes still reach memory.
    second = env.build.line_of(31, 0x202)
    env.preload(second, random_line_data(rng))
    env.mem.read_error_lines.add(second)
    env.model.fill_error(second)
    await serial_op(env, "write", second, random_line_data(rng), 0x0000_FFFF_0000_00FF)
    env.mem.read_error_lines.discard(second)
    await serial_op(env, "read", second)

    await check_error_registers(env)
    await env.reg_write(REG_ERROR_STATUS, 0x2)
    env.model.write_reg(REG_ERROR_STATUS, 0x2)
    await check_error_registers(env)
    await check_irq(env)
    await check_counters(env, [0])
    env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_write_errors(dut):
    env = Env(dut)
    await env.start()
    rng = env.rng
    await env.reg_write(REG_IRQ_ENABLE, 0x1)
    env.model.write_reg(REG_IRQ_ENABLE, 0x1)
    set_index = 33
    lines = [env.build.line_of(set_index, tag) for tag in range(1, 18)]
    for line in lines[:16]:
        await serial_op(env, "write", line, random_line_data(rng), FULL_STRB)

    # The next miss evicts a dirty line, whose write-back gets SLVERR.
    victim_model = env.model.line_state(lines[0])
    for line in lines[:16]:
        env.mem.write_error_lines.add(line)
    writes = len(env.mem.write_log)
    outcome, _ = await serial_op(env, "read", lines[16])
    crl_cov.sample_error("write_error")
    for _, line, _, _ in env.mem.write_log[writes:]:
        env.model.write_error(line)
    if not env.mem.write_errors:
        env.fail(f"no write-back was answered with an error (outcome {outcome.kind}, victim {victim_model})")
    await check_error_registers(env)
    await check_irq(env)

    # Nothing else changes: every line still reads back as the model says.
    env.mem.write_error_lines.clear()
    for line in lines:
        await serial_op(env, "read", line)
    await check_counters(env, [0])
    request = env.up.read(lines[16], user=user_bits())
    await env.wait_request(request)
    if request.resp != OKAY:
        env.fail("read after a write error not OKAY")
    env.finish()
