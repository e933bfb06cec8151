# Directed cases from the design review, checked through the data view

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import crl_cov
from crl_env import FULL_STRB, LINE_BYTES, OKAY, SLVERR, Env, random_line_data, user_bits

PARTIAL = 0x0000_00FF_FF00_0F0F
REG_ERROR_STATUS = 0x020


class Sets:
    """Hands out unused sets, optionally in one bank."""

    def __init__(self, env, start=64):
        self.env = env
        self.next = start

    def take(self, bank=None):
        while bank is not None and self.next % 4 != bank:
            self.next += 1
        set_index = self.next % self.env.build.sets
        self.next += 1
        return set_index


async def settle(env):
    await env.drain()
    await env.quiesce()


async def fill_set(env, set_index, count=16, dirty=True, first_tag=1):
    """Install count lines one at a time, so that line i sits in way i."""
    lines = []
    for tag in range(first_tag, first_tag + count):
        line = env.build.line_of(set_index, tag)
        env.preload(line, random_line_data(env.rng))
        if dirty:
            env.up.write(line, random_line_data(env.rng), FULL_STRB)
        else:
            env.up.read(line)
        await settle(env)
        lines.append(line)
    return lines


async def read_back(env, lines):
    for index, line in enumerate(lines):
        env.up.read(line, ident=index % 8)
    await settle(env)


async def wait_memory_read(env, line, limit=2000):
    for _ in range(limit):
        if line in env.mem.reads_in_flight.values():
            return
        await RisingEdge(env.clock)
    env.fail(f"no memory read of {line:#x}")


async def place(env, steps):
    """Queue each (offset, issue) on the falling edge `offset` cycles from now."""
    requests = []
    now = 0
    await FallingEdge(env.clock)
    for offset, issue_request in sorted(steps, key=lambda step: step[0]):
        while now < offset:
            await FallingEdge(env.clock)
            now += 1
        requests.append(issue_request())
    return requests


async def wait_accepted(env, requests, limit=2000):
    for _ in range(limit):
        if all(request.accept_cycle is not None for request in requests):
            return
        await FallingEdge(env.clock)
    waiting = [request.describe() for request in requests if request.accept_cycle is None]
    env.fail(f"not accepted within {limit} cycles: {'; '.join(waiting[:3])}")


def shadow_of(env, lines):
    """A model in exact mode holding lines as installed one at a time by fill_set."""
    shadow = env.build.make_model()
    for line in lines:
        shadow.serial_write(line, bytes(LINE_BYTES), FULL_STRB, 0)
    return shadow


def distance(env, first, second, wanted, what):
    seen = second.accept_cycle - first.accept_cycle
    if seen != wanted:
        env.fail(f"{what}: requests accepted {seen} cycles apart, the case needs {wanted}")
    return seen


def wrote_back(env, line, since):
    return any(entry[1] == line and entry[3] == FULL_STRB for entry in env.mem.write_log[since:])


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_dr1_evicted_line_read(dut):
    env = Env(dut)
    await env.start()
    sets = Sets(env)

    # A slow write response keeps the evicted line in the WBB until the read is done.
    env.mem.write_latency = 200
    for gap in (1, 2, 3):
        set_index = sets.take()
        lines = await fill_set(env, set_index)
        victim = lines[0]
        newcomer = env.build.line_of(set_index, 0x100)
        env.preload(newcomer, random_line_data(env.rng))
        expected = shadow_of(env, lines).serial_read(newcomer, 0).victim
        writes = len(env.mem.write_log)
        reads = len(env.mem.read_log)
        miss, victim_read = await place(env, [
            (0, lambda: env.up.read(newcomer, ident=1)),
            (gap, lambda: env.up.read(victim, ident=2)),
        ])
        await settle(env)
        distance(env, miss, victim_read, gap, f"DR-1 read of evicted {victim:#x}")
        if expected != victim or not wrote_back(env, victim, writes):
            env.fail(f"DR-1: the miss to {newcomer:#x} did not write back way 0 ({victim:#x}), "
                     f"model victim {expected:#x}")
        if any(line == victim for _, line, _ in env.mem.read_log[reads:]):
            env.fail(f"DR-1: read of {victim:#x} {gap} cycles behind its eviction went to memory")
        crl_cov.sample_review(f"DR-1 evicted read distance {gap}")
        await read_back(env, lines + [newcomer])
    env.mem.write_latency = 6

    # Two misses to one set back to back must take different ways.
    for kind in ("read", "partial"):
        set_index = sets.take()
        lines = await fill_set(env, set_index)
        first = env.build.line_of(set_index, 0x200)
        second = env.build.line_of(set_index, 0x201)
        for line in (first, second):
            env.preload(line, random_line_data(env.rng))
        shadow = shadow_of(env, lines)
        if kind == "read":
            victims = {shadow.serial_read(line, 0).victim for line in (first, second)}
            steps = [(0, lambda: env.up.read(first, ident=1)), (1, lambda: env.up.read(second, ident=2))]
        else:
            victims = {shadow.serial_write(line, bytes(LINE_BYTES), PARTIAL, 0).victim
                       for line in (first, second)}
            steps = [(0, lambda: env.up.write(first, random_line_data(env.rng), PARTIAL, ident=1)),
                     (1, lambda: env.up.write(second, random_line_data(env.rng), PARTIAL, ident=2))]
        writes = len(env.mem.write_log)
        one, two = await place(env, steps)
        await settle(env)
        distance(env, one, two, 1, f"DR-1 back-to-back {kind} misses")
        seen = {line for _, line, _, strb in env.mem.write_log[writes:] if strb == FULL_STRB}
        if seen != victims:
            env.fail(f"DR-1 back-to-back {kind} misses wrote back {sorted(map(hex, seen))}, "
                     f"model victims {sorted(map(hex, victims))}")

        # Both newcomers must still be cached, so reading them goes nowhere near memory.
        reads = len(env.mem.read_log)
        await read_back(env, [first, second])
        refetched = [hex(line) for _, line, _ in env.mem.read_log[reads:]]
        if refetched:
            env.fail(f"DR-1 back-to-back {kind} misses: {refetched} lost from the cache")
        crl_cov.sample_review("DR-1 back-to-back set misses")
        await read_back(env, lines + [first, second])
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_dr2_write_hit_then_miss(dut):
    env = Env(dut)
    await env.start()
    sets = Sets(env, start=128)

    for strb in (FULL_STRB, PARTIAL):
        for gap in (1, 2, 3, 4):
            set_index = sets.take()
            lines = await fill_set(env, set_index, dirty=False)
            newcomer = env.build.line_of(set_index, 0x300)
            env.preload(newcomer, random_line_data(env.rng))
            writes = len(env.mem.write_log)
            hit = env.up.write(lines[0], random_line_data(env.rng), strb, ident=3)
            await ClockCycles(env.clock, gap)
            miss = env.up.read(newcomer, ident=4)
            await settle(env)
            distance(env, hit, miss, gap, "DR-2 write hit then same-set miss")
            if any(entry[1] == lines[0] for entry in env.mem.write_log[writes:]):
                env.fail(f"DR-2: line {lines[0]:#x}, just written (RRPV 0), was evicted by the miss")
            crl_cov.sample_review(f"DR-2 distance {gap}")

            # Push every line of the set out, then read them all back from memory.
            flushers = [env.build.line_of(set_index, 0x400 + index) for index in range(16)]
            for line in flushers:
                env.preload(line, random_line_data(env.rng))
                env.up.read(line)
                await settle(env)
            await read_back(env, lines + [newcomer])
    env.finish()


async def fill_beat_race(env, line, kind, lead, after):
    """Hold the fill of line, then send a request `after` cycles after releasing it."""
    env.mem.hold(line)
    env.up.read(line, ident=5, user=user_bits(prefetch=True))
    await wait_memory_read(env, line)
    await ClockCycles(env.clock, lead)
    fills = len(env.mem.fill_log)
    if after < 0:
        request = issue(env, kind, line)
        await ClockCycles(env.clock, -after)
        env.mem.release(line)
    else:
        env.mem.release(line)
        await ClockCycles(env.clock, after)
        request = issue(env, kind, line)
    await settle(env)
    fill_cycle = next(cycle for cycle, filled, _, _ in env.mem.fill_log[fills:] if filled == line)
    return request.accept_cycle - fill_cycle


def issue(env, kind, line):
    if kind == "read":
        return env.up.read(line, ident=6)
    strb = FULL_STRB if kind == "full" else PARTIAL
    return env.up.write(line, random_line_data(env.rng), strb, ident=6)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_dr3_requests_around_fill_beat(dut):
    env = Env(dut)
    await env.start()
    sets = Sets(env, start=256)
    reached = set()
    tag = 0x500
    for kind in ("read", "partial", "full"):
        for after in range(-2, 8):
            set_index = sets.take()
            line = env.build.line_of(set_index, tag)
            tag += 1
            env.preload(line, random_line_data(env.rng))
            seen = await fill_beat_race(env, line, kind, 6, after)
            if 0 <= seen <= 4:
                reached.add((kind, seen))
                crl_cov.sample_dr3(kind, seen)
            await read_back(env, [line])
    wanted = {(kind, gap) for kind in ("read", "partial", "full") for gap in range(5)}
    missing = sorted(wanted - reached)
    for kind in ("read", "partial", "full"):
        if all((kind, gap) in reached for gap in range(5)):
            crl_cov.sample_review({"read": "DR-3 read", "partial": "DR-3 partial write",
                                   "full": "DR-3 full write"}[kind])
    if missing:
        env.fail(f"DR-3: distances after the fill beat never reached: {missing}")
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_dr4_victim_with_bank_contention(dut):
    env = Env(dut)
    await env.start()
    sets = Sets(env, start=384)
    build = env.build

    # One cached line in each of six other sets of bank 1, hit by partial writes below
    busy = []
    for index in range(6):
        line = build.line_of((sets.take(bank=1) + build.sets // 2) % build.sets, 0x600 + index)
        env.preload(line, random_line_data(env.rng))
        env.up.write(line, random_line_data(env.rng), FULL_STRB)
        busy.append(line)
    await settle(env)

    tag = 0x680
    for kind in ("read", "partial", "full"):
        for gap in (1, 2, 3):
            set_index = sets.take(bank=1)
            lines = await fill_set(env, set_index)
            victim = lines[0]
            newcomer = build.line_of(set_index, 0x700)
            env.preload(newcomer, random_line_data(env.rng))
            expected = shadow_of(env, lines).serial_read(newcomer, 0).victim

            # Two fills of the bank wait in memory and land just after the miss.
            fills = []
            for line in busy[:2]:
                fill = build.line_of(build.set_of(line), tag)
                tag += 1
                env.preload(fill, random_line_data(env.rng))
                env.mem.hold(fill)
                env.up.read(fill, ident=3)
                fills.append(fill)
            for fill in fills:
                await wait_memory_read(env, fill)

            # The partial write hits fill the bank queue with read-modify-writes, and the miss
            # comes right after them, so its victim read waits behind them.
            writes = len(env.mem.write_log)
            hits = [env.up.write(line, random_line_data(env.rng), PARTIAL, ident=7) for line in busy]
            await wait_accepted(env, hits)

            def evict():
                for fill in fills:
                    env.mem.release(fill)
                return env.up.read(newcomer, ident=1)

            miss, victim_op = await place(env, [(0, evict), (gap, lambda: issue(env, kind, victim))])
            await settle(env)
            distance(env, miss, victim_op, gap, f"DR-4 {kind} of the victim")
            # A full write may cancel the entry before it is sent, so only the others must reach memory.
            evicted = any(line == victim for _, line, _, _ in env.mem.write_log[writes:])
            if expected != victim or not (evicted or kind == "full"):
                env.fail(f"DR-4 {kind}: the miss to {newcomer:#x} did not write back {victim:#x}")
            crl_cov.sample_review({"read": "DR-4 read", "partial": "DR-4 partial write",
                                   "full": "DR-4 full write"}[kind])
            await read_back(env, lines + busy + fills + [newcomer])
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_dr12_error_fill_then_access(dut):
    env = Env(dut)
    await env.start()
    sets = Sets(env, start=512)
    for after in range(0, 5):
        set_index = sets.take()
        lines = await fill_set(env, set_index, dirty=False)
        failing = env.build.line_of(set_index, 0x800)
        newcomer = env.build.line_of(set_index, 0x801)
        env.preload(failing, random_line_data(env.rng))
        env.preload(newcomer, random_line_data(env.rng))
        env.mem.read_error_lines.add(failing)

        env.mem.hold(failing)
        first = env.up.read(failing, ident=1)
        first.expect_resp = SLVERR
        first.expect_data = bytes(LINE_BYTES)
        await wait_memory_read(env, failing)
        await ClockCycles(env.clock, 4)
        env.mem.release(failing)
        await ClockCycles(env.clock, after)

        # Every fetch of the failing line fails, so no read of it may see OKAY.
        again = env.up.read(failing, ident=2)
        again.expect_resp = SLVERR
        again.expect_data = bytes(LINE_BYTES)
        env.up.write(newcomer, random_line_data(env.rng), FULL_STRB, ident=3)
        await settle(env)
        crl_cov.sample_review("DR-12 read")
        crl_cov.sample_review("DR-12 full write")
        env.mem.read_error_lines.discard(failing)
        status = await env.reg_read(REG_ERROR_STATUS)
        if not status & 2:
            env.fail(f"DR-12: ERROR_STATUS {status:#x} after an error fill")
        await env.reg_write(REG_ERROR_STATUS, 3)
        await read_back(env, lines + [newcomer, failing])
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_secondary_miss_in_wbb(dut):
    env = Env(dut)
    await env.start()
    sets = Sets(env, start=640)

    # Entry sent and waiting for its B, then entry held before AW.
    for stage in ("sent", "data"):
        set_index = sets.take()
        lines = await fill_set(env, set_index)
        victim = lines[0]
        newcomer = env.build.line_of(set_index, 0x900)
        env.preload(newcomer, random_line_data(env.rng))
        if stage == "sent":
            env.mem.write_latency = 400
        else:
            env.mem.aw.pause = True
        reads = len(env.mem.read_log)
        env.up.read(newcomer, ident=1)
        await env.drain()
        await ClockCycles(env.clock, 20)
        if stage == "sent" and not any(entry[1] == victim for entry in env.mem.write_log):
            env.fail(f"victim {victim:#x} not sent to memory within 20 cycles of its eviction")

        read = env.up.read(victim, ident=2)
        await env.wait_request(read)
        if any(line == victim for _, line, _ in env.mem.read_log[reads:]):
            env.fail(f"read of {victim:#x}, held in the WBB ({stage}), went to memory")
        env.up.write(victim + 16, random_line_data(env.rng), PARTIAL, ident=3)
        env.up.read(victim, ident=2)
        await ClockCycles(env.clock, 30)
        env.mem.aw.pause = False
        await settle(env)
        env.mem.write_latency = 6
        crl_cov.sample_review("secondary miss in WBB")
        await read_back(env, lines + [newcomer])
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_demand_hit_on_inflight_prefetch(dut):
    env = Env(dut)
    await env.start()
    sets = Sets(env, start=768)
    for kind in ("read", "partial", "full"):
        line = env.build.line_of(sets.take(), 0xA00)
        env.preload(line, random_line_data(env.rng))
        env.mem.hold(line)
        reads = len(env.mem.read_log)
        prefetch = env.up.read(line, ident=4, user=user_bits(prefetch=True, core=5))
        await wait_memory_read(env, line)
        await env.wait_request(prefetch)
        if prefetch.resp != OKAY or prefetch.rdata != bytes(LINE_BYTES):
            env.fail("prefetch R beat not OKAY with zero data")
        demand = issue(env, kind, line)
        await ClockCycles(env.clock, 10)
        env.mem.release(line)
        await settle(env)
        fetched = [entry for entry in env.mem.read_log[reads:] if entry[1] == line]
        if len(fetched) != 1:
            env.fail(f"demand {kind} on an in-flight prefetch of {line:#x}: {len(fetched)} memory reads")
        if demand.resp != OKAY:
            env.fail(f"demand {kind} on an in-flight prefetch answered {demand.resp}")
        crl_cov.sample_review("demand hit on in-flight prefetch")
        await read_back(env, [line])
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_r1_clean_victim_refill_behind_queued_hit(dut):
    # Memory answers within two cycles, so the new line's fill is back as early as it can be.
    env = Env(dut, latency=2)
    await env.start()
    sets = Sets(env, start=896)
    build = env.build

    # One dirty line in each of four other sets of bank 2
    busy = []
    for index in range(4):
        line = build.line_of((sets.take(bank=2) + build.sets // 2) % build.sets, 0xB00 + index)
        env.preload(line, random_line_data(env.rng))
        env.up.write(line, random_line_data(env.rng), FULL_STRB)
        busy.append(line)
    await settle(env)

    reached = set()
    tag = 0xB80
    for gap in (1, 2, 3):
        for hit_count in (1, 2, 3):
            set_index = sets.take(bank=2)
            lines = await fill_set(env, set_index, dirty=False)
            await read_back(env, lines)
            old = lines[0]
            newcomer = build.line_of(set_index, 0xC00)
            env.preload(newcomer, random_line_data(env.rng))
            shadow = shadow_of(env, lines)
            for line in lines + [old]:
                shadow.serial_read(line, 0)
            if shadow.serial_read(newcomer, 0).victim != old:
                env.fail(f"R-1: the model does not evict {old:#x} for {newcomer:#x}")

            # Four fills of the bank are held in memory and land while the hit is queued.
            fills = []
            for line in busy:
                fill = build.line_of(build.set_of(line), tag)
                tag += 1
                env.preload(fill, random_line_data(env.rng))
                env.mem.hold(fill)
                env.up.read(fill, ident=3)
                fills.append(fill)
            for fill in fills:
                await wait_memory_read(env, fill)

            # Read-modify-writes ahead of the hit, short of filling the four-entry bank queue
            hits = [env.up.write(line, random_line_data(env.rng), PARTIAL, ident=7) for line in busy[:hit_count]]
            await wait_accepted(env, hits)

            def queue_hit():
                for fill in fills:
                    env.mem.release(fill)
                return env.up.read(old, ident=1)

            reads = len(env.mem.read_log)
            fill_beats = len(env.mem.fill_log)
            queued, miss = await place(env, [(0, queue_hit), (gap, lambda: env.up.read(newcomer, ident=2))])
            await settle(env)
            distance(env, queued, miss, gap, "R-1 miss behind the queued hit")

            # The old line's read may be decided after the miss, and then it misses too. We count
            # the case as set up when it hit and the new line's fill beat came before its R beat.
            # The bank queue holds four requests, so the hit cannot be held back for long, and on
            # this design the margin stays within three cycles, reached at distances 1 and 2 only.
            hit = not any(line == old for _, line, _ in env.mem.read_log[reads:])
            beat = next(cycle for cycle, line, _, _ in env.mem.fill_log[fill_beats:] if line == newcomer)
            if hit and beat < queued.done_cycle:
                reached.add(gap)
                crl_cov.sample_review("R-1 fill before queued hit")

            reads = len(env.mem.read_log)
            await read_back(env, [old])
            if not any(line == old for _, line, _ in env.mem.read_log[reads:]):
                env.fail(f"R-1: {old:#x} still cached after the miss to {newcomer:#x} should have evicted it")
            await read_back(env, lines + busy + fills + [newcomer])
    if not reached:
        env.fail("R-1: no fill beat came before the queued hit returned, the case was never set up")
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_r3_same_line_waiter_with_all_mshrs_busy(dut):
    env = Env(dut)
    await env.start()
    sets = Sets(env, start=1152)
    build = env.build
    tag = 0xD00

    for kind in ("partial", "full"):
        for waiters in (1, 2):
            # Every MSHR holds a demand read whose fill is held in memory.
            held = []
            for index in range(build.mshrs):
                line = build.line_of(sets.take(), tag)
                env.preload(line, random_line_data(env.rng))
                env.mem.hold(line)
                held.append(env.up.read(line, ident=16 + index))
            for request in held:
                await wait_memory_read(env, request.line)
            target = held[0].line

            # Reads to other lines wait for any MSHR, then the write to the held line waits behind
            # its read target, and a later read of that line depends on the write.
            others = []
            for index in range(waiters):
                line = build.line_of(sets.take(), tag + 1)
                env.preload(line, random_line_data(env.rng))
                others.append(line)
            tag += 2
            waiting = [env.up.read(line, ident=1 + index) for index, line in enumerate(others)]
            await wait_accepted(env, waiting)
            write = issue(env, kind, target)
            await wait_accepted(env, [write])
            follower = env.up.read(target, ident=4)
            await ClockCycles(env.clock, 40)
            if any(request.done.is_set() for request in waiting + [follower]):
                env.fail("R-3: a read finished while every MSHR was busy")
            if any(line in env.mem.reads_in_flight.values() for line in others):
                env.fail(f"R-3: a memory read was issued with all {build.mshrs} MSHRs busy")

            # Freeing the one MSHR must complete the oldest waiter and the write, while every
            # other fill is still held, so nothing else can wake them. The cycle watchdog stands
            # down while memory holds a fill, so each wait here carries its own limit.
            env.mem.release(target)
            await env.wait_request(held[0], limit=400)
            await env.wait_request(waiting[0], limit=400)
            await env.wait_request(follower, limit=400)
            crl_cov.sample_review({"partial": "R-3 partial write", "full": "R-3 full write"}[kind])

            for request in held[1:]:
                env.mem.release(request.line)
            await settle(env)
            await read_back(env, [request.line for request in held] + others)
    env.finish()
