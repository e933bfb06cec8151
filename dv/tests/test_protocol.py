# Directed cases from the protocol models, checked through the data view

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import crl_cov
from crl_env import FULL_STRB, OKAY, Env, random_line_data, user_bits
from test_review import (
    PARTIAL,
    Sets,
    Signatures,
    distance,
    fill_set,
    place,
    read_back,
    settle,
    shadow_of,
    wait_accepted,
)

PART_CONFIG = 0x200
PART_STRIDE = 0x20
NOALLOC_PART = 9
SINGLE_WAY_PART = 5
SINGLE_WAY = 6

# Long enough that the read of the overtaken line is answered before the write-back's B
SLOW_B = 200


async def set_way_mask(env, part, mask):
    offset = PART_CONFIG + PART_STRIDE * part
    await env.reg_write(offset, mask)
    env.model.write_reg(offset, mask)
    seen = await env.reg_read(offset)
    if seen != env.model.read_reg(offset):
        env.fail(f"partition {part} WAY_MASK reads {seen:#x} after writing {mask:#x}")


async def wait_memory_write(env, line, since, limit=500):
    for _ in range(limit):
        if any(entry[1] == line for entry in env.mem.write_log[since:]):
            return
        await RisingEdge(env.clock)
    env.fail(f"no memory write of {line:#x} within {limit} cycles")


def writes_of(env, line, since):
    return [(data, strb) for _, written, data, strb in env.mem.write_log[since:] if written == line]


def fill_cycle(env, line, since):
    return next(cycle for cycle, filled, _, _ in env.mem.fill_log[since:] if filled == line)


async def churn(env, set_index, first_tag, count, line=None, reuse=False):
    """Read new lines of the set one at a time, stopping early once line is written back.

    With reuse each newcomer is read twice. A newcomer the predictor inserts at RRPV 3 and never
    reuses is the next victim, so without the second read a line at RRPV 0 never ages out.
    """
    writes = len(env.mem.write_log)
    for tag in range(first_tag, first_tag + count):
        newcomer = env.build.line_of(set_index, tag)
        env.preload(newcomer, random_line_data(env.rng))
        env.up.read(newcomer)
        await settle(env)
        if reuse:
            env.up.read(newcomer)
            await settle(env)
        if line is not None and writes_of(env, line, writes):
            return True
    return False


async def evict(env, set_index, line, first_tag, limit=64, reuse=False):
    if not await churn(env, set_index, first_tag, limit, line, reuse):
        env.fail(f"{line:#x} not written back after {limit} misses to its set")


def check_write_backs(env, what, line, since, expected):
    seen = writes_of(env, line, since)
    if [data for data, _ in seen] != expected or any(strb != FULL_STRB for _, strb in seen):
        env.fail(f"{what}: {len(seen)} memory writes of {line:#x}, expected {len(expected)} full lines "
                 f"with the model's bytes in order")
    if env.mem.data(line) != env.model.image(line):
        env.fail(f"{what}: memory holds stale data for {line:#x}")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_pm1_read_after_sent_overtake(dut):
    env = Env(dut)
    await env.start()
    build = env.build
    sets = Sets(env, start=64)
    await set_way_mask(env, NOALLOC_PART, 0)

    signatures = Signatures()

    for form in ("victim", "noalloc"):
        for gap in (1, 2, 3, 8):
            set_index = sets.take()
            if form == "victim":
                user = signatures.take()
                lines = await fill_set(env, set_index, user=user)
                line = lines[0]
                newcomer = build.line_of(set_index, 0x100)
                env.preload(newcomer, random_line_data(env.rng))
                if shadow_of(env, lines, user).serial_read(newcomer, user).victim != line:
                    env.fail(f"PM-1: the model does not evict {line:#x} for {newcomer:#x}")
            else:
                line = build.line_of(set_index, 0x100)
                env.preload(line, random_line_data(env.rng))

            # Old copy of the line sent to memory, its B held back
            env.mem.write_latency = SLOW_B
            writes = len(env.mem.write_log)
            if form == "victim":
                env.up.read(newcomer, ident=1, user=user)
            else:
                env.up.write(line, random_line_data(env.rng), FULL_STRB, ident=1,
                             user=user_bits(part=NOALLOC_PART))
            await wait_memory_write(env, line, writes)
            old = env.model.image(line)

            # Overtake, then read while the entry is still sent
            new_data = random_line_data(env.rng)
            overtake, read = await place(env, [
                (0, lambda: env.up.write(line, new_data, FULL_STRB, ident=2)),
                (gap, lambda: env.up.read(line, ident=3)),
            ])
            await env.wait_request(read, limit=SLOW_B * 2)
            distance(env, overtake, read, gap, f"PM-1 {form} read after the overtake")
            if line not in env.mem.writes_in_flight.values():
                env.fail(f"PM-1 {form}: the read of {line:#x} finished after the write-back's B, "
                         "so the sent entry was never overtaken")
            crl_cov.sample_protocol(f"PM-1 {form}")

            # After the B the line must still hit with the new data.
            await settle(env)
            env.mem.write_latency = 6
            reads = len(env.mem.read_log)
            await read_back(env, [line])
            if any(fetched == line for _, fetched, _ in env.mem.read_log[reads:]):
                env.fail(f"PM-1 {form}: {line:#x} left the cache after the overtake")

            await evict(env, set_index, line, 0x200, reuse=True)
            check_write_backs(env, f"PM-1 {form}", line, writes, [old, env.model.image(line)])
    env.finish()


class BeatWatch:
    """Logs each cycle in which memory presents an R beat, and whether it was taken."""

    def __init__(self, env):
        self.env = env
        self.log = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        cycle = 0
        while True:
            await RisingEdge(self.env.clock)
            cycle += 1
            if dut.m_axi_rvalid.value == 1:
                self.log.append((cycle, int(dut.m_axi_rid.value), dut.m_axi_rready.value == 1))

    def stop(self):
        self.task.cancel()

    def taken(self, ident):
        return next(cycle for cycle, rid, taken in self.log if rid == ident and taken)


def ident_of(env, line):
    return next(ident for ident, held in env.mem.reads_in_flight.items() if held == line)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_pm2_beats_for_last_fill_slot(dut):
    env = Env(dut)
    await env.start()
    build = env.build
    sets = Sets(env, start=128)

    # Dirty lines in two sets of bank 0 for the partial-write hits
    targets = []
    for _ in range(2):
        targets += await fill_set(env, sets.take(bank=0), first_tag=0x300)

    reached = []
    tag = 0x380
    for stream in (False, True):
        for count in (3, 4, 5, 6):
            # Fills of count misses in bank 0 and two in bank 1, all held in memory
            slow = [build.line_of(sets.take(bank=0), tag + index) for index in range(count)]
            fast = [build.line_of(sets.take(bank=1), tag + count + index) for index in range(2)]
            tag += count + 2
            for line in slow + fast:
                env.preload(line, random_line_data(env.rng))
                env.mem.hold(line)
            misses = [env.up.read(line, ident=1 + index % 8) for index, line in enumerate(slow + fast)]
            for line in slow + fast:
                await env.wait_memory_read(line)
            first, second = (ident_of(env, line) for line in fast)

            # Read-modify-writes in bank 0 hold up the fill writes there.
            watch = BeatWatch(env)
            if stream:
                hits = [env.up.write(line, random_line_data(env.rng), PARTIAL, ident=7)
                        for line in targets + targets]
                await wait_accepted(env, hits[:8])

            # Bank 0 beats first, then the two bank 1 beats back to back
            await FallingEdge(env.clock)
            for line in slow:
                env.mem.release(line)
            await FallingEdge(env.clock)
            for line in fast:
                env.mem.release(line)
            for request in misses:
                await env.wait_request(request, limit=1000)
            await settle(env)
            watch.stop()

            # The case is set up when the second beat comes right after the first is taken
            # and is refused there, because the first took the last free slot.
            beats = [(cycle, taken) for cycle, rid, taken in watch.log if rid == second]
            if beats[0][0] == watch.taken(first) + 1 and not beats[0][1]:
                reached.append((stream, count))
                crl_cov.sample_protocol("PM-2 second beat held")
            if len(env.mem.fill_log) != len(env.mem.read_log):
                env.fail(f"PM-2: {len(env.mem.read_log)} memory reads but {len(env.mem.fill_log)} fill beats")
            await read_back(env, slow + fast)
    await read_back(env, targets)
    env.record("PM-2 trials with the second beat refused", len(reached), ">= 1", bool(reached))
    if not reached:
        env.fail("PM-2: the second of two back-to-back fill beats was never refused, so the fill slots "
                 "never ran out")
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_pm3_replay_when_last_fill_frees(dut):
    env = Env(dut)
    await env.start()
    build = env.build
    sets = Sets(env, start=256)
    mask = 1 << SINGLE_WAY
    user = user_bits(part=SINGLE_WAY_PART)
    await set_way_mask(env, SINGLE_WAY_PART, mask)

    reached = set()
    tag = 0x400
    for after in range(-3, 21):
        set_index = sets.take()
        first = build.line_of(set_index, tag)
        second = build.line_of(set_index, tag + 1)
        tag += 2
        for line in (first, second):
            env.preload(line, random_line_data(env.rng))
        shadow = build.make_model()
        shadow.write_reg(PART_CONFIG + PART_STRIDE * SINGLE_WAY_PART, mask)
        shadow.serial_read(first, user)
        if shadow.serial_read(second, user).victim != first:
            env.fail(f"PM-3: the model does not evict {first:#x} for {second:#x} with one way")

        env.mem.hold(first)
        miss = env.up.read(first, ident=1, user=user)
        await env.wait_memory_read(first)
        await ClockCycles(env.clock, 4)
        fills = len(env.mem.fill_log)
        if after < 0:
            follower = env.up.read(second, ident=2, user=user)
            await ClockCycles(env.clock, -after)
            env.mem.release(first)
        else:
            env.mem.release(first)
            await ClockCycles(env.clock, after)
            follower = env.up.read(second, ident=2, user=user)

        await env.wait_request(follower, limit=500)
        await env.wait_request(miss, limit=500)
        await settle(env)
        seen = follower.accept_cycle - fill_cycle(env, first, fills)
        if 0 <= seen <= 20:
            reached.add(seen)
            crl_cov.sample_pm3(seen)

        # The one way now holds the second line, so the first must come from memory again.
        reads = len(env.mem.read_log)
        await read_back(env, [first])
        if not any(line == first for _, line, _ in env.mem.read_log[reads:]):
            env.fail(f"PM-3: {first:#x} still cached after {second:#x} missed in its only way")
    missing = sorted(set(range(21)) - reached)
    env.record("PM-3 distances after the fill beat reached", len(reached), "21", not missing)
    if missing:
        env.fail(f"PM-3: distances after the fill beat never reached: {missing}")
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_write_merged_into_prefetch(dut):
    env = Env(dut)
    await env.start()
    build = env.build
    sets = Sets(env, start=384)

    for strb in (PARTIAL, 0x1, FULL_STRB):
        set_index = sets.take()
        line = build.line_of(set_index, 0x500)
        env.preload(line, random_line_data(env.rng))
        reads = len(env.mem.read_log)
        writes = len(env.mem.write_log)

        env.mem.hold(line)
        prefetch = env.up.read(line, ident=4, user=user_bits(prefetch=True, core=2))
        await env.wait_memory_read(line)
        await env.wait_request(prefetch)
        if prefetch.resp != OKAY:
            env.fail("prefetch R beat not OKAY")
        write = env.up.write(line, random_line_data(env.rng), strb, ident=5)
        await env.wait_request(write)
        await ClockCycles(env.clock, 10)
        fills = len(env.mem.fill_log)
        env.mem.release(line)
        await settle(env)
        if write.accept_cycle >= fill_cycle(env, line, fills):
            env.fail(f"write to {line:#x} accepted after the prefetch's fill beat")
        fetched = [entry for entry in env.mem.read_log[reads:] if entry[1] == line]
        if len(fetched) != 1:
            env.fail(f"write merged into the prefetch of {line:#x}: {len(fetched)} memory reads")
        expected = env.model.image(line)
        crl_cov.sample_protocol("write merged into prefetch")

        # The merged bytes leave exactly once, and the refetched line is clean.
        await evict(env, set_index, line, 0x600)
        await read_back(env, [line])
        await churn(env, set_index, 0x680, 20)
        check_write_backs(env, f"write {strb:#x} merged into a prefetch", line, writes, [expected])
    env.finish()
