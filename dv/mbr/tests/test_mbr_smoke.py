# Reads and writes on a few partitions, identification and counters

import cocotb

from crl_mbr_model import BURST as BURST_OFFSET
from crl_mbr_model import (
    MAX_LEVEL,
    MIN_LEVEL,
    READ_BEATS,
    REG_DEPTHS,
    REG_ID,
    REG_PORT_LEVEL,
    REG_VERSION,
    THROTTLED,
    WRITE_BEATS,
    part_reg,
)
from mbr_env import FULL_STRB, MbrEnv


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_smoke(dut):
    env = MbrEnv(dut)
    env.ctrl.latency = (2, 12)
    await env.start()

    for addr in (REG_ID, REG_VERSION, REG_DEPTHS, REG_PORT_LEVEL):
        await env.reg_read(addr)

    requests = []
    for part in (0, 5, 15):
        for index in range(3):
            addr = (part << 20) | index << 6
            requests.append(env.write(part, ident=part * 3 + index, addr=addr,
                                      strb=FULL_STRB if index else 0x0F0F))
            requests.append(env.read(part, ident=0x100 + part, addr=addr))
    for request in requests:
        await env.wait_request(request)

    # A read after its write has been answered sees the written bytes
    write = env.write(7, ident=9, addr=0x7000, data=0x1234_5678)
    await env.wait_request(write)
    read = env.read(7, ident=9, addr=0x7000)
    await env.wait_request(read)
    if read.controller_data & 0xFFFF_FFFF != 0x1234_5678:
        env.fail("read after write did not return the written data")

    for part in (0, 5, 7, 15):
        for offset in (READ_BEATS, WRITE_BEATS, THROTTLED, MIN_LEVEL, MAX_LEVEL):
            await env.reg_read(part_reg(part, offset))
    await env.drain()
    env.finish()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_register_map(dut):
    env = MbrEnv(dut)
    await env.start()
    parts = env.config.parts

    # Every word of the global page and of the first, last and first unmapped partition
    addresses = list(range(0x000, 0x100, 4))
    for part in (0, parts - 1, parts):
        addresses += [part_reg(part, offset) for offset in range(0, 0x40, 4)]
    addresses.append(0xFFC)
    for addr in addresses:
        await env.reg_read(addr)
    await env.reg_read(REG_ID | 3)

    # Writes everywhere with partial strobes, each read back
    for addr in addresses:
        for strb in (0x1, 0x2, 0xC, 0xF):
            await env.reg_write(addr, 0xFFFF_FFFF if strb != 0x2 else 0, strb=strb)
            await env.reg_read(addr)

    # A written BURST of 0 is kept as 1, and the cut shows in the levels
    await env.reg_write(part_reg(3, BURST_OFFSET), 0)
    for offset in (BURST_OFFSET, MIN_LEVEL, MAX_LEVEL):
        await env.reg_read(part_reg(3, offset))
    env.finish()
