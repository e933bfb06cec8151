# Directed cases from the design review, checked through the data view

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import crl_cov
from crl_env import FULL_STRB, LINE_BYTES, OKAY, SLVERR, Env, first_difference, random_line_data, user_bits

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


async def fill_set(env, set_index, count=16, dirty=True, first_tag=1, user=0):
    """Install count lines one at a time, so that line i sits in way i."""
    lines = []
    for tag in range(first_tag, first_tag + count):
        line = env.build.line_of(set_index, tag)
        env.preload(line, random_line_data(env.rng))
        if dirty:
            env.up.write(line, random_line_data(env.rng), FULL_STRB, user=user)
        else:
            env.up.read(line, user=user)
        await settle(env)
        lines.append(line)
    return lines


async def read_back(env, lines):
    for index, line in enumerate(lines):
        env.up.read(line, ident=index % 8)
    await settle(env)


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


def shadow_of(env, lines, user=0):
    """A model in exact mode holding lines as installed one at a time by fill_set."""
    shadow = env.build.make_model()
    for line in lines:
        shadow.serial_write(line, bytes(LINE_BYTES), FULL_STRB, user)
    return shadow


class Signatures:
    """Hands out signatures whose predictor counters no earlier request has trained.

    A fresh shadow model starts with every counter at zero, so its insertion RRPV and
    victims match the slice's only for a signature that nothing before has used.
    """

    def __init__(self, first=0x100):
        self.next = first

    def take(self, part=0):
        signature = self.next
        self.next += 1
        return user_bits(part=part, signature=signature)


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
    signatures = Signatures()

    # A slow write response keeps the evicted line in the WBB until the read is done.
    env.mem.write_latency = 200
    for gap in (1, 2, 3):
        set_index = sets.take()
        user = signatures.take()
        lines = await fill_set(env, set_index, user=user)
        victim = lines[0]
        newcomer = env.build.line_of(set_index, 0x100)
        env.preload(newcomer, random_line_data(env.rng))
        expected = shadow_of(env, lines, user).serial_read(newcomer, user).victim
        writes = len(env.mem.write_log)
        reads = len(env.mem.read_log)
        miss, victim_read = await place(env, [
            (0, lambda: env.up.read(newcomer, ident=1, user=user)),
            (gap, lambda: env.up.read(victim, ident=2, user=user)),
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

    # Two misses to one set back to back must take different ways. The first fill is still
    # pending when the second miss chooses, so the shadow holds it to keep its way out of the
    # candidates, as the slice does.
    for kind in ("read", "partial"):
        set_index = sets.take()
        user = signatures.take()
        lines = await fill_set(env, set_index, user=user)
        first = env.build.line_of(set_index, 0x200)
        second = env.build.line_of(set_index, 0x201)
        for line in (first, second):
            env.preload(line, random_line_data(env.rng))
        shadow = shadow_of(env, lines, user)
        shadow.hold_fill(first)
        if kind == "read":
            victims = {shadow.serial_read(line, user).victim for line in (first, second)}
            steps = [(0, lambda: env.up.read(first, ident=1, user=user)),
                     (1, lambda: env.up.read(second, ident=2, user=user))]
        else:
            victims = {shadow.serial_write(line, bytes(LINE_BYTES), PARTIAL, user).victim
                       for line in (first, second)}
            steps = [(0, lambda: env.up.write(first, random_line_data(env.rng), PARTIAL, ident=1, user=user)),
                     (1, lambda: env.up.write(second, random_line_data(env.rng), PARTIAL, ident=2, user=user))]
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
    await env.wait_memory_read(line)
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
                await env.wait_memory_read(fill)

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
        await env.wait_memory_read(failing)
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
        await env.wait_memory_read(line)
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
                await env.wait_memory_read(fill)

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
                await env.wait_memory_read(request.line)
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


# Tag pipeline hazards between an op at T3 and the younger ops of its set

REG_PIPE_REPLAYS = 0x02C
REG_COUNTER_CLEAR = 0x01C
REG_MAINT_CMD = 0x100
REG_MAINT_TARGET = 0x104
REG_MAINT_STATUS = 0x108
MAINT_CLEAN = 1
MAINT_SCOPE_LINE = 0
MAINT_BUSY = 1
MAINT_DONE = 2


class ApbLog:
    """Records the cycle of every APB access phase, on the scoreboard's cycle count."""

    def __init__(self, env):
        self.env = env
        self.accesses = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(self.env.clock)
            access = dut.apb_psel.value == 1 and dut.apb_penable.value == 1 and dut.apb_pready.value == 1
            write = dut.apb_pwrite.value == 1
            address = int(dut.apb_paddr.value) & 0xFFC if access else None
            data = int(dut.apb_prdata.value) if access and not write else None
            await ReadOnly()
            if access:
                self.accesses.append((self.env.cycle, address, write, data))

    def last_write(self, address):
        cycles = [cycle for cycle, seen, write, _ in self.accesses if write and seen == address]
        if not cycles:
            self.env.fail(f"no APB write of {address:#05x} seen")
        return cycles[-1]


async def force_out(env, set_index, tag):
    """Evict every line of a set: sixteen misses whose fills are held must take sixteen ways."""
    lines = [env.build.line_of(set_index, tag + index) for index in range(16)]
    for line in lines:
        env.preload(line, random_line_data(env.rng))
        env.mem.hold(line)
    for index, line in enumerate(lines):
        env.up.read(line, ident=32 + index)
    for line in lines:
        await env.wait_memory_read(line)
    for line in lines:
        env.mem.release(line)
    await settle(env)
    return lines


def check_memory_image(env, lines, what):
    """Memory must hold the model's image of every line that has left the cache.

    A difference is recorded and the test goes on, so one run shows every distance that fails.
    """
    good = True
    for line in lines:
        expected = env.model.image(line)
        seen = env.mem.data(line)
        if seen != expected:
            env.soft_fail(f"{what}: memory image of {line:#x} differs from the model, "
                          f"{first_difference(expected, seen)}")
            good = False
    return good


def written_back(env, lines, since):
    return [hex(entry[1]) for entry in env.mem.write_log[since:] if entry[1] in lines]


async def mapped(env, offset):
    """Read one register on the pins, so that a missing register fails the test with a message
    rather than the APB driver's exception."""
    dut = env.dut
    await FallingEdge(env.clock)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = offset
    await FallingEdge(env.clock)
    dut.apb_penable.value = 1
    await RisingEdge(env.clock)
    refused = dut.apb_pslverr.value == 1
    await FallingEdge(env.clock)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    return not refused


async def hits_elsewhere(env, set_index, count):
    lines = await fill_set(env, set_index, count=count, dirty=False, first_tag=0x40)
    return lines


async def configure_mask(env, part, mask):
    offset = 0x200 + 0x20 * part
    await env.reg_write(offset, mask)
    env.model.write_reg(offset, mask)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_tp1_write_hit_then_same_set_miss(dut):
    env = Env(dut)
    await env.start()
    sets = Sets(env, start=1280)
    others = await hits_elsewhere(env, sets.take(), 4)

    # Partition 1 may only allocate ways 7 to 15, so with every way at RRPV 0 its miss evicts
    # way 7 whether or not the write hit's RRPV reached it, and only the dirty bit decides
    # whether the write survives.
    await configure_mask(env, 1, 0xFF80)
    tag = 0x100
    reached = set()
    for strb in (FULL_STRB, PARTIAL):
        for gap in (1, 2, 3, 4):
            set_index = sets.take()
            lines = await fill_set(env, set_index, dirty=False)
            await read_back(env, lines)
            target = lines[7]
            newcomer = env.build.line_of(set_index, tag)
            tag += 1
            env.preload(newcomer, random_line_data(env.rng))
            writes = len(env.mem.write_log)

            steps = [(0, lambda: env.up.write(target, random_line_data(env.rng), strb, ident=3))]
            for offset in range(1, gap):
                steps.append((offset, lambda offset=offset: env.up.read(others[offset - 1], ident=4)))
            steps.append((gap, lambda: env.up.read(newcomer, ident=5, user=user_bits(part=1, core=1))))
            requests = await place(env, steps)
            await settle(env)
            distance(env, requests[0], requests[-1], gap, "TP-1 write hit then same-set miss")
            kind = "full" if strb == FULL_STRB else "partial"

            # Victims are exact only under serialized traffic, so the case counts as reached when
            # way 7 went. A line that left the cache clean would read back stale from memory.
            reads = len(env.mem.read_log)
            await read_back(env, [target])
            if any(line == target for _, line, _ in env.mem.read_log[reads:]):
                if not wrote_back(env, target, writes):
                    env.soft_fail(f"TP-1 {kind} write hit, distance {gap}: {target:#x} left the cache "
                                  f"without a write-back")
                reached.add(gap)
                crl_cov.sample_review(f"TP-1 distance {gap}")
            dut._log.info("TP-1 %s write hit, distance %d: write-backs of the set %s", kind, gap,
                          written_back(env, lines, writes))
            good = not env.errors

            await force_out(env, set_index, 0x200 + tag * 16)
            good &= check_memory_image(env, lines + [newcomer],
                                       f"TP-1 {kind} write hit, distance {gap}, after forcing the set out")
            # A lost write would also fail the read-back, so it is left out after a recorded failure.
            if good:
                await read_back(env, lines + [newcomer])
    if not reached:
        env.fail("TP-1: the miss never evicted the line of the write hit")
    dut._log.info("TP-1: the miss evicted the written line at distances %s", sorted(reached))
    env.finish()


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_tp2_write_hit_ahead_of_hit_and_error_invalidate(dut):
    env = Env(dut)
    await env.start()
    sets = Sets(env, start=1408)
    tag = 0x300

    # A partial write hit to way 3 directly ahead of a read hit to way 5 of the set
    for gap in (1, 2, 3, 4):
        set_index = sets.take()
        lines = await fill_set(env, set_index, dirty=False)
        steps = [(0, lambda: env.up.write(lines[3], random_line_data(env.rng), PARTIAL, ident=3)),
                 (gap, lambda: env.up.read(lines[5], ident=4))]
        write, read = await place(env, steps)
        await settle(env)
        distance(env, write, read, gap, "TP-2 write hit then same-set hit")
        await force_out(env, set_index, tag)
        tag += 16
        check_memory_image(env, lines, f"TP-2 write hit {gap} cycles ahead of a hit")
        crl_cov.sample_review(f"TP-2 hit distance {gap}")

    # The same write around the internal invalidate of a failed fill in way 15
    reached = set()
    for after in range(-2, 12):
        set_index = sets.take()
        lines = await fill_set(env, set_index, count=15, dirty=False)
        failing = env.build.line_of(set_index, 0x80)
        env.preload(failing, random_line_data(env.rng))
        env.mem.read_error_lines.add(failing)
        env.mem.hold(failing)
        miss = env.up.read(failing, ident=1)
        miss.expect_resp = SLVERR
        miss.expect_data = bytes(LINE_BYTES)
        await env.wait_memory_read(failing)
        await ClockCycles(env.clock, 4)
        fills = len(env.mem.fill_log)
        if after < 0:
            write = env.up.write(lines[3], random_line_data(env.rng), PARTIAL, ident=3)
            await ClockCycles(env.clock, -after)
            env.mem.release(failing)
        else:
            env.mem.release(failing)
            await ClockCycles(env.clock, after)
            write = env.up.write(lines[3], random_line_data(env.rng), PARTIAL, ident=3)
        await settle(env)
        beat = next(cycle for cycle, line, _, _ in env.mem.fill_log[fills:] if line == failing)
        reached.add(write.accept_cycle - beat)
        env.mem.read_error_lines.discard(failing)
        await env.reg_write(REG_ERROR_STATUS, 3)

        await force_out(env, set_index, tag)
        tag += 16
        check_memory_image(env, lines, f"TP-2 write hit {write.accept_cycle - beat} cycles after an error fill beat")
    if not all(gap in reached for gap in range(0, 8)):
        env.fail(f"TP-2: write hits after the error fill beat reached only the distances {sorted(reached)}")
    crl_cov.sample_review("TP-2 error fill invalidate")
    env.finish()


async def wait_maintenance(env, limit=20000):
    for _ in range(limit // 4):
        status = await env.reg_read(REG_MAINT_STATUS)
        if status & MAINT_DONE and not status & MAINT_BUSY:
            await env.reg_write(REG_MAINT_STATUS, MAINT_DONE)
            return
    env.fail(f"maintenance command not done within {limit} cycles (MAINT_STATUS {status:#x})")


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_tp2_write_hit_ahead_of_maintenance_clean(dut):
    env = Env(dut)
    await env.start()
    sets = Sets(env, start=1536)
    apb = ApbLog(env)
    tag = 0x400
    reached = set()
    for offset in (REG_MAINT_CMD, REG_MAINT_TARGET, REG_MAINT_STATUS):
        if not await mapped(env, offset):
            env.fail(f"maintenance register {offset:#05x} answers PSLVERR")

    # A line clean of way 3 starts while a partial write to way 3 is on its way. Clean never
    # loses data whichever of the two comes first, and the line must end dirty or written back.
    for offset in range(-6, 10):
        set_index = sets.take()
        lines = await fill_set(env, set_index, dirty=False)
        env.up.write(lines[3], random_line_data(env.rng), FULL_STRB, ident=2)
        await settle(env)
        before = env.model.image(lines[3])
        await env.reg_write(REG_MAINT_TARGET, set_index | 3 << 16)

        command = MAINT_CLEAN | MAINT_SCOPE_LINE << 4

        def start():
            cocotb.start_soon(env.reg_write(REG_MAINT_CMD, command))

        def write_hit():
            return env.up.write(lines[3], random_line_data(env.rng), PARTIAL, ident=3)

        steps = [(max(0, -offset), start), (max(0, offset), write_hit)]
        placed = await place(env, steps)
        write = next(item for item in placed if item is not None)
        await settle(env)
        await wait_maintenance(env)
        access = apb.last_write(REG_MAINT_CMD)
        reached.add(write.accept_cycle - access)

        # Written back by the clean, before or after the write landed
        seen = env.mem.data(lines[3])
        if seen not in (before, env.model.image(lines[3])):
            env.fail(f"TP-2: after the clean, memory holds neither value of {lines[3]:#x}")
        await force_out(env, set_index, tag)
        tag += 16
        check_memory_image(env, lines, f"TP-2 write hit {write.accept_cycle - access} cycles from a clean")
        crl_cov.sample_review("TP-2 maintenance clean")
    if not all(gap in reached for gap in range(-2, 5)):
        env.fail(f"TP-2: write hits reached only the distances {sorted(reached)} from the clean")
    env.finish()


def issue_line(env, kind, line, ident):
    if kind == "read":
        return env.up.read(line, ident=ident)
    return env.up.write(line, random_line_data(env.rng), PARTIAL, ident=ident)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_tp3_requests_around_fill_slot_release(dut):
    latency = 20
    env = Env(dut, latency=latency)
    await env.start()
    sets = Sets(env, start=1664)
    reached = set()
    tag = 0x500
    for order in (("read", "write"), ("write", "read")):
        for offset in range(latency - 4, latency + 18):
            line = env.build.line_of(sets.take(), tag)
            tag += 1
            env.preload(line, random_line_data(env.rng))
            fills = len(env.mem.fill_log)

            # A miss, then a read and a write of its line in consecutive cycles, then a read that
            # must see the write.
            steps = [(0, lambda: env.up.read(line, ident=1)),
                     (offset, lambda: issue_line(env, order[0], line, 2)),
                     (offset + 1, lambda: issue_line(env, order[1], line, 3)),
                     (offset + 2, lambda: env.up.read(line, ident=4))]
            requests = await place(env, steps)
            for request in requests:
                await env.wait_request(request, limit=600)
            await settle(env)
            beat = next(cycle for cycle, filled, _, _ in env.mem.fill_log[fills:] if filled == line)
            reached.add(requests[1].accept_cycle - beat)
        crl_cov.sample_review(f"TP-3 {order[0]} then {order[1]}")
    wanted = set(range(-2, 12))
    if not wanted <= reached:
        env.fail(f"TP-3: distances from the fill beat never reached: {sorted(wanted - reached)}")
    env.finish()


async def occupancy_of(env, part):
    return await env.reg_read(0x400 + 0x20 * part + 0x10)


async def set_config(env, part, field, value):
    offset = 0x200 + 0x20 * part + {"way_mask": 0x0, "min_lines": 0x4, "max_lines": 0x8}[field]
    await env.reg_write(offset, value)
    env.model.write_reg(offset, value)


def noalloc_write(env, line, since):
    """A write that did not allocate goes to memory at once with its own strobes."""
    return any(entry[1] == line for entry in env.mem.write_log[since:])


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_tp4_limit_and_mask_writes_around_allocation(dut):
    env = Env(dut)
    await env.start()
    apb = ApbLog(env)
    sets = Sets(env, start=1800)
    build = env.build
    part = 5
    user = user_bits(part=part, core=part)
    burst = 6
    tag = 0x600
    reached = {"maximum": set(), "way mask": set()}

    # Probes that can only allocate way 0 or way 4 show where a line went.
    await set_config(env, 15, "way_mask", 0x0001)
    await set_config(env, 14, "way_mask", 0x0010)
    for kind in ("maximum", "way mask"):
        for start in range(0, burst + 6):
            await set_config(env, part, "max_lines", build.sets * 16)
            await set_config(env, part, "way_mask", 0x000F)
            before = await occupancy_of(env, part)
            if kind == "maximum":
                register, value = 0x200 + 0x20 * part + 0x8, before
            else:
                register, value = 0x200 + 0x20 * part, 0x00F0
            targets = []
            for _ in range(burst):
                line = build.line_of(sets.take(), tag)
                tag += 1
                env.preload(line, random_line_data(env.rng))
                targets.append(line)
            writes = len(env.mem.write_log)

            def program():
                cocotb.start_soon(env.reg_write(register, value))

            def allocate(line, ident):
                return lambda: env.up.write(line, random_line_data(env.rng), FULL_STRB, ident=ident, user=user)

            steps = [(4 + index, allocate(line, index)) for index, line in enumerate(targets)]
            steps.append((start, program))
            placed = await place(env, steps)
            requests = [item for item in placed if item is not None]
            await settle(env)
            env.model.write_reg(register, value)
            access = apb.last_write(register)
            for request in requests:
                reached[kind].add(request.accept_cycle - access)

            allocated = [not noalloc_write(env, request.line, writes) for request in requests]
            if kind == "maximum":
                # Requests accepted after the access phase are decided after the write.
                late = [request.describe() for request, took in zip(requests, allocated)
                        if took and request.accept_cycle > access]
                if late:
                    env.fail(f"TP-4: partition {part} allocated above its new maximum {value}: {late}")
                seen = await occupancy_of(env, part)
                if seen != before + sum(allocated):
                    env.fail(f"TP-4: partition {part} occupancy {seen}, {before} plus {sum(allocated)} allocations")
            else:
                if not all(allocated):
                    env.fail("TP-4: a write miss to an empty set did not allocate")
                for request in requests:
                    probes = []
                    for probe_part in (15, 14):
                        probe_writes = len(env.mem.write_log)
                        probe = build.line_of(build.set_of(request.line), tag)
                        tag += 1
                        env.up.write(probe, random_line_data(env.rng), FULL_STRB, ident=7,
                                     user=user_bits(part=probe_part))
                        await settle(env)
                        probes.append(wrote_back(env, request.line, probe_writes))
                    if probes.count(True) != 1:
                        env.fail(f"TP-4: {request.describe()} found in neither way 0 nor way 4")
                    if request.accept_cycle > access and probes[0]:
                        env.fail(f"TP-4: {request.describe()}, accepted {request.accept_cycle - access} cycles "
                                 f"after the way mask write, allocated way 0 outside the new mask")
        crl_cov.sample_review(f"TP-4 {kind}")
    for kind, distances in reached.items():
        if not set(range(-3, 4)) <= distances:
            env.fail(f"TP-4 {kind}: requests reached only the distances {sorted(distances)} from the write")
    env.finish()


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_tp5_invalidate_ahead_of_allocation_at_minimum(dut):
    env = Env(dut)
    await env.start()
    apb = ApbLog(env)
    sets = Sets(env, start=1900)
    build = env.build
    owner, evictor = 2, 3
    owner_user = user_bits(part=owner, core=owner)
    evictor_user = user_bits(part=evictor, core=evictor)
    await set_config(env, evictor, "way_mask", 0x0001)
    tag = 0x700
    outcomes = set()

    # The owner sits on its minimum with one dirty line in way 0 of a set, the only way the
    # evictor may take. A miss of the owner lifts it one above, and its failed fill brings it back.
    for after in range(-4, 16):
        exposed_set, failing_set = sets.take(), sets.take()
        exposed = build.line_of(exposed_set, tag)
        failing = build.line_of(failing_set, tag + 1)
        newcomer = build.line_of(exposed_set, tag + 2)
        tag += 3
        for line in (exposed, failing, newcomer):
            env.preload(line, random_line_data(env.rng))
        env.up.write(exposed, random_line_data(env.rng), FULL_STRB, ident=1, user=owner_user)
        await settle(env)
        minimum = await occupancy_of(env, owner)
        await set_config(env, owner, "min_lines", minimum)

        env.mem.read_error_lines.add(failing)
        env.mem.hold(failing)
        miss = env.up.read(failing, ident=2, user=owner_user)
        miss.expect_resp = SLVERR
        miss.expect_data = bytes(LINE_BYTES)
        await env.wait_memory_read(failing)
        allocated = env.cycle
        await ClockCycles(env.clock, 4)

        polling = True

        async def poll():
            while polling:
                await occupancy_of(env, owner)

        poller = cocotb.start_soon(poll())
        writes = len(env.mem.write_log)
        if after < 0:
            request = env.up.write(newcomer, random_line_data(env.rng), FULL_STRB, ident=3, user=evictor_user)
            await ClockCycles(env.clock, -after)
            env.mem.release(failing)
        else:
            env.mem.release(failing)
            await ClockCycles(env.clock, after)
            request = env.up.write(newcomer, random_line_data(env.rng), FULL_STRB, ident=3, user=evictor_user)
        await settle(env)
        polling = False
        await poller
        env.mem.read_error_lines.discard(failing)
        await env.reg_write(REG_ERROR_STATUS, 3)

        evicted = wrote_back(env, exposed, writes)
        refused = noalloc_write(env, newcomer, writes) and not evicted
        if evicted == refused:
            env.fail(f"TP-5: the evictor's write of {newcomer:#x} neither allocated nor went to memory alone")
        seen = await occupancy_of(env, owner)
        if seen != minimum - int(evicted):
            env.fail(f"TP-5: owner occupancy {seen} after the invalidate, minimum {minimum}, "
                     f"evicted {evicted}")

        # Once a read has shown the owner on its minimum, a later allocation may not take its line.
        reads = [(cycle - 1, data) for cycle, address, write, data in apb.accesses
                 if not write and address == 0x410 + 0x20 * owner and cycle - 1 > allocated]
        shown = [cycle for cycle, data in reads if data <= minimum and cycle < request.accept_cycle]
        dut._log.info("TP-5 %d cycles after the release: evictor accepted in cycle %d, evicted %s, "
                      "owner occupancy reads %s", after, request.accept_cycle, evicted, reads[:16])
        if evicted and shown:
            env.soft_fail(f"TP-5: {request.describe()} evicted the owner's line although OCCUPANCY read "
                     f"{minimum} (its minimum) in the setup phase at cycle {shown[-1]}")
        outcomes.add(evicted)
    if outcomes != {True, False}:
        env.fail(f"TP-5: the sweep never crossed the invalidate, evicted outcomes {sorted(outcomes)}")
    crl_cov.sample_review("TP-5 error fill invalidate")
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_pipe_replays_counted(dut):
    env = Env(dut)
    await env.start()
    sets = Sets(env, start=2000)

    if not await mapped(env, REG_PIPE_REPLAYS):
        env.fail(f"PIPE_REPLAYS ({REG_PIPE_REPLAYS:#05x}) answers PSLVERR")

    # One request at a time never replays.
    set_index = sets.take()
    lines = await fill_set(env, set_index)
    await read_back(env, lines)
    seen = await env.reg_read(REG_PIPE_REPLAYS)
    if seen:
        env.fail(f"PIPE_REPLAYS reads {seen} after serialized traffic")

    # Misses to one set in consecutive cycles each change its tags under the next one.
    newcomers = [env.build.line_of(set_index, 0x800 + index) for index in range(4)]
    for line in newcomers:
        env.preload(line, random_line_data(env.rng))
    await place(env, [(index, lambda line=line, index=index: env.up.read(line, ident=index))
                      for index, line in enumerate(newcomers)])
    await settle(env)
    replays = await env.reg_read(REG_PIPE_REPLAYS)
    if not replays:
        env.fail("PIPE_REPLAYS reads 0 after four back-to-back misses to one set")
    dut._log.info("replays after four back-to-back same-set misses: %d", replays)

    await env.reg_write(REG_COUNTER_CLEAR, 1)
    seen = await env.reg_read(REG_PIPE_REPLAYS)
    if seen:
        env.fail(f"PIPE_REPLAYS reads {seen} after COUNTER_CLEAR")
    crl_cov.sample_review("replays counted")
    await read_back(env, lines + newcomers)
    env.finish()
