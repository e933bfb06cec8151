# Directed cases: credits, parking, early W beats, budget writes, regulation enable, cross-channel hold
# and errors

import cocotb

from crl_mbr_model import (
    BEAT,
    BURST,
    CLASS_0,
    CLASS_1,
    MAX_LEVEL,
    MAX_RATE,
    MIN_LEVEL,
    MIN_RATE,
    REG_CTRL,
    REG_ERR_ADDR_HI,
    REG_ERR_ADDR_LO,
    REG_ERR_COUNT,
    REG_ERR_ID,
    REG_ERR_STATUS,
    REG_IRQ_ENABLE,
    THROTTLED,
    id_hash,
    part_reg,
)
from mbr_env import CHANNELS, MbrEnv
from test_mbr_review import apb_write_cycle, grant_cycles, limit_excess, rate_of, stop_streams


async def started(dut, latency=(1, 1)):
    env = MbrEnv(dut)
    env.ctrl.latency = latency
    await env.start()
    return env


def held_count(requests):
    return sum(1 for r in requests if r.accept_cycle is not None and r.grant_cycle is None)


# Credits
@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_credit_respecting_master(dut):
    env = await started(dut, latency=(1, 8))

    # With the controller stalled the master stops at a full queue and nothing parks
    env.ctrl.stall = 1.0
    sent = {}
    for part in (1, 8):
        sent[part, "ar"] = [env.read(part) for _ in range(env.config.read_depth + 3)]
        sent[part, "aw"] = [env.write(part) for _ in range(env.config.write_depth + 3)]
    await env.cycles(60)
    held = {key: held_count(requests) for key, requests in sent.items()}
    waiting = {key: sum(1 for r in requests if r.accept_cycle is None) for key, requests in sent.items()}
    env.ctrl.stall = 0.0
    for part in (1, 3, 8, 14):
        for channel in CHANNELS:
            env.stream(part, channel, count=300)
    await env.drain()

    for (part, channel), count in held.items():
        depth = env.config.depth(channel)
        env.check_target(f"held {channel.upper()} requests of partition {part}, controller stalled", count,
                         str(depth), count == depth)
        env.check_target(f"{channel.upper()} requests of partition {part} kept back by the master",
                         waiting[part, channel], "> 0", waiting[part, channel] > 0)
    parked = env.stats["ar parked"] + env.stats["aw parked"]
    env.check_target("requests parked with a credit-respecting master", parked, "0", parked == 0)
    env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_master_ignoring_credits(dut):
    env = await started(dut, latency=(1, 4))
    env.set_credit_mode(False)
    results = []
    for channel in CHANNELS:
        make = env.read if channel == "ar" else env.write

        # Four entries, two in the output queue, then the seventh parks and blocks the port
        env.ctrl.stall = 1.0
        own = [make(2) for _ in range(8)]
        other = make(5)
        await env.cycles(50)
        parked = env.skid[channel] is not None and env.skid[channel].request is own[6]
        accepted = sum(1 for r in own if r.accept_cycle is not None)
        blocked = other.accept_cycle is None
        env.ctrl.stall = 0.0
        for request in own + [other]:
            await env.wait_request(request)
        after = other.accept_cycle > own[6].queue_cycle
        early = channel == "aw" and own[6].beats_done_cycle < own[6].queue_cycle
        results.append((channel, parked, accepted, blocked, after, early))
    await env.drain()

    for channel, parked, accepted, blocked, after, early in results:
        name = channel.upper()
        env.check_target(f"{name} seventh request of a full partition parked", int(parked), "1", parked)
        env.check_target(f"{name} requests accepted, controller stalled", accepted, "7", accepted == 7)
        env.check_target(f"{name} other partition blocked while a request is parked", int(blocked), "1", blocked)
        env.check_target(f"{name} other partition accepted after the parked request entered", int(after), "1",
                         after)
        if channel == "aw":
            env.check_target("W beat of the parked write taken as its early beat", int(early), "1", early)
    late = env.stats["W beats written late"]
    env.check_target("early beats written a cycle late for a write entering a full queue", late, ">= 1", late >= 1)
    env.finish()


# Write data ahead of its address
@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_w_before_aw(dut):
    env = await started(dut, latency=(1, 4))

    # The first beat is taken early, the second waits for the first write's AW
    env.up.w_lead = 1
    first = env.write(3, aw_delay=8)
    second = env.write(9)
    await env.wait_request(first)
    await env.wait_request(second)
    first_early = first.beats_done_cycle < first.accept_cycle
    second_waited = second.beats_done_cycle > first.accept_cycle
    latency = first.issue_cycle - first.accept_cycle

    # A burst's first beat may come early too, and the rest follows its AW
    burst = env.write(4, length=2, aw_delay=5)
    follow = env.write(4)
    await env.wait_request(burst)
    await env.wait_request(follow)
    env.up.w_lead = 0

    # W with and after AW for comparison
    late = env.write(6, w_delay=3)
    together = env.write(6)
    await env.wait_request(late)
    await env.wait_request(together)
    await env.drain()

    env.check_target("first write's beat taken before its AW", int(first_early), "1", first_early)
    env.check_target("second early beat waits for the first write's AW", int(second_waited), "1", second_waited)
    env.check_target("early-beat write, AW to AWVALID cycles", latency, "<= 3", latency <= 3)
    early = env.stats["early W beats"]
    env.check_target("early W beats taken", early, ">= 2", early >= 2)
    env.finish()


# Budget register writes
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_budget_writes_during_traffic(dut):
    env = await started(dut, latency=(1, 6))
    part = 4
    flows = [env.stream(part, channel, own_ids=True, backlog=4) for channel in CHANNELS]
    for other in (0, 9):
        for channel in CHANNELS:
            env.stream(other, channel, own_ids=True)
    await env.configure(part, hard_limit=True)
    steps = (
        ("MIN_RATE then MAX_RATE", ((MIN_RATE, 0.3), (MAX_RATE, 0.6))),
        ("MAX_RATE then MIN_RATE", ((MAX_RATE, 0.2), (MIN_RATE, 0.1))),
        ("BURST then MAX_RATE", ((BURST, 4), (MAX_RATE, 0.5))),
        ("MAX_RATE then BURST", ((MAX_RATE, 0.3), (BURST, 16))),
    )
    results = []
    burst = 64
    for name, writes in steps:
        for offset, value in writes:
            if offset == BURST:
                burst = value
                await env.configure(part, burst=value)
            elif offset == MAX_RATE:
                await env.configure(part, max_rate=value)
            else:
                await env.configure(part, min_rate=value)
        settled = max([await apb_write_cycle(env, part_reg(part, offset)) for offset, _ in writes]) + 2
        await env.cycles(800)
        end = env.cycle
        rate = dict((offset, value) for offset, value in writes).get(MAX_RATE)
        cycles = [c for c in grant_cycles(flows[0].requests + flows[1].requests, settled) if c < end]
        results.append((name, limit_excess(cycles, rate, burst)))
    stop_streams(env)
    await env.configure(part, hard_limit=False)
    await env.drain()

    # BURST lowered below a full bucket cuts it at the next update
    await env.configure(part, min_rate=0.3, max_rate=2.0)
    await env.cycles(100)
    before = await env.reg_read(part_reg(part, MIN_LEVEL))
    await env.configure(part, burst=4)
    await env.reg_read(part_reg(part, MIN_LEVEL))
    await env.reg_read(part_reg(part, MAX_LEVEL))
    after = [await env.reg_read(part_reg(part, offset)) for offset in (MIN_LEVEL, MAX_LEVEL)]

    for name, excess in results:
        env.check_target(f"hard limit after {name}, beats above MAX_RATE x T + BURST + 2", round(excess, 2), "<= 0",
                         excess <= 0)
    env.check_target("MIN_LEVEL before BURST is lowered, beats", before / BEAT, "16.0", before == 16 * BEAT)
    env.check_target("MIN_LEVEL after BURST 4, beats", after[0] / BEAT, "4.0", after[0] == 4 * BEAT)
    env.check_target("MAX_LEVEL after BURST 4, beats", after[1] / BEAT, "4.0", after[1] == 4 * BEAT)
    env.finish()


# Regulation enable
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_regulation_disable_enable(dut):
    env = await started(dut, latency=(1, 6))
    part, max_rate, burst = 10, 0.1, 8
    await env.configure(part, max_rate=max_rate, burst=burst, hard_limit=True)
    flows = [env.stream(part, channel, own_ids=True, backlog=4) for channel in CHANNELS]
    for other in (1, 7):
        for channel in CHANNELS:
            env.stream(other, channel, own_ids=True)

    def excess_between(start, end):
        cycles = [c for c in grant_cycles(flows[0].requests + flows[1].requests, start) if c < end]
        return limit_excess(cycles, max_rate, burst), len(cycles) / (end - start)

    await env.cycles(300)
    phases = []
    for enable in (0, 1, 0, 1):
        await env.reg_write(REG_CTRL, enable)
        start = await apb_write_cycle(env, REG_CTRL) + 2
        await env.cycles(1500)
        phases.append((enable, *excess_between(start, env.cycle)))
        await env.reg_read(part_reg(part, THROTTLED))
    stop_streams(env)
    await env.configure(part, hard_limit=False)
    await env.drain()

    for index, (enable, excess, rate) in enumerate(phases):
        state = "enabled" if enable else "disabled"
        env.record(f"hard-limited partition, regulation {state} ({index}), beats per cycle", round(rate, 4))
        if enable:
            env.check_target(f"hard limit with regulation {state} ({index}), beats above bound", round(excess, 2),
                             "<= 0", excess <= 0)
        else:
            env.check_target(f"hard limit ignored with regulation {state} ({index}), beats above bound",
                             round(excess, 2), "> 0", excess > 0)
    env.finish()


# Cross-channel hold
@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_cross_channel_hold(dut):
    env = await started(dut, latency=(1, 4))
    reader, writer, free_writer = 2, 11, 12

    # The writer spends its one-beat minimum bucket and stays class 1
    await env.configure(writer, burst=1)
    for request in [env.write(writer) for _ in range(3)]:
        await env.wait_request(request)
    await env.cycles(2)
    writer_class = env.model.class_of(writer)

    results = []
    for part in (writer, free_writer):
        # Two reads fill the AR output queue with the controller holding AR, the third waits
        # at its head in class 0
        env.ctrl.closed.add("ar")
        reads = [env.read(reader, ident=0x10 | reader) for _ in range(4)]
        while len(env.issue_order["ar"]) < 2 or not env.queues["ar"][reader]:
            await env.cycles(1)
        await env.cycles(4)
        reader_class = env.model.class_of(reader)
        part_class = env.model.class_of(part)
        holds = env.stats["aw cross-channel holds"]
        writes = [env.write(part, ident=0x20 | part) for _ in range(4)]
        await env.cycles(40)
        opened = env.cycle
        env.ctrl.closed.discard("ar")
        for request in reads + writes:
            await env.wait_request(request)
        room = min(cycle for cycle, _ in env.issue_log["ar"] if cycle >= opened) + 1
        first = min(r.grant_cycle for r in writes)
        results.append((part, reader_class, part_class, first, room, env.stats["aw cross-channel holds"] - holds))
    throttled = await env.reg_read(part_reg(writer, THROTTLED))

    # One class 0 read waits in the AR output queue, which is not full, so only the queued
    # request holds the class 1 writer
    env.ctrl.closed.add("ar")
    read = env.read(reader, ident=0x10 | reader)
    while read.grant_cycle is None:
        await env.cycles(1)
    await env.cycles(2)
    queued_writer_class = env.model.class_of(writer)
    holds = env.stats["aw cross-channel holds by a queued class 0"]
    writes = [env.write(writer, ident=0x20 | writer) for _ in range(4)]
    await env.cycles(40)
    granted_while_queued = sum(1 for r in writes if r.grant_cycle is not None)
    queue_holds = env.stats["aw cross-channel holds by a queued class 0"] - holds
    env.ctrl.closed.discard("ar")
    for request in [read] + writes:
        await env.wait_request(request)
    queued_first = min(r.grant_cycle for r in writes) - read.downstream_cycle
    queued_throttled = await env.reg_read(part_reg(writer, THROTTLED)) - throttled
    await env.drain()

    env.check_target("writer class after spending BURST 1", writer_class, str(CLASS_1), writer_class == CLASS_1)
    for part, reader_class, part_class, first, room, holds in results:
        env.check_target(f"reader class, writer {part}", reader_class, str(CLASS_0), reader_class == CLASS_0)
        if part == writer:
            env.check_target("class 1 writer", part_class, str(CLASS_1), part_class == CLASS_1)
            env.check_target("class 1 writer, first AW grant after AR room returns, cycles", first - room, ">= 1",
                             first >= room + 1)
            env.check_target("class 1 writer, cycles held by the stalled reader", holds, ">= 30", holds >= 30)
        else:
            env.check_target("class 0 writer", part_class, str(CLASS_0), part_class == CLASS_0)
            env.check_target("class 0 writer, first AW grant before AR room returns, cycles", first - room, "< 0",
                             first < room)
    env.check_target("THROTTLED of the held class 1 writer", throttled, ">= 30", throttled >= 30)

    env.check_target("queued read, class at grant", read.grant_class, str(CLASS_0), read.grant_class == CLASS_0)
    env.check_target("queued read, writer class", queued_writer_class, str(CLASS_1), queued_writer_class == CLASS_1)
    env.check_target("class 1 writes granted while the class 0 read is queued", granted_while_queued, "0",
                     granted_while_queued == 0)
    env.check_target("cycles held by the queued class 0 read", queue_holds, ">= 30", queue_holds >= 30)
    env.check_target("first class 1 AW grant after the read is taken, cycles", queued_first, "1", queued_first == 1)
    env.check_target("THROTTLED of the writer held by the queued read", queued_throttled, ">= 30",
                     queued_throttled >= 30)
    env.finish()


# Error slot
def ident_of_hash(env, wanted, avoid=()):
    while True:
        ident = env.traffic_rng.getrandbits(env.config.id_w)
        if id_hash(ident) == wanted and ident not in avoid:
            return ident


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_error_slot_busy(dut):
    env = await started(dut, latency=(1, 4))
    results = []
    for channel, blocked_hash, other_hash in (("ar", 6, 11), ("aw", 2, 13)):
        make = env.read if channel == "ar" else env.write
        holder_id = ident_of_hash(env, blocked_hash)
        env.ctrl.hold(holder_id)
        holder = make(1, ident=holder_id)
        while holder.downstream_cycle is None:
            await env.cycles(1)

        # The first burst waits in the slot for the held request, the second at its head
        first = make(2, ident=ident_of_hash(env, blocked_hash, avoid=(holder_id,)), length=3)
        while first.grant_cycle is None:
            await env.cycles(1)
        second = make(3, ident=ident_of_hash(env, other_hash), length=1)
        normal = make(4, ident=ident_of_hash(env, other_hash))
        await env.wait_request(normal)
        await env.cycles(40)
        waiting = second.grant_cycle is None and not first.done.is_set()
        env.ctrl.release(holder_id)
        for request in (holder, first, second):
            await env.wait_request(request)
        ordered = second.grant_cycle > holder.controller_done_cycle
        results.append((channel, waiting, ordered))
    await env.drain()

    for channel, waiting, ordered in results:
        name = channel.upper()
        env.check_target(f"{name} second burst waits while the slot is busy", int(waiting), "1", waiting)
        env.check_target(f"{name} second burst picked after the first burst's hash drained", int(ordered), "1",
                         ordered)
    env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_error_registers_and_irq(dut):
    env = await started(dut, latency=(1, 4))
    checks = []

    async def error_state():
        values = {}
        for addr in (REG_ERR_STATUS, REG_ERR_ADDR_LO, REG_ERR_ADDR_HI, REG_ERR_ID, REG_ERR_COUNT):
            values[addr] = await env.reg_read(addr)
        return values

    def expect(name, values, status, request, count):
        addr = request.addr
        seen = (values[REG_ERR_STATUS], values[REG_ERR_ADDR_LO], values[REG_ERR_ADDR_HI], values[REG_ERR_ID],
                values[REG_ERR_COUNT])
        wanted = (status, addr & 0xFFFF_FFFF, addr >> 32, request.ident, count)
        checks.append((name, seen, wanted))

    # First burst recorded, interrupt masked
    read_burst = env.read(2, ident=0x3A7, addr=0xABCD_1234_5640, length=3)
    await env.wait_request(read_burst)
    expect("read burst recorded", await error_state(), 0x1, read_burst, 1)
    irq_masked = int(env.dut.irq.value)
    await env.reg_write(REG_IRQ_ENABLE, 1)
    await env.cycles(2)
    irq_enabled = int(env.dut.irq.value)

    # A second burst counts but does not replace the record
    write_burst = env.write(5, ident=0x155, addr=0x7FFF_0000_0080, length=1)
    await env.wait_request(write_burst)
    expect("second burst not recorded", await error_state(), 0x1, read_burst, 2)

    # Clearing ERROR drops the interrupt, and the next burst is recorded with WRITE
    await env.reg_write(REG_ERR_STATUS, 1)
    await env.cycles(2)
    irq_cleared = int(env.dut.irq.value)
    write_burst = env.write(6, ident=0x2F0, addr=0x0000_4321_0000, length=2)
    await env.wait_request(write_burst)
    expect("write burst recorded", await error_state(), 0x3, write_burst, 3)
    await env.reg_write(REG_ERR_COUNT, 0x5A)
    await env.reg_write(REG_ERR_STATUS, 1)

    # A read and a write burst picked in one cycle: the hard limit holds both until MAX_RATE
    # is raised, so that both arbiters pick them in the same cycle
    part = 9
    await env.configure(part, max_rate=0.0, burst=1, hard_limit=True)
    spend = [env.read(part) for _ in range(2)]
    for request in spend:
        await env.wait_request(request)
    both = [env.read(part, ident=0x0C1, length=1), env.write(part, ident=0x0C2, length=1)]
    await env.cycles(30)
    await env.configure(part, max_rate=2.0)
    for request in both:
        await env.wait_request(request)
    same_cycle = both[0].grant_cycle == both[1].grant_cycle
    expect("read and write burst in one cycle", await error_state(), 0x1, both[0], 2)
    await env.configure(part, hard_limit=False)
    await env.drain()

    for name, seen, wanted in checks:
        env.check_target(f"{name}: ERR_STATUS, ADDR_LO, ADDR_HI, ID, COUNT", " ".join(hex(v) for v in seen),
                         " ".join(hex(v) for v in wanted), seen == wanted)
    env.check_target("o_irq with IRQ_ENABLE clear", irq_masked, "0", irq_masked == 0)
    env.check_target("o_irq with IRQ_ENABLE set", irq_enabled, "1", irq_enabled == 1)
    env.check_target("o_irq after ERROR is cleared", irq_cleared, "0", irq_cleared == 0)
    env.check_target("read and write burst picked in one cycle", int(same_cycle), "1", same_cycle)
    env.finish()
