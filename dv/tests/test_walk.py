# Bounded maintenance walk: visit count and completion time under WBB and fill contention

import logging
import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge, Timer
from cocotbext.axi.axi_channels import AxiBTransaction

from crl_env import (FULL_STRB, LINE_BYTES, OKAY, PERIOD_NS, SLVERR, WBB_ENTRIES, first_difference,
                     random_line_data, user_bits)
from crl_maint_model import (OP_CLEAN, OP_FLUSH, OP_INVALIDATE, REG_MAINT_CMD, REG_MAINT_STATUS,
                             SCOPE_PARTITION, SCOPE_SLICE, STATUS_BUSY, STATUS_DONE, STATUS_REFUSED, Command,
                             command_value)
from crl_serial import check_counters, serial_op
from test_maint import (OP_NAMES, PART_CONFIG, PART_STRIDE, SCOPE_NAMES, Placed, expect_reg, fill_serial,
                        fresh_lines, maint_env, read_all, read_all_racing, reg_read, reg_write, spread, spread_sets,
                        start_command, wait_done)
from test_ready import TABLE_SHARE, TRACKER_ENTRIES, ReadyWatch

log = logging.getLogger("cocotb.walk")
log.setLevel(logging.INFO)

REG_MAINT_VISITS = 0x10C
REG_ERROR_STATUS = 0x020
WAYS = 16
WBB_PART_LIMIT = 12
WALK_WBB_LIMIT = 4

# No walk rate is specified. We allow 8 cycles for each op the walk may send, which is the
# 16 cycles a set of the maintenance tests for a set without lines in scope.
OP_CYCLES = 8
FILL_SLACK = 16
DRAIN_SLACK = 32
DONE_SLACK = 400


def visit_bound(recorded, scope=SCOPE_PARTITION):
    """Largest MAINT_VISITS for one command.

    recorded holds, for every set the command walks, the number of ways R recorded at its first
    visit. A set takes at most 1 + 2R decided ops, or 2 + 3R in a whole-slice command, and each
    may be preceded by one that is not decided.
    """
    if scope == SCOPE_SLICE:
        return sum(2 * (2 + 3 * ways) for ways in recorded)
    return sum(2 * (1 + 2 * ways) for ways in recorded)


def cycle_budget(recorded, fill_wait, drain_wait, write_backs, scope=SCOPE_PARTITION):
    """Cycles from the start to DONE: every op, a fill wait per recorded way, and one drain per write-back.

    The last drain is the one that completion waits for.
    """
    return (OP_CYCLES * visit_bound(recorded, scope) + sum(recorded) * fill_wait
            + (write_backs + 1) * drain_wait + DONE_SLACK)


async def start(dut, latency=30):
    env = maint_env(dut, latency=latency)
    # Ready faults are collected and reported at the end, so the walk checks still run.
    ReadyWatch(env, hard=False)
    await env.start()
    return env


def recorded_ways(env, scope, part=0, busy_sets=(), awaited=()):
    """Ways per set that hold or await a line in scope, taken from the model before the start.

    Every way of a busy set counts, because its lines race the walk, and awaited lines are fills
    in flight that the model has already decided.
    """
    recorded = [0] * env.build.sets
    lines = env.model.maint.lines_in_scope(Command(OP_FLUSH, scope, part=part))
    for line in lines + list(awaited):
        recorded[env.build.set_of(line)] += 1
    for set_index in busy_sets:
        recorded[set_index] = WAYS
    return recorded


async def check_walk(env, run, recorded, budget, label, held=0):
    """Wait for DONE within the budget, then hold MAINT_VISITS to its bound."""
    await wait_done(env, run, budget + held)
    elapsed = run.done_cycle - run.access - held
    log.info(f"{run.name}: DONE after {elapsed} cycles, budget {budget}")
    env.record(f"{label} walk cycles", elapsed, budget, elapsed <= budget)
    if elapsed > budget:
        env.fail(f"{run.name}: DONE after {elapsed} cycles, the budget is {budget}")
    bound = visit_bound(recorded, run.scope)
    visits = await reg_read(env, REG_MAINT_VISITS)
    log.info(f"{run.name}: MAINT_VISITS {visits}, bound {bound}")
    env.record(f"{label} MAINT_VISITS", visits, bound, visits <= bound)
    if visits > bound:
        env.fail(f"{run.name}: MAINT_VISITS {visits}, the bound is {bound}")
    if visits == 0:
        env.fail(f"{run.name}: MAINT_VISITS reads zero after a walk")
    return visits


# Downstream write responses released in bursts
class BurstGate:
    """Holds every B until a release, which lets out the oldest `burst` of them every `period` cycles."""

    def __init__(self, env, period, burst):
        self.env = env
        self.period = period
        self.burst = burst
        self.waiting = deque()
        env.mem._write_response = self._write_response
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await ClockCycles(self.env.clock, self.period)
            for _ in range(min(self.burst, len(self.waiting))):
                self.waiting.popleft().set()

    async def _write_response(self, ident, line):
        mem = self.env.mem
        await Timer((mem.write_latency - 0.5) * PERIOD_NS, "ns")
        release = Event()
        self.waiting.append(release)
        await release.wait()
        await FallingEdge(self.env.clock)
        error = line in mem.write_error_lines
        mem.b.send_nowait(AxiBTransaction(bid=ident, bresp=SLVERR if error else OKAY))

    def stop(self):
        self.task.cancel()
        del self.env.mem._write_response
        while self.waiting:
            self.waiting.popleft().set()


class WbbWatch:
    """Counts downstream writes in flight by the partition of their line, every cycle.

    A write is in flight from its AW and W until its B, so it holds its WBB entry at least that
    long. Lines that only maintenance writes back give a lower bound of the walk's entries.
    """

    def __init__(self, env, owner_of, maintenance_lines):
        self.env = env
        self.owner_of = owner_of
        self.maintenance_lines = set(maintenance_lines)
        self.most = {}
        self.most_maintenance = 0
        self.most_total = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        while True:
            await RisingEdge(env.clock)
            counts = {}
            maintenance = 0
            for line in env.mem.writes_in_flight.values():
                part = self.owner_of(line)
                counts[part] = counts.get(part, 0) + 1
                maintenance += line in self.maintenance_lines
            for part, count in counts.items():
                self.most[part] = max(self.most.get(part, 0), count)
                if part is not None and count > WBB_PART_LIMIT:
                    env.fail(f"{count} writes of partition {part} lines in flight, a partition holds at most "
                             f"{WBB_PART_LIMIT} WBB entries")
            self.most_maintenance = max(self.most_maintenance, maintenance)
            self.most_total = max(self.most_total, len(env.mem.writes_in_flight))
            if maintenance > WALK_WBB_LIMIT:
                env.fail(f"{maintenance} maintenance write-backs in flight, the walk holds at most "
                         f"{WALK_WBB_LIMIT} WBB entries")


class Stream:
    """Misses of one partition to new lines of a few sets, so every set fills and then evicts."""

    def __init__(self, env, part, sets, first_tag, outstanding, read_share=0.0):
        self.env = env
        self.part = part
        self.sets = list(sets)
        self.tag = first_tag
        self.outstanding = outstanding
        self.read_share = read_share
        self.rng = random.Random(env.build.seed * 1000 + part)
        self.requests = []
        self.lines = []
        self.stop = False

    def pending(self):
        return sum(not request.done.is_set() for request in self.requests[-4 * self.outstanding:])

    async def run(self):
        env = self.env
        user = user_bits(part=self.part, core=self.part)
        while not self.stop:
            if self.pending() >= self.outstanding:
                await RisingEdge(env.clock)
                continue
            line = env.build.line_of(self.sets[self.tag % len(self.sets)], self.tag)
            env.preload(line, random_line_data(self.rng))
            ident = self.part * 16 + self.tag % 8
            if self.rng.random() < self.read_share:
                request = env.up.read(line, ident=ident, user=user)
            else:
                request = env.up.write(line, random_line_data(self.rng), FULL_STRB, ident=ident, user=user)
            self.requests.append(request)
            self.lines.append(line)
            self.tag += 1
            await RisingEdge(env.clock)

    def accepted(self):
        return sum(request.accept_cycle is not None for request in self.requests)

    def completed(self):
        return sum(request.done.is_set() for request in self.requests)


async def watch_progress(env, stream, window, busy):
    """Fails when the stream has no request accepted, or none answered, in a window while busy()."""
    accepted = stream.accepted()
    completed = stream.completed()
    while True:
        await ClockCycles(env.clock, window)
        if not busy():
            return
        now_accepted = stream.accepted()
        now_completed = stream.completed()
        if now_accepted == accepted or now_completed == completed:
            env.fail(f"partition {stream.part}: {now_accepted - accepted} requests accepted and "
                     f"{now_completed - completed} answered in {window} cycles of the walk")
        accepted = now_accepted
        completed = now_completed


def other_sets(env, taken, count, first):
    found = []
    set_index = first
    while len(found) < count:
        if set_index not in taken:
            found.append(set_index)
        set_index = (set_index + 1) % env.build.sets
    return found


def check_memory(env, run, lines):
    for line in lines:
        expected = env.model.memory.get(line, bytes(LINE_BYTES))
        if env.mem.data(line) != expected:
            env.fail(f"{run.name}: memory of {line:#x} differs from the model, "
                     f"{first_difference(expected, env.mem.data(line))}")


async def stop_streams(env, streams, tasks):
    for stream in streams:
        stream.stop = True
    for task in tasks:
        await task
    await env.drain()
    await env.quiesce(limit=200000)


# MR-4: every freed entry contested
@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_mr4_partition_flush_with_contested_entries(dut):
    env = await start(dut)
    owner = user_bits(part=1, core=1)
    busy_sets = other_sets(env, set(spread_sets(env, 12, first=4)), 4, env.build.sets // 2 + 1)

    # One B at a time, then bursts of four
    for round_index, (period, burst) in enumerate(((64, 1), (200, 4))):
        dirty = []
        for set_index in spread_sets(env, 12, first=4):
            dirty += await fill_serial(env, set_index, 2, owner, 0x3000 + 0x10 * round_index)
        gate = BurstGate(env, period, burst)
        env.sb.use_model = True

        # Partitions 2 and 3 evict their own dirty lines and keep all 16 entries taken
        first_tag = 0x10000 * (round_index + 1)
        streams = [Stream(env, 2, busy_sets[:2], first_tag, 12), Stream(env, 3, busy_sets[2:], first_tag + 0x8000, 12)]
        owners = {set_index: stream.part for stream in streams for set_index in stream.sets}
        watch = WbbWatch(env, lambda line: 1 if line in dirty else owners.get(env.build.set_of(line)), dirty)
        tasks = [cocotb.start_soon(stream.run()) for stream in streams]
        await ClockCycles(env.clock, 24 * period // burst)
        if watch.most_total < WBB_ENTRIES:
            env.fail(f"at most {watch.most_total} writes were in flight, the case needs a full WBB")

        recorded = recorded_ways(env, SCOPE_PARTITION, part=1)
        run = await start_command(env, OP_FLUSH, SCOPE_PARTITION, part=1)
        # The gate lets Bs out oldest first, so a write may wait for every entry ahead of it.
        drain = -(-WBB_ENTRIES // burst) * period + env.mem.write_latency + DRAIN_SLACK
        budget = cycle_budget(recorded, 0, drain, len(dirty))
        await check_walk(env, run, recorded, budget, f"MR-4 burst {burst}")
        await stop_streams(env, streams, tasks)
        gate.stop()
        watch.task.cancel()
        check_memory(env, run, dirty)
        log.info(f"most writes in flight {watch.most}, of them maintenance {watch.most_maintenance}")
        await read_all(env, dirty)
        env.sb.use_model = True
        await read_all_racing(env, streams[0].lines[-32:] + streams[1].lines[-32:])
        await check_counters(env, (1,))
    env.finish()


# WK-1: partition at its WBB limit
@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_wk1_flush_of_partition_at_wbb_limit(dut):
    env = await start(dut)
    env.mem.write_latency = 300
    owner = user_bits(part=1, core=1)
    walked_sets = spread_sets(env, 8, first=3)
    dirty = []
    for set_index in walked_sets:
        dirty += await fill_serial(env, set_index, 3, owner, 0x3100)
    busy_sets = other_sets(env, set(walked_sets), 2, env.build.sets // 3 + 1)

    # Partition 1 evicts its own dirty lines with slow B, so it sits at 12 entries
    env.sb.use_model = True
    stream = Stream(env, 1, busy_sets, 0x30000, 16)
    watch = WbbWatch(env, lambda line: 1 if line in dirty or env.build.set_of(line) in busy_sets else None, dirty)
    task = cocotb.start_soon(stream.run())
    await ClockCycles(env.clock, 3 * env.mem.write_latency)
    if watch.most.get(1, 0) < WBB_PART_LIMIT:
        env.fail(f"partition 1 reached only {watch.most.get(1, 0)} writes in flight, the case needs "
                 f"{WBB_PART_LIMIT}")

    recorded = recorded_ways(env, SCOPE_PARTITION, part=1, busy_sets=busy_sets)
    run = await start_command(env, OP_FLUSH, SCOPE_PARTITION, part=1)
    write_backs = len(dirty) + WAYS * len(busy_sets)
    budget = cycle_budget(recorded, 0, env.mem.write_latency + DRAIN_SLACK, write_backs)
    await check_walk(env, run, recorded, budget, "WK-1")
    await stop_streams(env, [stream], [task])
    check_memory(env, run, dirty)
    log.info(f"most writes in flight {watch.most}, of them maintenance {watch.most_maintenance}")
    env.mem.write_latency = 6
    await read_all(env, dirty)
    env.sb.use_model = True
    await read_all_racing(env, stream.lines[-40:])
    env.finish()


# WK-2: slice flush beside another partition's misses
@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_wk2_slice_flush_beside_dirty_misses(dut):
    env = await start(dut)
    env.mem.write_latency = 200
    rng = random.Random(env.build.seed * 83)
    placed = Placed(env)
    walked_sets = spread_sets(env, 48, first=1)
    spread(env, placed, [1], walked_sets, 6, rng, kinds=("write", "partial"))
    await placed.install()
    dirty = sorted(placed.owner)
    busy_sets = other_sets(env, set(walked_sets), 4, env.build.sets // 2 + 3)

    # Partition 2 reads and writes new lines throughout. Only the walk writes partition 1's lines
    # back, so their writes in flight count entries that the walk holds. The walk's write-backs of
    # partition 2's lines look like evictions at the ports, so the four-entry check leaves them out.
    stream = Stream(env, 2, busy_sets, 0x40000, 12, read_share=0.5)
    watch = WbbWatch(env, lambda line: 1 if line in placed.owner else 2, dirty)
    task = cocotb.start_soon(stream.run())
    await ClockCycles(env.clock, 3 * env.mem.write_latency)

    recorded = recorded_ways(env, SCOPE_SLICE, busy_sets=busy_sets)
    run = await start_command(env, OP_FLUSH, SCOPE_SLICE)
    running = {"now": True}
    progress = cocotb.start_soon(watch_progress(env, stream, 2 * env.mem.write_latency + 400,
                                                lambda: running["now"]))
    write_backs = len(dirty) + WAYS * len(busy_sets)
    budget = cycle_budget(recorded, env.mem.latency + FILL_SLACK, env.mem.write_latency + DRAIN_SLACK, write_backs,
                          SCOPE_SLICE)
    await check_walk(env, run, recorded, budget, "WK-2")
    running["now"] = False
    progress.cancel()
    await stop_streams(env, [stream], [task])
    check_memory(env, run, dirty)
    if watch.most_maintenance < 2:
        env.fail(f"at most {watch.most_maintenance} maintenance write-backs were in flight, the case needs more")
    log.info(f"most writes in flight {watch.most}, of them maintenance {watch.most_maintenance}")
    env.mem.write_latency = 6
    await read_all(env, dirty)
    env.sb.use_model = True
    await read_all_racing(env, stream.lines[-48:])
    env.finish()


# WK-3: a recorded way whose fill fails, then taken by a write
async def wk3_case(env, op):
    owner = user_bits(part=1, core=1)
    set_index = 9
    way = 5
    dirty = await fill_serial(env, set_index, way, owner, 0x3200)
    elsewhere = []
    for other in spread_sets(env, 4, first=40):
        elsewhere += await fill_serial(env, other, 2, owner, 0x3300)

    # Error fill pending in way 5 when the command starts
    failing = fresh_lines(env, set_index, 1, 0x3400)[0]
    env.mem.read_error_lines.add(failing)
    env.model.fill_error(failing)
    outcome = env.model.serial_read(failing, owner)
    if outcome.way != way or outcome.resp != "SLVERR":
        env.fail(f"model: the read of {failing:#x} takes way {outcome.way} with {outcome.resp}, the case needs "
                 f"way {way} and SLVERR")
    env.sb.use_model = False
    env.mem.hold(failing)
    read = env.up.read(failing, ident=1, user=owner)
    read.expect_resp = SLVERR
    read.expect_data = bytes(LINE_BYTES)
    await env.wait_memory_read(failing)
    await reg_write(env, PART_CONFIG + PART_STRIDE * 1, 1 << way)

    recorded = recorded_ways(env, SCOPE_PARTITION, part=1, awaited=[failing])
    run = await start_command(env, op, SCOPE_PARTITION, part=1)
    held_from = env.cycle
    await ClockCycles(env.clock, OP_CYCLES * visit_bound([0] * (set_index + 1)) + 200)
    status = await reg_read(env, REG_MAINT_STATUS)
    if not status & STATUS_BUSY:
        env.fail(f"{run.name}: MAINT_STATUS {status:#x} while a fill in scope is held, BUSY expected")

    # A write that may only take way 5, accepted after the visit, then the failing fill
    newcomer = fresh_lines(env, set_index, 1, 0x3500)[0]
    data = random_line_data(env.rng)
    outcome = env.model.serial_write(newcomer, data, FULL_STRB, owner)
    if outcome.way != way:
        env.fail(f"model: the write of {newcomer:#x} takes way {outcome.way}, the case needs way {way}")
    write = env.up.write(newcomer, data, FULL_STRB, ident=2, user=owner)
    await ClockCycles(env.clock, 40)
    held = env.cycle - held_from
    env.mem.release(failing)
    await env.wait_request(read)
    await env.wait_request(write)

    write_backs = len(dirty + elsewhere) if op == OP_FLUSH else 0
    budget = cycle_budget(recorded, env.mem.latency + FILL_SLACK, env.mem.write_latency + DRAIN_SLACK, write_backs)
    visits = await check_walk(env, run, recorded, budget, f"WK-3 {run.name}", held)

    # A refused start leaves the count alone.
    await reg_write(env, REG_MAINT_CMD, command_value(op, 3))
    await expect_reg(env, REG_MAINT_STATUS, "after a refused start: ")
    seen = await reg_read(env, REG_MAINT_VISITS)
    if seen != visits:
        env.fail(f"MAINT_VISITS went from {visits} to {seen} on a refused start")
    await reg_write(env, REG_MAINT_STATUS, STATUS_REFUSED)
    await env.quiesce()
    env.sb.use_model = True
    check_memory(env, run, dirty + elsewhere + [failing, newcomer])

    # The write arrived after the visit, so the command leaves it in the cache, dirty.
    await reg_write(env, PART_CONFIG + PART_STRIDE * 1, 0xFFFF)
    await serial_op(env, "read", newcomer, user=owner)
    await read_all(env, dirty + elsewhere)
    await expect_reg(env, REG_ERROR_STATUS, f"after the {run.name}: ")
    await check_counters(env, (1,))


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_wk3_partition_flush_with_error_fill(dut):
    env = await start(dut)
    await wk3_case(env, OP_FLUSH)
    env.finish()


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_wk3_partition_invalidate_with_error_fill(dut):
    env = await start(dut)
    await wk3_case(env, OP_INVALIDATE)
    env.finish()


def check_memory_image(env, label, lines):
    """After a flush of a quiet slice, memory holds the latest data written to every line."""
    for line in lines:
        expected = env.model.image(line)
        if env.mem.data(line) != expected:
            env.fail(f"{label}: memory of {line:#x} differs from the model, "
                     f"{first_difference(expected, env.mem.data(line))}")


async def final_flush(env, label, lines):
    await env.drain()
    await env.quiesce(limit=200000)
    run = await start_command(env, OP_FLUSH, SCOPE_SLICE)
    await wait_done(env, run, OP_CYCLES * visit_bound([WAYS] * env.build.sets, SCOPE_SLICE))
    await env.quiesce()
    check_memory_image(env, f"{label}, after a flush of the slice", lines)


class CapWatch:
    """Cycles in which a partition has 12 writes in flight, and cycles with AW held by the slice."""

    def __init__(self, env, owned):
        self.env = env
        self.owned = owned
        self.cycles = 0
        self.at_cap = 0
        self.aw_held = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        dut = env.dut
        while True:
            await RisingEdge(env.clock)
            self.cycles += 1
            count = sum(1 for line in env.mem.writes_in_flight.values() if self.owned(line))
            self.at_cap += count >= WBB_PART_LIMIT
            self.aw_held += dut.s_axi_awvalid.value == 1 and dut.s_axi_awready.value == 0


class SpreadResponses:
    """Gives every downstream write its own B delay, drawn from shortest to longest."""

    def __init__(self, env, shortest, longest):
        self.env = env
        self.shortest = shortest
        self.longest = longest
        self.rng = random.Random(env.build.seed * 97)
        env.mem._write_response = self._write_response

    async def _write_response(self, ident, line):
        mem = self.env.mem
        await Timer((self.rng.randint(self.shortest, self.longest) - 0.5) * PERIOD_NS, "ns")
        error = line in mem.write_error_lines
        mem.b.send_nowait(AxiBTransaction(bid=ident, bresp=SLVERR if error else OKAY))

    def stop(self):
        del self.env.mem._write_response


# WK-1: the partition's own waiting evictions against its flush
@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def test_wk1_partition_flush_beside_waiting_evictions(dut):
    """A flush of partition 1 while partition 1 holds 12 WBB entries and has a dirty eviction waiting
    for every entry it frees.

    Partition 1 owns 12 dirty lines in each of eight quiet sets and fills two stream sets with
    dirty lines. A stream of its full-line write misses (one in four a read miss) then runs into
    the stream sets against B responses delayed by 200 to 400 cycles, keeping its table share full
    of requests that wait for a WBB entry, and runs until the flush reports DONE. DONE must come
    within the cycle budget, which allows one B delay for each write-back and for the writes
    accepted before the start, and MAINT_VISITS must stay within the bound of the interface
    specification. At DONE memory holds the quiet lines' data. Every request is answered with the
    model's data, the walk never has more than four write-backs of quiet lines in flight, no
    partition exceeds 12 writes in flight, and after a flush of the quiet slice memory holds the
    model's data for every line.
    """
    env = await start(dut)
    owner = user_bits(part=1, core=1)
    quiet_sets = spread_sets(env, 8, first=5)
    stream_sets = other_sets(env, set(quiet_sets), 2, env.build.sets // 2 + 7)
    for set_index in stream_sets:
        await fill_serial(env, set_index, WAYS, owner, 0x3700)
    placed = Placed(env)
    spread(env, placed, [1], quiet_sets, 12, random.Random(env.build.seed * 101), kinds=("write",))
    await placed.install()
    dirty = [line for line, _, _ in placed.lines]
    longest = 400
    responses = SpreadResponses(env, longest // 2, longest)

    # Partition 1 at its cap, with its table share waiting for entries
    stream = Stream(env, 1, stream_sets, 0x50000, 8, read_share=0.25)
    owned_sets = {env.build.set_of(line) for line in dirty} | set(stream_sets)

    def owned(line):
        return line is not None and env.build.set_of(line) in owned_sets

    watch = WbbWatch(env, lambda line: 1 if owned(line) else None, dirty)
    task = cocotb.start_soon(stream.run())
    for _ in range(4 * longest):
        await RisingEdge(env.clock)
        if sum(1 for line in env.mem.writes_in_flight.values() if owned(line)) >= WBB_PART_LIMIT:
            break
    else:
        env.fail(f"partition 1 reached only {watch.most.get(1, 0)} writes in flight, the case needs "
                 f"{WBB_PART_LIMIT}")
    await ClockCycles(env.clock, longest)

    # Every write accepted before the start waits for an entry of the partition, oldest first.
    recorded = recorded_ways(env, SCOPE_PARTITION, part=1, busy_sets=stream_sets)
    drain = longest + DRAIN_SLACK
    ahead = -(-(TABLE_SHARE + 1) // WBB_PART_LIMIT)
    budget = cycle_budget(recorded, 0, drain, len(dirty) + WAYS * len(stream_sets)) + ahead * drain
    cap = CapWatch(env, owned)
    run = await start_command(env, OP_FLUSH, SCOPE_PARTITION, part=1)
    await check_walk(env, run, recorded, budget, "WK-1 waiting evictions")
    cap.task.cancel()
    check_memory(env, run, dirty)
    env.record("WK-1 waiting evictions, walk cycles with partition 1 at 12 writes in flight",
               round(cap.at_cap / cap.cycles, 3))
    env.record("WK-1 waiting evictions, walk cycles with AW held", round(cap.aw_held / cap.cycles, 3))
    log.info(f"walk {cap.cycles} cycles, {cap.at_cap} at the cap, {cap.aw_held} with AW held; stream sent "
             f"{len(stream.requests)}, most writes in flight {watch.most}")

    await stop_streams(env, [stream], [task])
    watch.task.cancel()
    responses.stop()
    await final_flush(env, "WK-1 waiting evictions", dirty + stream.lines)
    await read_all_racing(env, dirty + stream.lines[-48:])
    env.finish()


# Walk with the upstream R channel stalled
STALL_CYCLES = 6000


async def r_stall_case(env, op, scope):
    rng = random.Random(env.build.seed * 89 + op * 4 + scope)
    label = f"R stalled, {OP_NAMES[op]} of {SCOPE_NAMES[scope]}"
    owner = user_bits(part=1, core=1)
    quiet_sets = spread_sets(env, 6, first=11)
    dirty = []
    for set_index in quiet_sets:
        dirty += await fill_serial(env, set_index, 3, owner, 0x3800)
    placed = Placed(env)
    hit_sets = other_sets(env, set(quiet_sets), 8, env.build.sets // 4 + 1)
    spread(env, placed, [2, 3], hit_sets, 6, rng, kinds=("read", "write", "partial"))
    await placed.install()
    hit_lines = [line for line, _, _ in placed.lines]
    miss_sets = other_sets(env, set(quiet_sets) | set(hit_sets), 2, 3 * env.build.sets // 4 + 5)
    misses = []
    for index, set_index in enumerate(miss_sets):
        lines = fresh_lines(env, set_index, 8, 0x3900 + 0x10 * index)
        misses += [(1, line) for line in lines[:4]] + [(2, line) for line in lines[4:]]

    # RREADY low, then misses of partitions 1 and 2 and more hits than the read trackers hold. The
    # memory reads of partition 1's misses are held until a third of the stall after the start.
    watchdog_limit = env.watchdog_limit
    env.watchdog_limit = STALL_CYCLES + watchdog_limit
    env.up.r.pause = True
    held_lines = [line for part, line in misses if part == 1]
    for line in held_lines:
        env.mem.hold(line)
    reads = []
    for index, (part, line) in enumerate(misses):
        reads.append(env.up.read(line, ident=index % 16, user=user_bits(part=part, core=part)))
    for index in range(TRACKER_ENTRIES + 32):
        part = 2 + index % 3
        reads.append(env.up.read(rng.choice(hit_lines), ident=index % 16, user=user_bits(part=part, core=part)))
    await ClockCycles(env.clock, 400)
    if env.dut.s_axi_arready.value == 1 and env.up.sent_reads:
        env.fail(f"{label}: ARREADY high with {len(env.up.sent_reads)} reads still to send, the read trackers "
                 f"should all be in use")

    recorded = recorded_ways(env, scope, part=1, busy_sets=miss_sets)
    write_backs = len(env.model.maint.lines_in_scope(Command(op, scope, part=1))) + WAYS * len(miss_sets)
    answered = sum(read.done.is_set() for read in reads)
    run = await start_command(env, op, scope, part=1)
    done_in_stall = None
    while env.cycle < run.access + STALL_CYCLES:
        if env.mem.holds and env.cycle >= run.access + STALL_CYCLES // 3:
            for line in held_lines:
                env.mem.release(line)
        status = await reg_read(env, REG_MAINT_STATUS)
        if status & STATUS_DONE and env.mem.holds:
            env.fail(f"{label}: DONE while the fills of recorded ways wait for memory")
        if status & STATUS_DONE and done_in_stall is None:
            done_in_stall = env.cycle - run.access
            log.info(f"{run.name}: DONE {done_in_stall} cycles after the start, with RREADY low")
    if sum(read.done.is_set() for read in reads) != answered:
        env.fail(f"{label}: reads answered while RREADY was low")
    env.up.r.pause = False
    held = env.cycle - run.access
    env.record(f"{label}, DONE before the release", "no" if done_in_stall is None else "yes")

    # From the release every recorded fill may wait for the R beats queued ahead of its targets.
    budget = cycle_budget(recorded, env.mem.latency + FILL_SLACK + TRACKER_ENTRIES,
                          env.mem.write_latency + DRAIN_SLACK, write_backs, scope)
    await check_walk(env, run, recorded, budget, label, held)
    check_memory(env, run, dirty + (hit_lines if scope == SCOPE_SLICE else []))
    await env.drain()
    for read in reads:
        if read.resp != OKAY:
            env.fail(f"{label}: {read.describe()} answered {read.resp}")
    await final_flush(env, label, dirty + hit_lines + [line for _, line in misses])
    await read_all_racing(env, dirty + hit_lines + [line for _, line in misses])
    env.watchdog_limit = watchdog_limit


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def test_partition_flush_with_r_stalled(dut):
    """A flush of partition 1 started while upstream RREADY is held low for 6,000 cycles.

    Before the start, partition 1 owns dirty lines in six sets, partitions 2 and 3 own lines in
    eight more, and RREADY goes low with read misses of partitions 1 and 2 and more read hits than
    the read trackers hold sent behind them. Memory holds the reads of partition 1's misses until
    2,000 cycles after the start. No read is answered while RREADY is low, and DONE must not come
    while those fills wait for memory. DONE may come later in the stall, and must come within the
    cycle budget counted from the release, with MAINT_VISITS within its bound. Memory holds the
    flushed lines' data at DONE, every read returns the model's data in order per ID, and after a
    flush of the quiet slice memory holds the model's data for every line.
    """
    env = await start(dut)
    await r_stall_case(env, OP_FLUSH, SCOPE_PARTITION)
    env.finish()


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def test_slice_clean_with_r_stalled(dut):
    """The same stall around a clean of the whole slice, whose write-backs include the lines of
    partitions 2 and 3.
    """
    env = await start(dut)
    await r_stall_case(env, OP_CLEAN, SCOPE_SLICE)
    env.finish()
