# Reset in the middle of traffic, and accesses in the first cycles after reset

import cocotb

from crl_mbr_model import (
    BURST,
    MAX_RATE,
    MIN_LEVEL,
    MIN_RATE,
    READ_BEATS,
    REG_CTRL,
    REG_ERR_COUNT,
    REG_ERR_STATUS,
    REG_PORT_LEVEL,
    REG_PORT_RATE,
    WRITE_BEATS,
    part_reg,
    rate_code,
)
from mbr_env import CHANNELS, MbrEnv


async def traffic(env, cycles, burst_chance=0.02):
    for part in range(env.config.parts):
        for channel in CHANNELS:
            env.stream(part, channel, burst_chance=burst_chance, random_fields=True)
    await env.cycles(cycles)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_reset_mid_traffic(dut):
    env = MbrEnv(dut)
    env.ctrl.latency = (1, 20)
    env.ctrl.stall = 0.2
    await env.start()
    await env.reg_write(REG_PORT_RATE, rate_code(0.8))
    await env.configure(2, min_rate=0.25, max_rate=0.5, burst=8, hard_limit=True)
    await traffic(env, 600)

    # Reset alone while requests are held and outstanding; the engine checks that every
    # ready and valid stays low and drops what the peers held.
    open_requests = len(env.open)
    await env.reset(5)
    env.record("requests dropped by reset", open_requests)
    if open_requests == 0:
        env.fail("nothing outstanding when reset was applied")

    # Registers and buckets are back at their reset values
    for addr in (REG_CTRL, REG_PORT_RATE, REG_PORT_LEVEL, REG_ERR_COUNT, REG_ERR_STATUS,
                 part_reg(2, MIN_RATE), part_reg(2, MAX_RATE), part_reg(2, BURST), part_reg(2, MIN_LEVEL),
                 part_reg(2, READ_BEATS), part_reg(2, WRITE_BEATS)):
        await env.reg_read(addr)

    # Every credit is back: a full depth per channel goes in without parking, also for the
    # hard-limited partition whose queues were full when reset came
    requests = []
    env.ctrl.stall = 1.0
    for part in (2, 7):
        requests += [env.read(part) for _ in range(env.config.read_depth)]
        requests += [env.write(part) for _ in range(env.config.write_depth)]
    await env.cycles(40)
    for request in requests:
        if request.accept_cycle is None:
            env.fail(f"{request.describe()} not accepted after reset with the controller stalled")
    env.ctrl.stall = 0.2
    await traffic(env, 1500)
    for flow in list(env.streams):
        flow.stop()
    await env.drain()
    env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_first_cycle_after_reset(dut):
    env = MbrEnv(dut)
    env.ctrl.latency = (1, 4)
    await env.start()
    requests = []

    def queue_requests():
        requests.append(env.read(3, ident=0x21))
        requests.append(env.write(4, ident=0x22))

    # AR, and AW with its W, presented in the first cycle after reset
    await env.reset(4, before_release=queue_requests)
    release = env.reset_release_cycle
    for request in requests:
        await env.wait_request(request)
        if request.accept_cycle != release:
            env.fail(f"{request.describe()} accepted {request.accept_cycle - release} cycles after reset")
    write = requests[1]
    env.record("W handshake after reset, cycles", write.beats_done_cycle - release, "0", write.beats_done_cycle == release)
    if write.beats_done_cycle != release:
        env.fail(f"W beat sent with its AW taken {write.beats_done_cycle - release} cycles after reset")

    await apb_around_reset(env)
    await env.drain()
    env.finish()


async def apb_around_reset(env):
    """APB read and write of PORT_RATE with the setup phase in the first cycle after reset.

    The APB master is reset with the regulator, so no setup phase falls in a reset cycle.
    """
    bus = env.apb.bus
    for write in (False, True):
        steps = {}

        def hook(left, write=write, steps=steps):
            if left == 0 and "setup" not in steps:
                bus.psel.value = 1
                bus.penable.value = 0
                bus.paddr.value = REG_PORT_RATE
                bus.pwrite.value = int(write)
                bus.pwdata.value = 0x1234
                bus.pstrb.value = 0xF
                steps["setup"] = True
            elif "setup" in steps and "access" not in steps:
                bus.penable.value = 1
                steps["access"] = True
            elif "access" in steps and "idle" not in steps:
                bus.psel.value = 0
                bus.penable.value = 0
                bus.pwrite.value = 0
                steps["idle"] = True

        env.reset_hook = hook
        await env.reset(5)
        await env.cycles(4)
        env.reset_hook = None
        release = env.reset_release_cycle
        done = [entry for entry in env.apb_log if entry[1] == REG_PORT_RATE and entry[0] >= release]
        if not done or done[0][0] != release + 1:
            env.fail(f"APB {'write' if write else 'read'} after reset completed at "
                     f"{done[0][0] if done else None}, expected {release + 1}")
        await env.reg_read(REG_PORT_RATE)
