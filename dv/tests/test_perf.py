# Throughput and latency targets

import cocotb
from cocotb.triggers import RisingEdge

import crl_cov
from crl_env import FULL_STRB, Env, random_line_data, user_bits

HIT_RATE_TARGET = 0.85
HIT_LATENCY_TARGET = 10
# 240 ns of memory at 425 MHz
MEMORY_LATENCY = 102
# 12.8 GB/s of 64-byte lines at 425 MHz
STREAM_TARGET = 0.4706


def resident_lines(env, count, per_set=8):
    lines = []
    used = {}
    rng = env.rng
    while len(lines) < count:
        set_index = rng.randrange(env.build.sets)
        if used.get(set_index, 0) >= per_set:
            continue
        used[set_index] = used.get(set_index, 0) + 1
        lines.append(env.build.line_of(set_index, rng.randrange(1, 1 << 16)))
    return lines


async def warm(env, lines):
    for index, line in enumerate(lines):
        env.preload(line, random_line_data(env.rng))
        env.up.read(line, ident=index % 64)
        if index % 32 == 31:
            await env.drain()
    await env.drain()
    await env.quiesce()


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_hit_latency(dut):
    env = Env(dut)
    await env.start()
    lines = resident_lines(env, 16)
    await warm(env, lines)

    arvalid, arready, rvalid = dut.s_axi_arvalid, dut.s_axi_arready, dut.s_axi_rvalid
    worst = 0
    for line in lines:
        request = env.up.read(line, ident=1)
        accepted = None
        latency = None
        for cycle in range(200):
            await RisingEdge(dut.clk)
            if accepted is None and arvalid.value == 1 and arready.value == 1:
                accepted = cycle
            elif accepted is not None and rvalid.value == 1:
                latency = cycle - accepted
                break
        if latency is None:
            env.fail(f"no RVALID for the read hit of {line:#x}")
        await env.wait_request(request)
        if len(env.mem.read_log) != len(lines):
            env.fail(f"read of resident line {line:#x} went to memory")
        worst = max(worst, latency)
        await env.quiesce(idle=8)
    dut._log.info("read hit latency %d cycles (target %d)", worst, HIT_LATENCY_TARGET)
    crl_cov.sample_review("DR-9 latency")
    env.record("read hit latency, cycles", worst, f"<= {HIT_LATENCY_TARGET}", worst <= HIT_LATENCY_TARGET)
    env.finish()
    if worst > HIT_LATENCY_TARGET:
        env.fail(f"unloaded read hit latency {worst} cycles, target {HIT_LATENCY_TARGET}")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_hit_throughput(dut):
    env = Env(dut)
    await env.start()
    lines = resident_lines(env, 512)
    await warm(env, lines)

    rng = env.rng
    sent = []
    for index in range(3000):
        line = rng.choice(lines)
        user = user_bits(part=index % 4, core=index % 16)
        if rng.random() < 0.7:
            sent.append(env.up.read(line, ident=index % 64, user=user))
        else:
            strb = FULL_STRB if rng.random() < 0.5 else 0xFFFF_0000
            sent.append(env.up.write(line, random_line_data(rng), strb, ident=index % 64, user=user))
    await env.drain()
    accepts = sorted(request.accept_cycle for request in sent)

    # Skip the first and last 200 acceptances, where the queues fill and drain.
    window = accepts[200:-200]
    rate = (len(window) - 1) / (window[-1] - window[0])
    misses = len(env.mem.read_log) - len(lines)
    dut._log.info("all-hit acceptance %.3f requests per cycle, %d memory reads", rate, misses)
    passed = rate >= HIT_RATE_TARGET
    env.record("all-hit requests per cycle", round(rate, 3), f">= {HIT_RATE_TARGET}", passed)
    env.finish()
    if misses:
        env.fail(f"{misses} memory reads during the all-hit run")
    if not passed:
        env.fail(f"all-hit acceptance {rate:.3f} requests per cycle, target {HIT_RATE_TARGET}")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_streaming_misses(dut):
    env = Env(dut, latency=MEMORY_LATENCY)
    await env.start()
    misses = 1200
    lines = [env.build.line_of(index % env.build.sets, 0x40 + index // env.build.sets) for index in range(misses)]
    for index, line in enumerate(lines):
        env.up.read(line, ident=index % 128, user=user_bits(part=index % 4))
    await env.drain(limit=400000)

    fills = env.mem.fill_log
    if len(fills) != misses:
        env.fail(f"{len(fills)} fills for {misses} misses")

    # The window runs between the first and last fills of the last MSHR to be used, so every MSHR
    # is in use throughout and the window holds whole lives of each. Fills come in bursts, so a
    # window that cuts a round of fills short reads high.
    first_fill = {}
    for cycle, _, ident, _ in fills:
        first_fill.setdefault(ident, cycle)
    closing = max(first_fill, key=first_fill.get)
    closing_fills = [fill for fill in fills if fill[2] == closing]
    if len(closing_fills) < 2:
        env.fail(f"the MSHR of ARID {closing} was used only once in the stream")
    first, last = closing_fills[0][0], closing_fills[-1][0]
    steady = [fill for fill in fills if first < fill[0] <= last]
    rate = len(steady) / (last - first)
    latency = max(cycles for _, _, _, cycles in steady)

    # ARID is the MSHR index, so the interval between two reads with one ARID is the whole life
    # of an MSHR at the ports, from its read to the read of its next allocation.
    reuse = []
    last_issue = {}
    read_first, read_last = first - closing_fills[0][3], last - closing_fills[-1][3]
    for cycle, _, ident in env.mem.read_log:
        if read_first < cycle <= read_last:
            reuse.append(cycle - last_issue[ident])
        last_issue[ident] = cycle
    if not reuse:
        env.fail("no MSHR was used twice in the steady part of the stream")
    life = sum(reuse) / len(reuse)
    dut._log.info("streaming %.4f lines per cycle over %d fills, AR to fill beat %d cycles, MSHR life min %d "
                  "mean %.2f max %d cycles, %d MSHRs over that life give %.4f", rate, len(steady), latency,
                  min(reuse), life, max(reuse), env.build.mshrs, env.build.mshrs / life)
    crl_cov.sample_review("DR-10 streaming")
    env.record("streaming misses, lines per cycle", round(rate, 4), f">= {STREAM_TARGET}",
               rate >= STREAM_TARGET)
    env.record("downstream AR to fill beat, max cycles", latency)
    env.record("MSHR life between reads of one ARID, mean cycles", round(life, 2))
    env.record("MSHR life between reads of one ARID, min cycles", min(reuse))
    env.record("MSHR life between reads of one ARID, max cycles", max(reuse))
    env.finish()
    if rate < STREAM_TARGET:
        env.fail(f"streaming {rate:.4f} lines per cycle, target {STREAM_TARGET}")
