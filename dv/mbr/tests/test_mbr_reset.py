# Reset in the middle of traffic, the outputs in the first reset cycle, and accesses in the
# first cycles after reset

import cocotb
from cocotb.triggers import FallingEdge

from crl_mbr_model import (
    BURST,
    MAX_RATE,
    MIN_LEVEL,
    MIN_RATE,
    READ_BEATS,
    REG_CTRL,
    REG_ERR_COUNT,
    REG_ERR_STATUS,
    REG_IRQ_ENABLE,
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


# Outputs in the first reset cycle
LOW_IN_RESET = ("s_axi_arready", "s_axi_awready", "s_axi_wready", "apb_pready", "m_axi_arvalid", "m_axi_awvalid",
                "m_axi_wvalid", "s_axi_rvalid", "s_axi_bvalid", "rd_credit", "wr_credit", "irq")
TOWARDS_PEERS = ("m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "s_axi_rvalid", "s_axi_bvalid", "rd_credit",
                 "wr_credit", "irq")


def level(dut, name):
    return str(getattr(dut, name).value)


def is_low(text):
    return set(text) == {"0"}


async def wait_until(env, condition, limit, what):
    """Wait for a falling edge at which condition() holds."""
    for _ in range(limit):
        await FallingEdge(env.clock)
        if condition():
            return
    env.fail(f"{what} not seen within {limit} cycles")


async def reset_with_peer_ready(env, cycles, label, ready=None):
    """Apply reset from the rising edge after this falling edge, raise the peer ready named by
    ready in the first reset cycle, and check every output of LOW_IN_RESET in that cycle.

    The sample is taken at the falling edge, after i_rst_n has been driven low and before the
    edge that samples it, because an output that is a register ANDed with i_rst_n follows the
    reset input within the cycle.
    """
    dut = env.dut
    if level(dut, "rst_n") != "1":
        env.fail(f"rst_n is {level(dut, 'rst_n')} before the reset under test")

    def raise_ready():
        getattr(dut, ready).value = 1

    env.reset_entry_hook = raise_ready if ready else None
    release = cocotb.start_soon(env.reset(cycles))
    await FallingEdge(env.clock)
    env.reset_entry_hook = None
    names = LOW_IN_RESET + ("rst_n",) + ((ready,) if ready else ())
    seen = {name: level(dut, name) for name in names}
    await release
    if seen["rst_n"] != "0":
        env.fail(f"rst_n is {seen['rst_n']} in the cycle meant to be the first of reset")
    if ready and seen[ready] != "1":
        env.fail(f"{ready} could not be raised in the first reset cycle")
    high = [f"{name}={seen[name]}" for name in LOW_IN_RESET if not is_low(seen[name])]
    env.record(f"high outputs in reset, {label}", len(high), "0", not high)
    if high:
        env.fail(f"high in the first reset cycle{' with ' + ready + ' high' if ready else ''}: {', '.join(high)}")


async def quiet(env, cycles):
    """Nothing from before the reset reaches a peer, no credit is pulsed and o_irq stays low."""
    for _ in range(cycles):
        await FallingEdge(env.clock)
        high = [name for name in TOWARDS_PEERS if not is_low(level(env.dut, name))]
        if high:
            env.fail(f"{', '.join(high)} after reset with no new traffic")


async def check_full_credits(env, targets):
    """A full depth of credits per partition after reset.

    With the controller's AR and AW closed, a depth of each channel for every partition goes in
    back to back from a master that keeps to its credits. Then one more request parks, sent to
    the first partition of targets on each channel. The target partitions are filled last, so
    that the grants into the output queues free none of their entries.
    """
    env.ctrl.closed.update(("ar", "aw"))
    parts = list(range(env.config.parts))
    last = set(targets["ar"]) | set(targets["aw"])
    order = [part for part in parts if part not in last] + [part for part in parts if part in last]
    sent = {"ar": [], "aw": []}
    for part in order:
        sent["ar"] += [env.read(part) for _ in range(env.config.read_depth)]
        sent["aw"] += [env.write(part) for _ in range(env.config.write_depth)]
    await env.cycles(max(len(requests) for requests in sent.values()) + 8)
    for channel, requests in sent.items():
        accepted = sorted(request.accept_cycle for request in requests if request.accept_cycle is not None)
        if len(accepted) != len(requests):
            env.fail(f"{len(accepted)} of {len(requests)} {channel.upper()} requests accepted after reset, "
                     f"a full depth per partition")
        if accepted != list(range(accepted[0], accepted[0] + len(accepted))):
            gaps = [b - a for a, b in zip(accepted, accepted[1:]) if b - a != 1]
            env.fail(f"{channel.upper()} requests after reset not accepted back to back (gaps {gaps[:4]})")

    # One more request of a full queue must park
    env.set_credit_mode(False)
    extra = {}
    for channel in CHANNELS:
        depth = env.config.depth(channel)
        part = targets[channel][0]
        if len(env.queues[channel][part]) != depth:
            env.fail(f"{channel.upper()} queue of partition {part} holds {len(env.queues[channel][part])} "
                     f"requests, not its depth of {depth}")
        extra[channel] = env.read(part) if channel == "ar" else env.write(part)
    await env.cycles(6)
    await FallingEdge(env.clock)
    for channel, request in extra.items():
        skid = env.skid[channel]
        ready = level(env.dut, f"s_axi_{channel}ready")
        if request.accept_cycle is None or skid is None or skid.request is not request or ready != "0":
            env.fail(f"{request.describe()} beyond a full queue not parked ({channel.upper()}READY {ready})")
    env.ctrl.closed.difference_update(("ar", "aw"))
    await env.drain()


# Valid towards a peer, and the ready that the peer holds low before the reset
VALID_CASES = {
    "r": ("s_axi_rvalid", "s_axi_rready"),
    "b": ("s_axi_bvalid", "s_axi_bready"),
    "ar": ("m_axi_arvalid", "m_axi_arready"),
    "aw": ("m_axi_awvalid", "m_axi_awready"),
    "w": ("m_axi_wvalid", "m_axi_wready"),
}


async def valid_held_into_reset(dut, case):
    """A valid held high by a low ready, then reset with the ready raised in its first cycle.

    The valid must be low in that cycle, so nothing is transferred on the edge that samples
    the reset, and the request must not come back after it.
    """
    valid, ready = VALID_CASES[case]
    env = MbrEnv(dut)
    env.ctrl.latency = (1, 4)
    await env.start()
    part = 5
    if case == "r":
        env.up.r_stall = 1.0
    elif case == "b":
        env.up.b_stall = 1.0
    else:
        env.ctrl.closed.add(case)
    request = env.read(part) if case in ("r", "ar") else env.write(part)

    held = []

    def holding():
        held.append(level(dut, valid) == "1" and level(dut, ready) == "0")
        return held[-3:] == [True] * 3

    await wait_until(env, holding, 100, f"{valid} held with {ready} low")
    env.up.r_stall = env.up.b_stall = 0.0
    env.ctrl.closed.discard(case)
    await reset_with_peer_ready(env, 3, f"{case.upper()} held", ready)
    if not request.dropped:
        env.fail(f"{request.describe()} not dropped by the reset")
    await quiet(env, 12)
    await check_full_credits(env, {"ar": [part], "aw": [part]})
    env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_first_reset_cycle_upstream_r(dut):
    await valid_held_into_reset(dut, "r")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_first_reset_cycle_upstream_b(dut):
    await valid_held_into_reset(dut, "b")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_first_reset_cycle_downstream_ar(dut):
    await valid_held_into_reset(dut, "ar")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_first_reset_cycle_downstream_aw(dut):
    await valid_held_into_reset(dut, "aw")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_first_reset_cycle_downstream_w(dut):
    await valid_held_into_reset(dut, "w")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_first_reset_cycle_credits(dut):
    env = MbrEnv(dut)
    env.ctrl.latency = (1, 2)
    await env.start()
    for part in (2, 9, 11):
        for channel in CHANNELS:
            env.stream(part, channel)
    await env.cycles(40)

    # Reset in the cycle after a read and a write issue, the cycle of their credit pulses
    granted = {}

    def both_granted():
        vectors = {channel: level(dut, name) for channel, name in (("ar", "rd_grant"), ("aw", "wr_grant"))}
        if any(set(text) - {"0", "1"} for text in vectors.values()):
            env.fail(f"grant vectors not known: {vectors}")
        granted.update({channel: int(text, 2) for channel, text in vectors.items()})
        return granted["ar"] != 0 and granted["aw"] != 0

    await wait_until(env, both_granted, 200, "a read and a write issued in one cycle")
    await reset_with_peer_ready(env, 3, "credits due")
    targets = {channel: [part for part in range(env.config.parts) if granted[channel] >> part & 1]
               for channel in CHANNELS}
    for channel, parts in targets.items():
        env.record(f"{channel.upper()} credit pulses due in reset", len(parts), ">= 1", bool(parts))
    await quiet(env, 12)
    await check_full_credits(env, targets)
    env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_first_reset_cycle_irq(dut):
    env = MbrEnv(dut)
    env.ctrl.latency = (1, 4)
    await env.start()
    await env.reg_write(REG_IRQ_ENABLE, 1)
    burst = env.read(6, length=2)
    await env.wait_request(burst)
    await wait_until(env, lambda: level(dut, "irq") == "1", 20, "o_irq after a burst with IRQ_ENABLE set")
    await reset_with_peer_ready(env, 3, "irq set")
    await quiet(env, 4)
    for addr in (REG_IRQ_ENABLE, REG_ERR_STATUS, REG_ERR_COUNT):
        await env.reg_read(addr)
    await check_full_credits(env, {"ar": [6], "aw": [6]})
    env.finish()


# One-cycle reset in mid-traffic
def in_flight(env):
    """Requests held in the queues and outstanding at the controller, as the testbench tracks them."""
    held = sum(len(queue) for channel in CHANNELS for queue in env.queues[channel])
    outstanding = sum(sum(counts) for counts in env.outstanding.values())
    return held, outstanding


def slot_busy(env, channel):
    slot = env.slots[channel]
    return slot is not None and slot.cycle < env.cycle


def parked(env):
    return any(env.skid[channel] is not None and env.skid[channel].freed is None for channel in CHANNELS)


# Traffic that leads up to each reset, and the state the reset must fall in
RESET_POINTS = (
    ("traffic", "requests held and outstanding", {}, lambda env: True),
    ("read slot", "a read burst in its error slot", {"burst_chance": 0.1}, lambda env: slot_busy(env, "ar")),
    ("write slot", "a write burst in its error slot", {"burst_chance": 0.1}, lambda env: slot_busy(env, "aw")),
    ("early W", "a W beat ahead of its AW", {"w_lead": 1}, lambda env: env.w_early is not None),
    ("parked", "a request parked", {"credit_mode": False}, parked),
)
BASE_TRAFFIC = {}


def start_traffic(env, burst_chance=0.02, w_lead=0, credit_mode=True):
    env.up.w_lead = w_lead
    env.set_credit_mode(credit_mode)
    for part in range(env.config.parts):
        for channel in CHANNELS:
            env.stream(part, channel, burst_chance=burst_chance, random_fields=True)


async def reset_lengths(env, lengths):
    low = 0
    while True:
        await FallingEdge(env.clock)
        if level(env.dut, "rst_n") == "0":
            low += 1
        elif low:
            lengths.append(low)
            low = 0


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_one_cycle_reset_mid_traffic(dut):
    env = MbrEnv(dut)
    env.ctrl.latency = (4, 30)
    env.ctrl.stall = 0.3
    env.up.r_stall = 0.2
    env.up.b_stall = 0.2
    await env.start()
    lengths = []
    cocotb.start_soon(reset_lengths(env, lengths))
    start_traffic(env, **RESET_POINTS[0][2])

    for index, (key, name, _, ready) in enumerate(RESET_POINTS):
        await env.cycles(300)
        following = RESET_POINTS[index + 1][2] if index + 1 < len(RESET_POINTS) else BASE_TRAFFIC
        state = {}

        # i_rst_n low for the next cycle once the point is reached; the traffic after it is
        # presented from the first cycle after the reset
        def hook(left, ready=ready, following=following, state=state):
            if left != -1 or state:
                return
            held, outstanding = in_flight(env)
            if held and outstanding and ready(env):
                state.update(cycle=env.cycle, held=held, outstanding=outstanding)
                env.reset_left = 1
                env.before_release = lambda: start_traffic(env, **following)

        count = env.reset_count
        env.reset_hook = hook
        for _ in range(4000):
            if env.reset_count != count:
                break
            await env.cycles(1)
        env.reset_hook = None
        if env.reset_count == count:
            env.fail(f"no one-cycle reset with {name}: the point was not reached")
        dut._log.info("one-cycle reset with %s in cycle %d: %d requests held, %d outstanding", name,
                      state["cycle"] + 1, state["held"], state["outstanding"])
        env.record(f"one-cycle reset at {key}, held", state["held"])
        env.record(f"one-cycle reset at {key}, outstanding", state["outstanding"])

        # Traffic after the reset is checked from its first cycle
        responses = env.stats["responses"]
        await env.cycles(300)
        answered = env.stats["responses"] - responses
        env.record(f"one-cycle reset at {key}, responses after", answered, "> 0", answered > 0)
        if answered == 0:
            env.fail(f"no response in 300 cycles after the reset with {name}")

    for flow in list(env.streams):
        flow.stop()
    await env.drain()
    if lengths != [1] * len(RESET_POINTS):
        env.fail(f"reset lengths {lengths}, expected one cycle each")
    env.finish()
