# Issue rate, latency, hard limit, guaranteed bandwidth and error burst isolation

import cocotb

from crl_mbr_model import id_hash
from mbr_env import CHANNELS, MbrEnv

WARMUP = 300


async def started(dut, latency=(1, 1)):
    env = MbrEnv(dut)
    env.ctrl.latency = latency
    await env.start()
    return env


async def measure_rate(env, cycles):
    await env.cycles(WARMUP)
    start = env.cycle
    await env.cycles(cycles)
    end = env.cycle
    rates = {channel: len(env.issued(start, end, channels=(channel,))) / (end - start) for channel in CHANNELS}
    for flow in list(env.streams):
        flow.stop()
    await env.drain()
    return rates


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_issue_rate_all_partitions(dut):
    env = await started(dut)
    for part in range(env.config.parts):
        for channel in CHANNELS:
            env.stream(part, channel, own_ids=True)
    rates = await measure_rate(env, 3000)
    for channel, rate in rates.items():
        env.check_target(f"{channel.upper()} issues per cycle, 16 partitions", round(rate, 4), ">= 0.95", rate >= 0.95)
    env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_issue_rate_one_partition(dut):
    env = await started(dut)
    env.up.credit_delay = 2
    for channel in CHANNELS:
        env.stream(5, channel, backlog=4)
    rates = await measure_rate(env, 3000)
    for channel, rate in rates.items():
        env.check_target(f"{channel.upper()} issues per cycle, one partition", round(rate, 4), ">= 0.95", rate >= 0.95)

    # For comparison, a master that sends one cycle after the credit pulse
    env.up.credit_delay = 1
    for channel in CHANNELS:
        env.stream(5, channel, backlog=4)
    rates = await measure_rate(env, 1000)
    for channel, rate in rates.items():
        env.record(f"{channel.upper()} issues per cycle, one partition, loop 1", round(rate, 4))
    env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_read_latency(dut):
    env = await started(dut)
    latencies = []
    for index in range(24):
        request = env.read(index % env.config.parts)
        await env.wait_request(request)
        latencies.append(request.issue_cycle - request.accept_cycle)
        await env.cycles(index % 4)
    env.check_target("AR to ARVALID, cycles (max)", max(latencies), "2", max(latencies) == 2)
    env.check_target("AR to ARVALID, cycles (min)", min(latencies), "2", min(latencies) == 2)
    env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_write_latency(dut):
    env = await started(dut)
    for name, options in (("W with AW", {}), ("W before AW", {"aw_delay": 2}), ("W after AW", {"w_delay": 2})):
        latencies = []
        for index in range(12):
            request = env.write(index % env.config.parts, **options)
            await env.wait_request(request)
            latencies.append(request.issue_cycle - max(request.accept_cycle, request.beats_done_cycle))
            await env.cycles(index % 3)
        env.check_target(f"AW and W to AWVALID, {name} (max)", max(latencies), "<= 3",
                         max(latencies) <= 3)
    env.finish()


def window_maximum(cycles, span):
    cycles = sorted(cycles)
    best = 0
    first = 0
    for last, cycle in enumerate(cycles):
        while cycle - cycles[first] >= span:
            first += 1
        best = max(best, last - first + 1)
    return best


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_hard_limit_window(dut):
    env = await started(dut, latency=(1, 6))
    part, rate, burst = 3, 0.25, 8
    await env.configure(part, max_rate=rate, burst=burst, hard_limit=True)
    for channel in CHANNELS:
        env.stream(part, channel, backlog=3, own_ids=True)
        env.stream(0, channel, own_ids=True)
        env.stream(9, channel, own_ids=True)
    start = env.cycle
    await env.cycles(6000)
    end = env.cycle
    cycles = env.issued(start, end, part=part)
    for flow in list(env.streams):
        flow.stop()
    await env.configure(part, hard_limit=False)
    await env.drain()
    worst = None
    for span in (4, 16, 64, 256, 1024, 4096):
        beats = window_maximum(cycles, span)
        bound = rate * span + burst + 2
        env.dut._log.info("window %d: at most %d beats, bound %.1f", span, beats, bound)
        if worst is None or beats - bound > worst[0] - worst[1]:
            worst = (beats, bound, span)
    beats, bound, span = worst
    env.check_target(f"hard limit, beats over bound (T={span})", round(beats - bound, 2), "<= 0", beats <= bound)
    env.record("hard limit, beats per cycle", round(len(cycles) / (end - start), 4))
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_min_rate_under_load(dut):
    env = await started(dut, latency=(2, 10))
    victim = 0
    env.ctrl.beat_rate = 0.94
    await env.set_port_rate(0.94)
    await env.configure(victim, min_rate=0.5)
    for part in range(env.config.parts):
        for channel in CHANNELS:
            env.stream(part, channel, backlog=3 if part == victim else 2, own_ids=True)
    await env.cycles(1000)
    start = env.cycle
    await env.cycles(20000)
    end = env.cycle
    rate = len(env.issued(start, end, part=victim)) / (end - start)
    total = len(env.issued(start, end)) / (end - start)
    for flow in list(env.streams):
        flow.stop()
    await env.drain(limit=60000)
    env.record("controller beats per cycle (0.94 mix)", round(total, 4))
    env.check_target("MIN_RATE 0.5 under load, beats per cycle", round(rate, 4), ">= 0.495",
                     rate >= 0.5 * 0.99)
    env.finish()


def ident_of_hash(env, wanted, avoid=()):
    while True:
        ident = env.traffic_rng.getrandbits(env.config.id_w)
        if id_hash(ident) == wanted and ident not in avoid:
            return ident


def ident_not_hash(env, hashes):
    while True:
        ident = env.traffic_rng.getrandbits(env.config.id_w)
        if id_hash(ident) not in hashes:
            return ident


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_error_burst_isolation(dut):
    env = await started(dut)
    delayed = []
    checked = 0
    for channel, blocked_hash in (("ar", 5), ("aw", 9)):
        holder_id = ident_of_hash(env, blocked_hash)
        burst_id = ident_of_hash(env, blocked_hash, avoid=(holder_id,))
        make = env.read if channel == "ar" else env.write

        # A request of the hash held at the controller keeps the burst in the error slot
        env.ctrl.hold(holder_id)
        holder = make(1, ident=holder_id)
        while holder.downstream_cycle is None:
            await env.cycles(1)
        burst = make(2, ident=burst_id, length=3)
        while burst.grant_cycle is None:
            await env.cycles(1)
        probe = make(15, ident=ident_of_hash(env, blocked_hash, avoid=(holder_id, burst_id)))

        others = []
        for index in range(24):
            part = 3 + index % 11
            ident = ident_not_hash(env, (blocked_hash,))
            others.append(env.read(part, ident=ident) if index % 2 else env.write(part, ident=ident))
            await env.cycles(6)
            if burst.done.is_set() or probe.grant_cycle is not None:
                env.fail(f"{channel} error slot freed while a request of its hash is held at the controller")
        for request in others:
            await env.wait_request(request)
            limit = 2 if request.kind == "read" else 3
            start = request.accept_cycle if request.kind == "read" else max(request.accept_cycle,
                                                                            request.beats_done_cycle)
            if request.issue_cycle - start > limit:
                delayed.append(request)
            checked += 1

        env.ctrl.release(holder_id)
        for request in (holder, burst, probe):
            await env.wait_request(request)
    for request in delayed:
        env.dut._log.error("delayed by the error slot: %s, issued %d", request.describe(), request.issue_cycle)
    env.record("error burst, other hashes checked", checked)
    env.check_target("error burst, other hashes delayed", len(delayed), "0", not delayed)
    env.finish()
