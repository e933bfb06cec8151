# Failing cases of the regulator's design review, RG-1 to RG-6

import cocotb

from crl_mbr_model import BEAT, MAX_LEVEL, MAX_RATE, MIN_LEVEL, REG_ERR_COUNT, THROTTLED, part_reg
from mbr_env import CHANNELS, MbrEnv

TOLERANCE = 0.99


async def started(dut, latency=(1, 1)):
    env = MbrEnv(dut)
    env.ctrl.latency = latency
    await env.start()
    return env


def stop_streams(env):
    for flow in list(env.streams):
        flow.stop()


def rate_of(env, start, end, part, channels=CHANNELS):
    return len(env.issued(start, end, part=part, channels=channels)) / (end - start)


def limit_excess(cycles, rate, burst):
    """Largest excess over rate x T + burst + 2 of the beats granted in any window of T cycles.

    Over granted cycles c_i <= c_j the window holds j - i + 1 beats in c_j - c_i + 1 cycles, so
    the maximum splits into a running maximum over i and a term of j.
    """
    best = None
    start_term = None
    for index, cycle in enumerate(sorted(cycles)):
        term = rate * cycle - index
        start_term = term if start_term is None else max(start_term, term)
        excess = index - rate * cycle + start_term + 1 - rate
        best = excess if best is None else max(best, excess)
    if best is None:
        return -(burst + 2)
    return best - burst - 2


def grant_cycles(requests, start=0):
    return [r.grant_cycle for r in requests if r.grant_cycle is not None and r.grant_cycle >= start]


async def apb_write_cycle(env, addr):
    """Access cycle of the latest APB write to addr. The engine logs the access phase in its
    own pass over the cycle, which may come after the write returns, so it waits a little."""
    await env.cycles(2)
    return max(cycle for cycle, logged, write in env.apb_log if write and logged == addr)


# RG-1
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rg1_throttled_partition_with_credits(dut):
    env = await started(dut, latency=(2, 10))
    throttled, victim = 3, 9
    env.ctrl.beat_rate = 0.94
    await env.set_port_rate(0.94)
    await env.configure(throttled, max_rate=0.0, hard_limit=True)
    await env.configure(victim, min_rate=0.5)
    flows = {}
    for part in (throttled, victim, 0, 6, 12):
        for channel in CHANNELS:
            flows[part, channel] = env.stream(part, channel, own_ids=True, backlog=4 if part == victim else 2)
    await env.cycles(1500)
    start = env.cycle
    await env.cycles(6000)
    end = env.cycle
    rate = rate_of(env, start, end, victim)
    blocked = len(env.issued(start, end, part=throttled))
    await env.reg_read(part_reg(throttled, THROTTLED))
    throttled_requests = flows[throttled, "ar"].requests + flows[throttled, "aw"].requests
    total = len(grant_cycles(throttled_requests))
    stop_streams(env)
    await env.configure(throttled, hard_limit=False)
    await env.drain(limit=40000)

    env.check_target("RG-1 V at MIN_RATE 0.5 beside a partition at MAX_RATE 0, beats per cycle", round(rate, 4),
                     ">= 0.495", rate >= 0.5 * TOLERANCE)
    env.check_target("RG-1 partition at MAX_RATE 0 with hard limit, beats in the window", blocked, "0", blocked == 0)
    env.check_target("RG-1 partition at MAX_RATE 0, beats granted while limited", total, "<= 66", total <= 66)
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rg1_master_ignoring_credits(dut):
    env = await started(dut, latency=(2, 10))
    throttled, victim = 3, 9
    await env.configure(throttled, max_rate=0.0, hard_limit=True)
    await env.configure(victim, min_rate=0.5)
    env.set_credit_mode(False)
    for part in (throttled, victim):
        for channel in CHANNELS:
            env.stream(part, channel, own_ids=True, backlog=2)

    # A's request parks on each channel once its bucket is spent, and the port stops
    await env.cycles(1200)
    parked = [channel for channel in CHANNELS
              if env.skid[channel] is not None and env.skid[channel].request.part == throttled]
    start = env.cycle
    await env.cycles(800)
    blocked_rate = rate_of(env, start, env.cycle, victim)

    await env.configure(throttled, max_rate=2.0)
    await env.cycles(200)
    start = env.cycle
    await env.cycles(3000)
    end = env.cycle
    resumed_rate = rate_of(env, start, end, victim)
    stop_streams(env)
    await env.drain(limit=40000)

    env.check_target("RG-1 channels blocked by a parked request of A", len(parked), "2", len(parked) == 2)
    env.record("RG-1 V while A's requests are parked, beats per cycle", round(blocked_rate, 4))
    env.check_target("RG-1 V once A's MAX_RATE is raised, beats per cycle", round(resumed_rate, 4), ">= 0.495",
                     resumed_rate >= 0.5 * TOLERANCE)
    env.finish()


# RG-2
@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_rg2_reads_against_writes(dut):
    env = await started(dut, latency=(2, 10))
    victim, writer = 2, 11
    env.ctrl.beat_rate = 0.94
    await env.set_port_rate(0.94)
    await env.configure(victim, min_rate=0.5)
    env.stream(victim, "ar", own_ids=True, backlog=4)
    env.stream(writer, "aw", own_ids=True, backlog=4)
    await env.cycles(1000)
    start = env.cycle
    await env.cycles(10000)
    end = env.cycle
    rate = rate_of(env, start, end, victim, ("ar",))
    total = len(env.issued(start, end)) / (end - start)
    writes = rate_of(env, start, end, writer, ("aw",))
    stop_streams(env)
    await env.drain(limit=40000)

    env.record("RG-2 controller beats per cycle (0.94 mix)", round(total, 4))
    env.record("RG-2 A writes per cycle", round(writes, 4))
    env.check_target("RG-2 V reads at MIN_RATE 0.5 beside full-demand writes, beats per cycle", round(rate, 4),
                     ">= 0.495", rate >= 0.5 * TOLERANCE)
    env.finish()


# RG-3
@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_rg3_long_burst_after_idle(dut):
    env = await started(dut)
    part = 7
    # The largest rate (0x3FFF) on a full bucket is the widest sum before the cut
    await env.configure(part, min_rate=4.0, max_rate=4.0, burst=4095, hard_limit=True)
    await env.cycles(4000)
    full = 4095 * BEAT
    levels = [await env.reg_read(part_reg(part, MIN_LEVEL)), await env.reg_read(part_reg(part, MAX_LEVEL))]

    read = env.read(part)
    write = env.write(part)
    await env.wait_request(read)
    await env.wait_request(write)
    read_latency = read.issue_cycle - read.accept_cycle
    write_latency = write.issue_cycle - max(write.accept_cycle, write.beats_done_cycle)

    for channel in CHANNELS:
        env.stream(part, channel, backlog=4)
    await env.cycles(100)
    start = env.cycle
    await env.cycles(400)
    end = env.cycle
    rates = {channel: rate_of(env, start, end, part, (channel,)) for channel in CHANNELS}
    stop_streams(env)
    await env.drain()
    await env.reg_read(part_reg(part, MIN_LEVEL))

    env.check_target("RG-3 MIN_LEVEL after idle, beats", levels[0] / BEAT, "4095.0", levels[0] == full)
    env.check_target("RG-3 MAX_LEVEL after idle, beats", levels[1] / BEAT, "4095.0", levels[1] == full)
    env.check_target("RG-3 first read after idle, AR to ARVALID cycles", read_latency, "2", read_latency == 2)
    env.check_target("RG-3 first write after idle, AW and W to AWVALID cycles", write_latency, "<= 3",
                     write_latency <= 3)
    for channel, rate in rates.items():
        env.check_target(f"RG-3 {channel.upper()} issues per cycle on a full bucket", round(rate, 4), ">= 0.95",
                         rate >= 0.95)
    env.finish()


# RG-4
@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_rg4_error_bursts_beside_minimum(dut):
    env = await started(dut, latency=(2, 10))
    victim, source = 1, 6
    env.ctrl.beat_rate = 0.94
    await env.set_port_rate(0.94)
    await env.configure(victim, min_rate=0.5)
    for part in (victim, 4, 10, 14):
        for channel in CHANNELS:
            env.stream(part, channel, own_ids=True, backlog=4 if part == victim else 2)
    await env.cycles(500)
    bursts = []
    start = env.cycle
    for index in range(80):
        bursts.append(env.read(source, length=15))
        if index % 2:
            bursts.append(env.write(source, length=3))
        await env.cycles(120)
    end = env.cycle
    rate = rate_of(env, start, end, victim)
    stop_streams(env)
    await env.drain(limit=40000)
    count = await env.reg_read(REG_ERR_COUNT)

    env.check_target("RG-4 V at MIN_RATE 0.5 beside bursts every 120 cycles, beats per cycle", round(rate, 4),
                     ">= 0.495", rate >= 0.5 * TOLERANCE)
    env.check_target("RG-4 bursts answered with SLVERR (ERR_COUNT)", count, str(len(bursts)), count == len(bursts))
    env.finish()


def response_order(requests):
    return sorted(requests, key=lambda r: r.response_cycle)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_rg4_slverr_order(dut):
    env = await started(dut, latency=(2, 6))
    results = []
    for kind, ident in (("read", 0x2A5), ("write", 0x1C3)):
        make = env.read if kind == "read" else env.write

        # An earlier request of the ID held at the controller keeps the burst back
        env.ctrl.hold(ident)
        earlier = [make(4, ident=ident), make(5, ident=ident)]
        await env.cycles(10)
        burst = make(5, ident=ident, length=7 if kind == "read" else 2)
        await env.cycles(4)
        later = [make(4, ident=ident), make(8, ident=ident)]
        other = make(9, ident=ident ^ 0x010)
        await env.cycles(150)
        early_answer = burst.done.is_set() or any(r.done.is_set() for r in later)
        await env.wait_request(other)
        env.ctrl.release(ident)
        for request in earlier + [burst] + later:
            await env.wait_request(request)
        order = response_order(earlier + [burst] + later)
        results.append((kind, order == earlier + [burst] + later, early_answer))

    await env.drain()
    for kind, in_order, early_answer in results:
        env.check_target(f"RG-4 {kind} SLVERR between earlier and later requests of its ID", int(in_order), "1",
                         in_order)
        env.check_target(f"RG-4 {kind} burst answered while an earlier request of its ID was held",
                         int(early_answer), "0", not early_answer)
    env.finish()


# RG-5
@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_rg5_min_above_max_hard_limit(dut):
    env = await started(dut)
    part, max_rate, burst = 5, 0.25, 8
    await env.configure(part, min_rate=0.5, max_rate=max_rate, burst=burst, hard_limit=True)
    flows = [env.stream(part, channel, own_ids=True, backlog=4) for channel in CHANNELS]
    env.stream(13, "ar", own_ids=True)
    start = env.cycle
    await env.cycles(100000)
    end = env.cycle
    requests = flows[0].requests + flows[1].requests
    cycles = grant_cycles(requests, start)
    excess = limit_excess(cycles, max_rate, burst)
    stop_streams(env)
    await env.configure(part, hard_limit=False)
    await env.drain()

    env.record("RG-5 beats per cycle, MIN_RATE 0.5 above MAX_RATE 0.25", round(len(cycles) / (end - start), 4))
    env.check_target("RG-5 hard limit over 100,000 cycles, beats above MAX_RATE x T + BURST + 2",
                     round(excess, 2), "<= 0", excess <= 0)
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_rg5_rate_writes_in_either_order(dut):
    env = await started(dut, latency=(1, 6))
    part, burst = 5, 8
    high, low = (0.5, 1.0), (0.1, 0.25)
    await env.configure(part, min_rate=high[0], max_rate=high[1], burst=burst, hard_limit=True)
    flows = [env.stream(part, channel, own_ids=True, backlog=4) for channel in CHANNELS]
    for other in (2, 11):
        env.stream(other, "ar", own_ids=True)
        env.stream(other, "aw", own_ids=True)
    results = []
    for order in ("MAX_RATE first", "MIN_RATE first"):
        await env.cycles(500)

        # Lower both rates, then raise them again, each pair in the order of the pass. With
        # MAX_RATE first, MIN_RATE stays above it until the second write.
        if order == "MAX_RATE first":
            await env.configure(part, max_rate=low[1])
            await env.configure(part, min_rate=low[0])
        else:
            await env.configure(part, min_rate=low[0])
            await env.configure(part, max_rate=low[1])
        limited = await apb_write_cycle(env, part_reg(part, MAX_RATE)) + 2
        await env.cycles(3000)
        end = env.cycle
        requests = flows[0].requests + flows[1].requests
        cycles = [c for c in grant_cycles(requests, limited) if c < end]
        results.append((order, limit_excess(cycles, low[1], burst), len(cycles) / (end - limited)))
        if order == "MAX_RATE first":
            await env.configure(part, max_rate=high[1])
            await env.configure(part, min_rate=high[0])
        else:
            await env.configure(part, min_rate=high[0])
            await env.configure(part, max_rate=high[1])
    stop_streams(env)
    await env.configure(part, hard_limit=False)
    await env.drain()

    for order, excess, rate in results:
        env.record(f"RG-5 beats per cycle after lowering, {order}", round(rate, 4))
        env.check_target(f"RG-5 limit after lowering, {order}, beats above MAX_RATE x T + BURST + 2",
                         round(excess, 2), "<= 0", excess <= 0)
    env.finish()


# RG-6
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rg6_one_partition_write_loop(dut):
    env = await started(dut)
    env.up.credit_delay = 2
    part = 12
    rates = []
    for lead in (0, 1):
        env.up.w_lead = lead
        env.stream(part, "aw", backlog=4)
        await env.cycles(300)
        start = env.cycle
        await env.cycles(3000)
        rates.append(rate_of(env, start, env.cycle, part, ("aw",)))
        stop_streams(env)
        await env.drain()
    env.check_target("RG-6 writes per cycle, one partition, two-cycle credit loop", round(rates[0], 4), ">= 0.95",
                     rates[0] >= 0.95)
    env.check_target("RG-6 writes per cycle, W one beat ahead of AW", round(rates[1], 4), ">= 0.95",
                     rates[1] >= 0.95)
    env.finish()
