# Registered upstream readies, the skid registers behind them, reset at the port and maintenance
# around a parked write

import logging

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.axi.axi_channels import AxiAWTransaction, AxiWTransaction

from crl_env import FULL_STRB, LINE_BYTES, OKAY, Env, Request, first_difference, random_line_data, to_int, user_bits
from crl_maint_model import (OP_CLEAN, OP_FLUSH, REG_MAINT_CMD, REG_MAINT_STATUS, REG_MAINT_TARGET, SCOPE_LINE,
                             SCOPE_PARTITION, SCOPE_SLICE, STATUS_BUSY, STATUS_DONE, command_value, target_value)
from crl_serial import serial_op
from test_maint import (PART_CONFIG, PART_STRIDE, PARTIAL, ApbPort, Run, maint_env, reg_read, reg_write,
                        start_command, wait_done, walk_limit)
from test_reset import drive_address

log = logging.getLogger("cocotb.ready")
log.setLevel(logging.INFO)

READIES = ("s_axi_arready", "s_axi_awready", "s_axi_wready")
VALIDS = ("s_axi_arvalid", "s_axi_awvalid", "s_axi_wvalid")

# Shares of one partition while no other partition holds anything
PARTS = 16
TRACKER_ENTRIES = 128
TRACKER_GUARANTEE = 4
TABLE_ENTRIES = 32
TRACKER_SHARE = TRACKER_ENTRIES - TRACKER_GUARANTEE * (PARTS - 1)
TABLE_SHARE = TABLE_ENTRIES - (PARTS - 1)
REG_STASH_PART = 0x010


class ReadyWatch:
    """Fails when an upstream ready is high at an edge where reset is low or the init walk runs."""

    def __init__(self, env, hard=True):
        self.env = env
        self.report = env.fail if hard else env.soft_fail
        self.since_release = None
        self.edges_in_reset = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        dut = env.dut
        readies = [getattr(dut, name) for name in READIES]

        # A test starts the clock and lowers reset in one time step, so its first edge is skipped.
        await RisingEdge(env.clock)
        while True:
            await RisingEdge(env.clock)
            high = [name for name, handle in zip(READIES, readies) if handle.value == 1]
            if env.reset_signal.value != 1:
                self.since_release = None
                self.edges_in_reset += 1
                if high:
                    self.report(f"{', '.join(high)} high at an edge with reset low")
                continue
            self.since_release = 0 if self.since_release is None else self.since_release + 1
            if high and self.since_release < env.build.init_walk:
                self.report(f"{', '.join(high)} high {self.since_release} cycles after reset, "
                         f"inside the {env.build.init_walk}-cycle init walk")


async def start(dut, latency=20):
    env = Env(dut, latency=latency)
    watch = ReadyWatch(env)
    await env.start()
    return env, watch


async def wait_until(env, condition, limit, what):
    for _ in range(limit):
        if condition():
            return
        await RisingEdge(env.clock)
    env.fail(f"{what} not seen within {limit} cycles")


async def wait_parked(env, channel, requests, quiet=100, limit=20000):
    """Wait until the channel has taken no request for `quiet` cycles, with one still valid.

    Returns the number of requests accepted by then.
    """
    valid = getattr(env.dut, f"s_axi_{channel}valid")
    ready = getattr(env.dut, f"s_axi_{channel}ready")
    last = -1
    still = 0
    start_cycle = env.cycle
    while still < quiet:
        await RisingEdge(env.clock)
        accepted = sum(request.accept_cycle is not None for request in requests)
        still = still + 1 if accepted == last else 0
        last = accepted
        if accepted == len(requests):
            env.fail(f"every one of {len(requests)} requests on {channel.upper()} was accepted, none parked")
        if env.cycle - start_cycle > limit:
            env.fail(f"{channel.upper()} kept accepting for {limit} cycles")
    await FallingEdge(env.clock)
    if valid.value != 1 or ready.value != 0:
        env.fail(f"{channel.upper()} idle for {quiet} cycles with valid {valid.value} and ready {ready.value}")
    return last


async def install(env, lines, user):
    """Bring lines into the cache with full-line writes checked by the scoreboard."""
    for index, line in enumerate(lines):
        env.preload(line, random_line_data(env.rng))
        env.up.write(line, random_line_data(env.rng), FULL_STRB, ident=index % 8, user=user)
    await env.drain()
    await env.quiesce()


async def park_read(env, hits, user, parked_line=None):
    """Hold R and send reads of one partition until its tracker share is used and one read waits.

    The reads past the share are misses of parked_line if given, else hits.
    """
    env.up.r.pause = True
    reads = []
    for index in range(TRACKER_SHARE + 3):
        line = hits[index % len(hits)]
        if parked_line is not None and index >= TRACKER_SHARE:
            line = parked_line
        reads.append(env.up.read(line, ident=index % 8, user=user))
    accepted = await wait_parked(env, "ar", reads)
    if accepted != TRACKER_SHARE + 1:
        env.fail(f"AR took {accepted} reads of one partition with R held, expected its tracker share of "
                 f"{TRACKER_SHARE} and one in the skid register")
    return reads, accepted


async def park_write(env, held_line, user, parked_line=None):
    """Writes to a line whose fill is held wait in the request table until one waits behind AWREADY."""
    env.mem.hold(held_line)
    miss = env.up.read(held_line, ident=1, user=user)
    await env.wait_memory_read(held_line)
    writes = []
    for index in range(TABLE_SHARE + 3):
        line = held_line
        if parked_line is not None and index >= TABLE_SHARE:
            line = parked_line
        strb = FULL_STRB if index % 3 == 0 else env.rng.getrandbits(64) | 1
        writes.append(env.up.write(line, random_line_data(env.rng), strb, ident=index % 8, user=user))
    accepted = await wait_parked(env, "aw", writes)
    if accepted != TABLE_SHARE + 1:
        env.fail(f"AW took {accepted} writes of one partition waiting for a fill, expected its table share of "
                 f"{TABLE_SHARE} and one in the skid register")
    return miss, writes, accepted


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_parked_read_beside_write(dut):
    env, _ = await start(dut)
    own = user_bits(part=1, core=1)
    other = user_bits(part=2, core=2)
    hits = [env.build.line_of(20 + index, 0x40) for index in range(8)]
    lines = [env.build.line_of(40 + index, 0x41) for index in range(4)]
    await install(env, hits, own)
    for line in lines:
        env.preload(line, random_line_data(env.rng))

    # Read parked, writes of another partition go in and are answered
    reads, _ = await park_read(env, hits, own)
    writes = [env.up.write(line, random_line_data(env.rng), FULL_STRB, ident=9, user=other) for line in lines]
    for write in writes:
        await env.wait_request(write, limit=500)
    if env.dut.s_axi_arready.value != 0:
        env.fail("ARREADY rose while the parked read still waits for its partition's tracker share")
    env.up.r.pause = False
    for read in reads:
        await env.wait_request(read)
    await env.quiesce()

    # Everything in place
    for index, line in enumerate(hits + lines):
        env.up.read(line, ident=index % 8, user=other)
    await env.drain()
    env.finish()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_parked_write_beside_read(dut):
    env, _ = await start(dut)
    own = user_bits(part=1, core=1)
    other = user_bits(part=2, core=2)
    held = env.build.line_of(70, 0x50)
    late = env.build.line_of(71, 0x50)
    for line in (held, late):
        env.preload(line, random_line_data(env.rng))
    hits = [env.build.line_of(80 + index, 0x51) for index in range(4)]
    await install(env, hits, other)

    # Write parked with its W beat already on the bus
    beats = WBeats(env)
    miss, writes, accepted = await park_write(env, held, own, parked_line=late)
    parked = writes[accepted - 1]

    # WREADY stays low for the beat of an AW in the skid register.
    if beats.taken != accepted - 1:
        env.fail(f"{beats.taken} W beats taken with {accepted - 1} AWs in the table and one in the skid register")
    reads = [env.up.read(line, ident=3, user=other) for line in hits]
    for read in reads:
        await env.wait_request(read, limit=500)

    # A read of the parked write's line enters the table first and sees the line without it.
    before = env.up.read(late, ident=5, user=other)
    await env.wait_request(before, limit=500)
    if before.rdata != env.mem.data(late):
        env.fail(f"read of {late:#x} accepted while its write waits in the skid register returned other data "
                 f"than the line held before the write")
    if env.dut.s_axi_awready.value != 0:
        env.fail("AWREADY rose while the parked write still waits for its partition's table share")
    if beats.taken != accepted - 1:
        env.fail("the W beat of the parked write was taken while its AW waits in the skid register")
    env.mem.release(held)
    await env.wait_request(miss)
    for write in writes:
        await env.wait_request(write)
    await env.quiesce()
    beats.task.cancel()
    if beats.taken != len(writes):
        env.fail(f"{beats.taken} W beats taken for {len(writes)} writes")
    if parked.resp != OKAY:
        env.fail(f"{parked.describe()}: parked write answered {parked.resp}")

    # The parked write landed, after the read
    env.up.read(held, ident=4, user=own)
    env.up.read(late, ident=5, user=own)
    for index, line in enumerate(hits):
        env.up.read(line, ident=index, user=own)
    await env.drain()
    env.finish()


class WBeats:
    """Counts W handshakes."""

    def __init__(self, env):
        self.env = env
        self.taken = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(self.env.clock)
            if self.env.reset_signal.value == 1 and dut.s_axi_wvalid.value == 1 and dut.s_axi_wready.value == 1:
                self.taken += 1


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_reset_with_parked_requests(dut):
    env, watch = await start(dut)
    own = user_bits(part=1, core=1)
    other = user_bits(part=2, core=2)
    hits = [env.build.line_of(100 + index, 0x60) for index in range(8)]
    held = env.build.line_of(120, 0x61)
    parked_read = env.build.line_of(121, 0x62)
    parked_write = env.build.line_of(122, 0x63)
    for line in (held, parked_read, parked_write):
        env.preload(line, random_line_data(env.rng))
    await install(env, hits, own)

    # One read and one write parked at once
    await park_write(env, held, other, parked_line=parked_write)
    await park_read(env, hits, own, parked_line=parked_read)
    await ClockCycles(env.clock, 20)

    # Reset, then the walk
    edges = watch.edges_in_reset
    await env.reset(wait_init=False)
    env.up.r.pause = False
    if watch.edges_in_reset - edges < 4:
        env.fail(f"the watch saw {watch.edges_in_reset - edges} edges in reset")
    reads = len(env.mem.read_log)
    writes = len(env.mem.write_log)
    await env.wait_init()
    await ClockCycles(env.clock, 200)
    for _, line, _ in env.mem.read_log[reads:]:
        env.fail(f"memory read of {line:#x} after reset, nothing was requested since")
    for _, line, _, _ in env.mem.write_log[writes:]:
        env.fail(f"memory write of {line:#x} after reset, nothing was requested since")

    # Parked lines read as memory holds them
    for index, line in enumerate((held, parked_read, parked_write) + tuple(hits)):
        env.up.read(line, ident=index % 8, user=own)
    await env.drain()
    await env.quiesce()
    env.finish()


async def present_at_reset(env, read_line, write_line, data):
    """Raise AR, AW and W valid in the cycle reset falls, and drop them after the reset edge."""
    dut = env.dut
    await FallingEdge(env.clock)
    before = {name: int(getattr(dut, name).value) for name in READIES}
    reset = cocotb.start_soon(env.reset(wait_init=False))

    # The drivers drop their valids on the reset, so ours go on after them.
    await Timer(100, "ps")
    drive_address(env, "ar", read_line, 0x21, user_bits(part=3))
    drive_address(env, "aw", write_line, 0x22, user_bits(part=3))
    dut.s_axi_wdata.value = to_int(data)
    dut.s_axi_wstrb.value = FULL_STRB
    dut.s_axi_wlast.value = 1
    dut.s_axi_wvalid.value = 1
    await ReadOnly()
    seen = {name: int(getattr(dut, name).value) for name in READIES}
    await RisingEdge(env.clock)
    await FallingEdge(env.clock)
    for name in VALIDS:
        getattr(dut, name).value = 0
    await reset
    return before, seen


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_requests_on_the_reset_edge(dut):
    env, _ = await start(dut)
    rng = env.rng
    own = user_bits(part=3, core=3)
    lines = [env.build.line_of(150 + index, 0x70) for index in range(3)]
    for line in lines:
        env.preload(line, random_line_data(rng))
    read_line, write_line, pending_line = lines

    # An AW accepted without its W, so WREADY is owed for it
    request = Request("write", pending_line, 0x20, own, 0, random_line_data(rng), FULL_STRB)
    env.up.sent_writes.append(request)
    env.up.aw.send_nowait(AxiAWTransaction(awid=0x20, awaddr=pending_line, awlen=0, awsize=6, awburst=1,
                                           awcache=3, awuser=own))
    await wait_until(env, lambda: request.accept_cycle is not None, 200, "AW of the write without W")
    await ClockCycles(env.clock, 10)

    before, seen = await present_at_reset(env, read_line, write_line, random_line_data(rng))
    for name in ("s_axi_arready", "s_axi_awready"):
        if not before[name]:
            env.fail(f"{name} low on the idle slice before the reset, the case is not reached")
    high = [name for name, value in seen.items() if value]
    if high:
        env.fail(f"{', '.join(high)} high at the reset edge")
    log.info(f"readies before the reset edge {before}")

    # Nothing from before the reset acted on
    reads = len(env.mem.read_log)
    writes = len(env.mem.write_log)
    await env.wait_init()
    await ClockCycles(env.clock, 200)
    touched = [line for _, line, _ in env.mem.read_log[reads:]] + [line for _, line, _, _ in env.mem.write_log[writes:]]
    if touched:
        env.fail(f"memory traffic for {[hex(line) for line in touched]} after reset, nothing was requested since")
    for index, line in enumerate(lines):
        env.up.read(line, ident=index, user=own)
    await env.drain()
    env.finish()


def drive_write_with_w(env, line, data, ident, user):
    request = Request("write", line, ident, user, 0, data, FULL_STRB)
    env.up.sent_writes.append(request)
    drive_address(env, "aw", line, ident, user)
    env.up.w.send_nowait(AxiWTransaction(wdata=to_int(data), wstrb=FULL_STRB, wlast=1))
    return request


def drive_read(env, line, ident, user):
    request = Request("read", line, ident, user, 0)
    env.up.sent_reads.append(request)
    drive_address(env, "ar", line, ident, user)
    return request


async def hold_valid(env, request, channel, limit):
    valid = getattr(env.dut, f"s_axi_{channel}valid")
    for _ in range(limit):
        await FallingEdge(env.clock)
        if request.accept_cycle is not None:
            valid.value = 0
            return
    env.fail(f"{request.describe()} not accepted within {limit} cycles")


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_every_port_in_first_cycle_after_walk(dut):
    env, _ = await start(dut)
    rng = env.rng
    user = user_bits(part=2, core=2)
    lines = [env.build.line_of(170 + index, 0x80) for index in range(4)]
    for line in lines:
        env.preload(line, random_line_data(rng))

    # Length of the walk
    await env.reset(wait_init=False)
    await env.wait_init()
    walk = env.init_done_cycle - env.reset_release_cycle

    for round_index in range(2):
        read_line, write_line = lines[2 * round_index: 2 * round_index + 2]
        await env.reset(wait_init=False)
        first = env.reset_release_cycle + walk
        while env.cycle < first - 1:
            await FallingEdge(env.clock)

        # AR, AW, W and an APB setup phase all in the first ready cycle
        read = drive_read(env, read_line, 0x31, user)
        write = drive_write_with_w(env, write_line, random_line_data(rng), 0x32, user)
        apb = cocotb.start_soon(ApbPort(env).transfer(REG_STASH_PART, 5 + round_index, setup_now=True))
        read_hold = cocotb.start_soon(hold_valid(env, read, "ar", 50))
        write_hold = cocotb.start_soon(hold_valid(env, write, "aw", 50))
        await read_hold
        await write_hold
        _, error, _ = await apb
        if error:
            env.fail("APB write in the first cycle after the walk answered PSLVERR")
        env.model.write_reg(REG_STASH_PART, 5 + round_index)
        earliest = min(read.accept_cycle, write.accept_cycle)
        if earliest != first:
            env.fail(f"first request accepted {earliest - env.reset_release_cycle} cycles after reset, "
                     f"the walk took {walk}")
        for request in (read, write):
            await env.wait_request(request)
            if request.resp != OKAY:
                env.fail(f"{request.describe()} answered {request.resp}")
        seen = await env.reg_read(REG_STASH_PART)
        if seen != env.model.read_reg(REG_STASH_PART):
            env.fail(f"STASH_PART reads {seen:#x} after its write in the first cycle after the walk")
        await env.quiesce()
        for index, line in enumerate(lines):
            env.up.read(line, ident=index, user=user)
        await env.drain()
    env.finish()


# Maintenance commands around a write in the AW skid register
REG_MSHR_RESERVE = 0x0C
HELD_CYCLES = 400
LATE_BEAT = 150


async def start_maint(dut):
    env = maint_env(dut)
    # The model keeps the data view only, because the reads that fill the table race the walk.
    env.model.maint.exact = False
    ReadyWatch(env)
    await env.start()
    return env


class Crowd:
    """Partition 1's table share taken by reads waiting for an MSHR behind one held fill.

    Partition 2 reserves every MSHR but one, so partition 1 may take an MSHR only while all are
    free, and nothing of partition 1 moves until the held fill is released.
    """

    def __init__(self, env, first_set):
        self.env = env
        self.user = user_bits(part=1, core=1)
        sets = env.build.sets
        self.held = env.build.line_of(sets - 3, 0x900 + first_set)
        self.waiting = [env.build.line_of(sets - 40 + index, 0x900 + first_set) for index in range(TABLE_SHARE)]
        for line in [self.held] + self.waiting:
            env.preload(line, random_line_data(env.rng))
        self.reads = []

    async def fill(self):
        env = self.env
        await reg_write(env, PART_CONFIG + PART_STRIDE * 2 + REG_MSHR_RESERVE, env.build.mshrs - 1)
        env.mem.hold(self.held)
        self.reads.append(env.up.read(self.held, ident=1, user=self.user))
        await env.wait_memory_read(self.held)
        for index, line in enumerate(self.waiting):
            self.reads.append(env.up.read(line, ident=index % 8, user=self.user))
        await wait_until(env, lambda: all(read.enter_cycle is not None for read in self.reads), 500,
                         f"entry of {len(self.reads)} reads of partition 1")
        await ClockCycles(env.clock, 20)
        if any(read.done.is_set() for read in self.reads[1:]):
            env.fail("a read behind the held fill was answered, so partition 1 could take a second MSHR")

    async def release(self):
        self.env.mem.release(self.held)
        for read in self.reads:
            await self.env.wait_request(read, limit=5000)
        await reg_write(self.env, PART_CONFIG + PART_STRIDE * 2 + REG_MSHR_RESERVE, 0)


async def install_dirty(env, set_index, tag, user):
    line = env.build.line_of(set_index, tag)
    env.preload(line, random_line_data(env.rng))
    await serial_op(env, "write", line, random_line_data(env.rng), FULL_STRB, user=user)
    env.sb.use_model = True
    return line, env.model.line_state(line)["way"]


def new_data(env, old, strb):
    while True:
        data = random_line_data(env.rng)
        merged = bytes(data[i] if strb >> i & 1 else old[i] for i in range(LINE_BYTES))
        if merged != old:
            return data, merged


def send_address(env, line, data, strb, user, ident):
    """AW only, so the beat can follow later."""
    request = Request("write", line, ident, user, 0, data, strb)
    env.up.sent_writes.append(request)
    env.up.aw.send_nowait(AxiAWTransaction(awid=ident, awaddr=line, awlen=0, awsize=6, awburst=1, awcache=3,
                                           awuser=user))
    return request


def send_beat(env, request):
    env.up.w.send_nowait(AxiWTransaction(wdata=to_int(request.data), wstrb=request.strb, wlast=1))


async def command_with_handshake(env, op, scope, set_index, way, line, data, strb, user):
    """AW of the write handshakes at the edge that closes the MAINT_CMD setup phase."""
    await reg_write(env, REG_MAINT_TARGET, target_value(set_index, way, 1))
    writes = len(env.mem.write_log)
    reads = len(env.mem.read_log)
    await FallingEdge(env.clock)
    if env.dut.s_axi_awready.value != 1:
        env.fail("AWREADY low before the write, the handshake cannot be placed")
    request = Request("write", line, 0x11, user, 0, data, strb)
    env.up.sent_writes.append(request)
    drive_address(env, "aw", line, 0x11, user)
    hold = cocotb.start_soon(hold_valid(env, request, "aw", 4))
    _, error, access = await ApbPort(env).transfer(REG_MAINT_CMD, command_value(op, scope), setup_now=True)
    await hold
    if error:
        env.fail("MAINT_CMD write answered PSLVERR")
    outcome = env.model.write_reg(REG_MAINT_CMD, command_value(op, scope))
    if outcome is None:
        env.fail("model refused the command")
    if request.accept_cycle != access - 1:
        env.fail(f"AW accepted in cycle {request.accept_cycle}, the MAINT_CMD setup phase closes in {access - 1}")
    return request, Run(op, scope, access, outcome, writes, reads)


async def check_held_busy(env, run, write):
    """The command may not complete while a write accepted before it cannot enter the table."""
    end = env.cycle + HELD_CYCLES
    while env.cycle < end:
        status = await reg_read(env, REG_MAINT_STATUS)
        if status & STATUS_DONE and write.enter_cycle is None:
            env.soft_fail(f"{run.name}: DONE while {write.describe()}, accepted before the command, still "
                          f"waits in the AW skid register")
            return
        if not status & STATUS_BUSY and not status & STATUS_DONE:
            env.fail(f"{run.name}: MAINT_STATUS {status:#x} while the command waits for a write")


def check_line_memory(env, run, line, allowed, what):
    seen = env.mem.data(line)
    if seen not in allowed:
        nearest = min(allowed, key=lambda value: sum(a != b for a, b in zip(value, seen)))
        env.fail(f"{run.name}: memory of {line:#x} {what}, {first_difference(nearest, seen)}")
    if line in env.mem.writes_in_flight.values():
        env.fail(f"{run.name}: DONE while the write-back of {line:#x} waits for its B")


async def read_back(env, run, line, user):
    """Read the line once nothing races, and return whether memory was read for it."""
    reads = len(env.mem.read_log)
    await env.wait_request(env.up.read(line, ident=6, user=user))
    await env.quiesce()
    return any(entry[1] == line for entry in env.mem.read_log[reads:])


PARKED_CASES = (
    # op, scope, beat after the command, handshake in the MAINT_CMD setup phase
    (OP_FLUSH, SCOPE_LINE, False, False),
    (OP_FLUSH, SCOPE_PARTITION, True, False),
    (OP_FLUSH, SCOPE_SLICE, False, True),
    (OP_CLEAN, SCOPE_LINE, True, True),
    (OP_CLEAN, SCOPE_PARTITION, False, False),
    (OP_CLEAN, SCOPE_SLICE, True, False),
)


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def test_maint_waits_for_parked_write(dut):
    env = await start_maint(dut)
    user = user_bits(part=1, core=1)
    for index, (op, scope, late_beat, tight) in enumerate(PARKED_CASES):
        if index:
            await env.reset()
        set_index = 2 + index
        line, way = await install_dirty(env, set_index, 0x700 + index, user)
        strb = FULL_STRB if index % 2 else PARTIAL
        data, merged = new_data(env, env.model.image(line), strb)
        crowd = Crowd(env, set_index)
        await crowd.fill()

        # Write parked before the command, its beat on the bus or still to come
        if tight:
            write, run = await command_with_handshake(env, op, scope, set_index, way, line, data, strb, user)
            if not late_beat:
                send_beat(env, write)
        else:
            if late_beat:
                write = send_address(env, line, data, strb, user, 0x11)
            else:
                write = env.up.write(line, data, strb, ident=0x11, user=user)
            await wait_until(env, lambda: write.accept_cycle is not None, 200, "AW handshake of the write")
            await ClockCycles(env.clock, 20)
            run = await start_command(env, op, scope, set_index=set_index, way=way, part=1)
        log.info(f"{run.name}: write of {line:#x} accepted in {write.accept_cycle}, MAINT_CMD access in {run.access}")
        await ClockCycles(env.clock, 4)
        await FallingEdge(env.clock)
        if env.parked["aw"] is not write or env.dut.s_axi_awready.value != 0:
            env.fail(f"{write.describe()} is not waiting in the AW skid register when the command is written")

        # Partition 1 moves again
        await check_held_busy(env, run, write)
        await crowd.release()
        if late_beat:
            await wait_until(env, lambda: write.enter_cycle is not None, 2000, "entry of the parked write")
            await ClockCycles(env.clock, LATE_BEAT)
            send_beat(env, write)
        await env.wait_request(write, limit=3000)

        # Memory at DONE
        await wait_done(env, run, walk_limit(env, 1), lambda: check_line_memory(
            env, run, line, {merged}, "lacks the write accepted before the command"))
        await env.quiesce()
        if env.model.image(line) != merged:
            env.fail(f"model image of {line:#x} is not the merged write")
        check_line_memory(env, run, line, {merged}, "lacks the write accepted before the command")
        fetched = await read_back(env, run, line, user)
        if fetched != (op == OP_FLUSH):
            env.fail(f"{run.name}: the read of {line:#x} after DONE {'missed' if fetched else 'hit'}")
    env.finish()


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def test_parked_write_after_maint_start(dut):
    env = await start_maint(dut)
    user = user_bits(part=1, core=1)
    for index, (op, scope) in enumerate(((OP_FLUSH, SCOPE_LINE), (OP_CLEAN, SCOPE_PARTITION),
                                         (OP_FLUSH, SCOPE_PARTITION), (OP_CLEAN, SCOPE_LINE))):
        if index:
            await env.reset()
        set_index = 2 + index
        line, way = await install_dirty(env, set_index, 0x780 + index, user)
        old = env.model.image(line)
        strb = PARTIAL if index % 2 else FULL_STRB
        data, merged = new_data(env, old, strb)
        crowd = Crowd(env, set_index)
        await crowd.fill()

        # Write accepted after the access phase, then parked
        run = await start_command(env, op, scope, set_index=set_index, way=way, part=1)
        write = env.up.write(line, data, strb, ident=0x12, user=user)
        await wait_until(env, lambda: write.accept_cycle is not None, 20, "AW handshake of the write")
        if write.accept_cycle <= run.access:
            env.fail(f"write accepted in cycle {write.accept_cycle}, not after the MAINT_CMD access {run.access}")
        await ClockCycles(env.clock, 4)
        await FallingEdge(env.clock)
        if env.parked["aw"] is not write:
            env.fail(f"{write.describe()} entered the table at once, the case needs it in the skid register")

        # A line command has nothing to wait for, so it completes while the write stays parked.
        if scope == SCOPE_LINE:
            await wait_done(env, run, walk_limit(env, 1), lambda: check_line_memory(
                env, run, line, {old}, "is not the value the line had at the command"))
            if write.enter_cycle is not None:
                env.fail(f"{write.describe()} entered the table while its partition's reads wait for the held fill")
            await crowd.release()
        else:
            await ClockCycles(env.clock, HELD_CYCLES)
            await crowd.release()
            await wait_done(env, run, walk_limit(env, 1), lambda: check_line_memory(
                env, run, line, {old, merged}, "is neither the value at the command nor the later write"))
        await env.wait_request(write)
        await env.quiesce()
        written = env.mem.data(line) == merged
        log.info(f"{run.name}: write accepted after the command ordered {'before' if written else 'after'} the visit")

        # Either order keeps the write
        fetched = await read_back(env, run, line, user)
        if op == OP_FLUSH and fetched != written:
            env.fail(f"{run.name}: memory {'holds' if written else 'lacks'} the later write, but the read of "
                     f"{line:#x} {'missed' if fetched else 'hit'}")
        if op == OP_CLEAN and fetched:
            env.fail(f"{run.name}: the read of {line:#x} missed after a clean")
    env.finish()
