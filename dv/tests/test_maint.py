# Maintenance commands against the model, on a quiet slice and under traffic

import os
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import crl_cov
from crl_env import FULL_STRB, LINE_BYTES, OKAY, Env, Scoreboard, first_difference, random_line_data, user_bits
from crl_maint_model import (OP_CLEAN, OP_FLUSH, OP_INVALIDATE, REG_MAINT_CMD, REG_MAINT_STATUS,
                             REG_MAINT_TARGET, SCOPE_LINE, SCOPE_PARTITION, SCOPE_SLICE, STATUS_BUSY,
                             STATUS_DONE, STATUS_REFUSED, Command, RacingImage, command_value,
                             target_value)
from crl_serial import check_counters, serial_op

REG_JOIN_CTRL = 0x014
REG_IRQ_ENABLE = 0x018
PART_CONFIG = 0x200
PART_STRIDE = 0x20
REG_STASH_PART = 0x010
PARTIAL = 0x0000_FF00_00FF_F00F
JOIN_BUILT = os.environ.get("CRL_JOIN", "1") == "1"
OP_NAMES = {OP_CLEAN: "clean", OP_INVALIDATE: "invalidate", OP_FLUSH: "flush"}
SCOPE_NAMES = {SCOPE_LINE: "line", SCOPE_PARTITION: "partition", SCOPE_SLICE: "slice"}

# No walk rate is specified, so this limit only catches a command that never completes. It allows
# 16 cycles a set and a margin for the write-backs on top.
WALK_CYCLES_PER_SET = 16
WALK_MARGIN = 20000


def maint_env(dut, **options):
    env = Env(dut, **options)
    env.model = env.build.make_model(maintenance=True)
    env.sb.model = env.model
    return env


def walk_limit(env, dirty_lines=0):
    return WALK_CYCLES_PER_SET * env.build.sets + WALK_MARGIN + 64 * dirty_lines


# APB transfers on exact cycles
class ApbPort:
    """Drives the APB pins directly, so a transfer's setup phase falls on a chosen cycle."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut

    def _idle(self):
        dut = self.dut
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0

    async def transfer(self, address, value=None, strb=0xF, setup_now=False):
        """Returns the read data, PSLVERR and the cycle of the access phase's closing edge.

        With setup_now the setup phase starts in the current cycle, else at the next falling edge.
        """
        dut = self.dut
        env = self.env
        if not setup_now:
            await FallingEdge(env.clock)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_paddr.value = address
        dut.apb_pwrite.value = int(value is not None)
        dut.apb_pwdata.value = 0 if value is None else value & 0xFFFF_FFFF
        dut.apb_pstrb.value = strb if value is not None else 0
        dut.apb_pprot.value = 0
        await FallingEdge(env.clock)
        dut.apb_penable.value = 1

        # Access phase settled
        await ReadOnly()
        if dut.apb_pready.value != 1:
            env.fail(f"APB access to {address:#05x} has PREADY low, no wait state is allowed")
        data = int(dut.apb_prdata.value)
        error = dut.apb_pslverr.value == 1
        access = env.cycle + 1
        await RisingEdge(env.clock)
        await FallingEdge(env.clock)
        self._idle()
        return data, error, access


async def reg_read(env, offset):
    data, error, _ = await ApbPort(env).transfer(offset)
    if error:
        env.fail(f"read of {offset:#05x} answered PSLVERR")
    return data


async def reg_write(env, offset, value, strb=0xF):
    """Write the register and the model alike. Returns the access cycle and the model's outcome."""
    _, error, access = await ApbPort(env).transfer(offset, value, strb)
    if error:
        env.fail(f"write of {value:#x} to {offset:#05x} answered PSLVERR")
    return access, env.model.write_reg(offset, value, strb)


async def expect_reg(env, offset, what=""):
    seen = await reg_read(env, offset)
    expected = env.model.read_reg(offset)
    if seen != expected:
        env.fail(f"{what}register {offset:#05x} reads {seen:#x}, model says {expected:#x}")
    return seen


async def check_irq(env, what):
    await RisingEdge(env.clock)
    await ReadOnly()
    seen = env.dut.irq.value == 1
    if seen != env.model.irq:
        env.fail(f"{what}: o_irq is {int(seen)}, model says {int(env.model.irq)}")
    await FallingEdge(env.clock)


# Commands
class Run:
    def __init__(self, op, scope, access, outcome, writes, reads):
        self.op = op
        self.scope = scope
        self.access = access
        self.outcome = outcome
        self.writes = writes
        self.reads = reads
        self.done_cycle = None

    @property
    def name(self):
        return f"{OP_NAMES[self.op]} of {SCOPE_NAMES[self.scope]}"


async def start_command(env, op, scope, set_index=0, way=0, part=0):
    await reg_write(env, REG_MAINT_TARGET, target_value(set_index, way, part))
    writes = len(env.mem.write_log)
    reads = len(env.mem.read_log)
    access, outcome = await reg_write(env, REG_MAINT_CMD, command_value(op, scope))
    if outcome is None:
        env.fail(f"model refused the {OP_NAMES[op]} command, the test asked for a start")
    return Run(op, scope, access, outcome, writes, reads)


async def wait_done(env, run, limit, on_done=None):
    """Poll MAINT_STATUS until DONE, failing after limit cycles."""
    start = env.cycle
    while True:
        status = await reg_read(env, REG_MAINT_STATUS)
        if status & STATUS_DONE:
            break
        if not status & STATUS_BUSY:
            env.fail(f"{run.name}: MAINT_STATUS {status:#x}, neither BUSY nor DONE while it runs")
        if env.cycle - start > limit:
            env.fail(f"{run.name} not done {limit} cycles after its start (MAINT_STATUS {status:#x})")
    if status & STATUS_BUSY:
        env.fail(f"{run.name}: MAINT_STATUS {status:#x}, BUSY and DONE together")
    run.done_cycle = env.cycle
    if on_done is not None:
        on_done()
    env.model.maint.complete()
    await expect_reg(env, REG_MAINT_STATUS, f"after the {run.name}: ")
    await expect_reg(env, REG_MAINT_CMD, f"after the {run.name}: ")
    crl_cov.sample_maint_command(OP_NAMES[run.op], SCOPE_NAMES[run.scope])


async def run_idle(env, op, scope, set_index=0, way=0, part=0):
    """A command on a quiet slice, whose memory writes must be exactly the model's."""
    run = await start_command(env, op, scope, set_index, way, part)
    await wait_done(env, run, walk_limit(env, len(run.outcome.mem_writes)), lambda: written_at_done(env, run))
    await env.quiesce()
    check_writes(env, run)
    return run


def written_at_done(env, run):
    """Every write-back of the command has its B when DONE is seen."""
    for line, _, _ in run.outcome.mem_writes:
        if line in env.mem.writes_in_flight.values():
            env.fail(f"{run.name}: DONE while the write-back of {line:#x} waits for its B")
        if not any(entry[1] == line for entry in env.mem.write_log[run.writes:]):
            env.fail(f"{run.name}: DONE before {line:#x} was written back")


def check_writes(env, run):
    expected = {line: data for line, data, _ in run.outcome.mem_writes}
    seen = {}
    for _, line, data, strb in env.mem.write_log[run.writes:]:
        if strb != FULL_STRB:
            env.fail(f"{run.name}: write of {line:#x} with strobes {strb:#x}, a write-back is a full line")
        if line in seen:
            env.fail(f"{run.name}: {line:#x} written back twice")
        seen[line] = data
    if sorted(seen) != sorted(expected):
        env.fail(f"{run.name}: wrote back {sorted(map(hex, seen))}, model says {sorted(map(hex, expected))}")
    for line, data in expected.items():
        if seen[line] != data:
            env.fail(f"{run.name}: write-back of {line:#x} differs from the model, "
                     f"{first_difference(data, seen[line])}")
    if env.mem.read_log[run.reads:]:
        env.fail(f"{run.name}: memory reads while the slice was quiet")


# Traffic set-up
class Placed:
    """Lines installed by requests sent together, few enough a set that none is evicted."""

    def __init__(self, env):
        self.env = env
        self.owner = {}
        self.lines = []

    def add(self, set_index, tag, part, kind, stash_part=None):
        env = self.env
        line = env.build.line_of(set_index, tag)
        env.preload(line, random_line_data(env.rng))
        self.lines.append((line, part, kind))
        self.owner[line] = stash_part if kind == "stash" else part
        return line

    async def install(self):
        """Send every request at once, then decide them in the model in acceptance order."""
        env = self.env
        env.sb.use_model = False
        requests = []
        for index, (line, part, kind) in enumerate(self.lines):
            user = user_bits(part=part, core=part, stash=kind == "stash")
            if kind == "read":
                requests.append(env.up.read(line, ident=index % 8, user=user))
            else:
                strb = PARTIAL if kind == "partial" else FULL_STRB
                requests.append(env.up.write(line, random_line_data(env.rng), strb, ident=index % 8, user=user))
        await env.drain()
        await env.quiesce()
        for request in sorted(requests, key=lambda item: item.accept_cycle):
            if request.kind == "read":
                outcome = env.model.serial_read(request.addr, request.user)
                if request.rdata != bytes(outcome.data):
                    env.fail(f"{request.describe()}: read data differs from the model")
            else:
                outcome = env.model.serial_write(request.addr, request.data, request.strb, request.user)
            if outcome.kind != "miss" or outcome.victim is not None:
                env.fail(f"{request.describe()}: model outcome {outcome.kind}, the set-up needs a miss into a free way")
        env.sb.use_model = True


def spread(env, placed, parts, sets, per_set, rng, kinds=("write", "partial", "read")):
    """per_set lines in each set, owned round-robin by parts."""
    tag = 0x100
    for set_index in sets:
        for index in range(per_set):
            placed.add(set_index, tag, parts[index % len(parts)], rng.choice(kinds))
            tag += 1


async def read_all(env, lines, user=0):
    """Serial reads, each compared with the model's outcome, memory traffic included."""
    for line in lines:
        await serial_op(env, "read", line, user=user)


def spread_sets(env, count, first=3):
    step = env.build.sets // count
    return [(first + step * index) % env.build.sets for index in range(count)]


# Registers
@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_maint_registers(dut):
    env = maint_env(dut)
    await env.start()
    rng = env.rng

    for offset in (REG_MAINT_CMD, REG_MAINT_TARGET, REG_MAINT_STATUS, REG_IRQ_ENABLE):
        await expect_reg(env, offset, "reset value: ")

    # Target read-back under byte strobes
    for strb in (0xF, 0x1, 0x2, 0x4, 0x8, 0x5, 0xA, 0x0, 0xF):
        await reg_write(env, REG_MAINT_TARGET, rng.getrandbits(32), strb)
        await expect_reg(env, REG_MAINT_TARGET, f"strobes {strb:#x}: ")

    # Writes that must not start anything
    for value, strb in ((0xFFFF_FF30, 0xF), (0x0000_0011, 0xE), (0x0000_0003, 0x0), (0xFFFF_FFF0, 0xF)):
        await reg_write(env, REG_MAINT_CMD, value, strb)
        await expect_reg(env, REG_MAINT_CMD, f"MAINT_CMD {value:#x} strobes {strb:#x}: ")
        await expect_reg(env, REG_MAINT_STATUS, f"MAINT_CMD {value:#x} strobes {strb:#x}: ")

    # Reserved scope and W1C
    for op in (OP_CLEAN, OP_INVALIDATE, OP_FLUSH):
        await reg_write(env, REG_MAINT_CMD, command_value(op, 3))
        await expect_reg(env, REG_MAINT_STATUS, f"scope 3 op {op}: ")
        await expect_reg(env, REG_MAINT_CMD, f"scope 3 op {op}: ")
        crl_cov.sample_maint("refused for scope 3")
    for value, strb in ((STATUS_REFUSED, 0xE), (STATUS_DONE | STATUS_BUSY, 0xF), (STATUS_REFUSED, 0xF)):
        await reg_write(env, REG_MAINT_STATUS, value, strb)
        await expect_reg(env, REG_MAINT_STATUS, f"MAINT_STATUS write {value:#x} strobes {strb:#x}: ")

    # Interrupt enable
    await reg_write(env, REG_IRQ_ENABLE, 0xFFFF_FFFF)
    await expect_reg(env, REG_IRQ_ENABLE)
    await check_irq(env, "IRQ_ENABLE all ones, nothing pending")

    # A whole-slice clean visits every set, so it is still busy for the next dozen accesses, which
    # see BUSY, the refused second start and the read-only BUSY bit.
    run = await start_command(env, OP_CLEAN, SCOPE_SLICE)
    await expect_reg(env, REG_MAINT_STATUS, "slice clean just started: ")
    await expect_reg(env, REG_MAINT_CMD, "slice clean just started: ")
    await reg_write(env, REG_MAINT_TARGET, target_value(5, 3, 2))
    await reg_write(env, REG_MAINT_CMD, command_value(OP_FLUSH, SCOPE_PARTITION))
    await expect_reg(env, REG_MAINT_STATUS, "second start while busy: ")
    await expect_reg(env, REG_MAINT_CMD, "second start while busy: ")
    crl_cov.sample_maint("refused while busy")
    await reg_write(env, REG_MAINT_STATUS, STATUS_BUSY | STATUS_REFUSED)
    await expect_reg(env, REG_MAINT_STATUS, "BUSY written while busy: ")
    await check_irq(env, "command running")
    await wait_done(env, run, walk_limit(env))
    await check_irq(env, "DONE with IRQ_ENABLE.MAINT_DONE set")
    crl_cov.sample_maint("DONE interrupt")

    await reg_write(env, REG_IRQ_ENABLE, 0x3)
    await check_irq(env, "DONE with IRQ_ENABLE.MAINT_DONE clear")
    await reg_write(env, REG_IRQ_ENABLE, 0x4)
    await reg_write(env, REG_MAINT_STATUS, STATUS_DONE, 0x2)
    await expect_reg(env, REG_MAINT_STATUS, "DONE written without lane 0: ")
    await check_irq(env, "DONE kept")
    await reg_write(env, REG_MAINT_STATUS, STATUS_DONE)
    await expect_reg(env, REG_MAINT_STATUS, "DONE cleared: ")
    await check_irq(env, "DONE cleared")

    # Start after DONE
    run = await start_command(env, OP_FLUSH, SCOPE_LINE, set_index=env.build.sets - 1, way=15)
    await wait_done(env, run, walk_limit(env))
    run = await start_command(env, OP_INVALIDATE, SCOPE_PARTITION, part=9)
    await expect_reg(env, REG_MAINT_STATUS, "start after DONE: ")
    await wait_done(env, run, walk_limit(env))
    env.finish()


# Commands on a quiet slice
async def idle_case(env, op, rng):
    """Lines of partitions 1 to 3 and stash lines owned by 4, then one command of each scope."""
    await reg_write(env, REG_STASH_PART, 4)
    placed = Placed(env)
    sets = spread_sets(env, 6)
    spread(env, placed, [1, 2, 3], sets, 6, rng)
    for index, set_index in enumerate(sets[:3]):
        placed.add(set_index, 0x200 + index, 3, "stash", stash_part=4)
    await placed.install()
    await check_counters(env, range(5))
    by_part = {part: [line for line, owner in placed.owner.items() if owner == part] for part in range(5)}

    # Line scope on a serially built set
    line_set = (max(sets) + 1) % env.build.sets
    line_user = user_bits(part=1, core=1)
    for index, kind in enumerate(("write", "read", "partial", "write")):
        line = placed.add(line_set, 0x300 + index, 1, kind)
        if kind == "read":
            await serial_op(env, "read", line, user=line_user)
        else:
            await serial_op(env, "write", line, random_line_data(rng), PARTIAL if kind == "partial" else FULL_STRB,
                            user=line_user)
    by_part[1] += [line for line, _, _ in placed.lines[-4:]]
    for way in (0, 1, 9, 2):
        # Way 1 is named with SET bits above the build's set count, which are ignored.
        high = env.build.sets if way == 1 and env.build.sets < 2048 else 0
        run = await run_idle(env, op, SCOPE_LINE, set_index=line_set | high, way=way)
        await check_counters(env, range(5))

    for part in (4, 2):
        await run_idle(env, op, SCOPE_PARTITION, part=part)
        await check_counters(env, range(5))
    await read_all(env, by_part[4] + by_part[2] + by_part[1][:4])
    await check_counters(env, range(5))

    await run_idle(env, op, SCOPE_SLICE)
    await check_counters(env, range(5))
    await read_all(env, [line for line, _, _ in placed.lines])
    await check_counters(env, range(5))
    return run


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_flush_idle(dut):
    env = maint_env(dut)
    await env.start()
    await idle_case(env, OP_FLUSH, random.Random(env.build.seed * 31))
    env.finish()


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_clean_idle(dut):
    env = maint_env(dut)
    await env.start()
    await idle_case(env, OP_CLEAN, random.Random(env.build.seed * 37))
    env.finish()


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_invalidate_idle(dut):
    env = maint_env(dut)
    await env.start()
    await idle_case(env, OP_INVALIDATE, random.Random(env.build.seed * 41))
    env.finish()


# Racing traffic
class RaceScoreboard(Scoreboard):
    """Checks every OKAY read against the values the racing view allows."""

    def __init__(self, env, view):
        super().__init__(env)
        self.view = view
        self.use_model = False
        self.checked = 0

    def on_read(self, request, cycle):
        super().on_read(request, cycle)
        if request.user >> 22 & 1:
            request.allowed = frozenset([bytes(LINE_BYTES)])
        elif not request.length:
            request.allowed = self.view.read(request.line)
            request.unvisited = self.view.unvisited(request.line)

    def on_write(self, request, cycle):
        super().on_write(request, cycle)
        if not request.length and request.strb:
            self.view.write(request.line, request.data, request.strb)

    def on_r(self, beat, cycle):
        queue = self.reads.get(int(beat.rid))
        request = queue[0] if queue else None
        super().on_r(beat, cycle)
        allowed = getattr(request, "allowed", None)
        if allowed is None or int(beat.rresp) != OKAY:
            return
        data = int(beat.rdata).to_bytes(LINE_BYTES, "little")
        self.checked += 1
        if data not in allowed:
            closest = min(allowed, key=lambda value: sum(a != b for a, b in zip(value, data)))
            self.env.fail(f"{request.describe()}: read data is none of the {len(allowed)} values allowed, "
                          f"nearest {first_difference(closest, data)}")
        if data not in getattr(request, "unvisited", allowed):
            self.view.visit_seen(request.line)


def take_over(env, placed, write_backs):
    """Hand the data view to a racing image built from the model's exact state."""
    model = env.model
    lines = set(model.lines) | set(model.memory)
    if placed is not None:
        lines |= {line for line, _, _ in placed.lines}
    view = RacingImage(model.image, lambda line: model.memory.get(line, bytes(LINE_BYTES)), lines, write_backs)
    env.sb = RaceScoreboard(env, view)
    model.maint.exact = False
    return view


async def racing_traffic(env, rng, actors, stop, outstanding=12, ident_base=0):
    """Random reads and writes until stop is set. actors: (part, lines, allow_writes)."""
    count = 0
    while not stop["now"]:
        while env.sb.outstanding() + len(env.up.sent_reads) + len(env.up.sent_writes) >= outstanding:
            await ClockCycles(env.clock, 1)
        part, lines, writes = rng.choice(actors)
        line = rng.choice(lines)
        user = user_bits(part=part, core=part)
        ident = ident_base + rng.randrange(4)
        choice = rng.random()
        if choice < 0.45 or not writes:
            env.up.read(line + rng.randrange(64), ident, user)
        elif choice < 0.5:
            env.up.read(line, ident, user | user_bits(prefetch=True))
        else:
            strb = FULL_STRB if rng.random() < 0.5 else rng.getrandbits(64) | 1
            env.up.write(line, random_line_data(rng), strb, ident, user)
        count += 1
        if rng.random() < 0.3:
            await ClockCycles(env.clock, rng.randrange(1, 6))
    await env.drain()
    return count


class Recorder:
    """Keeps every accepted request, so the test can tell which lines raced the walk."""

    def __init__(self, env):
        self.requests = []
        scoreboard = env.sb
        for name in ("on_read", "on_write"):
            original = getattr(scoreboard, name)

            def hook(request, cycle, original=original):
                original(request, cycle)
                self.requests.append(request)

            setattr(scoreboard, name, hook)

    def lines(self):
        return {request.line for request in self.requests}


async def race_case(env, rng, op, scope, part=0, own_parts=(1,), other_parts=(2, 3), racing_own=True,
                    per_set=5, sets=8):
    """Lines of own_parts in scope, of other_parts out of it, traffic on both while the command runs."""
    placed = Placed(env)
    spread(env, placed, list(own_parts) + list(other_parts), spread_sets(env, sets, first=11), per_set, rng,
           kinds=("write", "partial", "read"))
    await placed.install()

    # No set fills up, so nothing is evicted and memory changes only by the command's write-backs.
    view = take_over(env, placed, write_backs=False)
    recorder = Recorder(env)
    owner = placed.owner
    if scope == SCOPE_SLICE:
        def in_scope(line):
            return True
    else:
        def in_scope(line):
            return owner.get(line) == part
    # Each line is only ever requested by its owner, so ownership never moves. Half the lines in
    # scope race the walk and the other half stay quiet.
    actors = []
    for actor in list(own_parts) + list(other_parts):
        lines = sorted(line for line in owner if owner[line] == actor)
        if actor in other_parts:
            actors.append((actor, lines, True))
        elif racing_own:
            actors.append((actor, lines[: len(lines) // 2], True))

    stop = {"now": False}
    traffic = cocotb.start_soon(racing_traffic(env, rng, actors, stop))
    await ClockCycles(env.clock, 50)
    command = Command(op, scope, part=part)
    view.start(command, in_scope)
    memory_before = {line: env.mem.data(line) for line in owner}
    run = await start_command(env, op, scope, part=part)
    await wait_done(env, run, walk_limit(env, len(owner)))
    view.complete()
    stop["now"] = True
    await traffic
    await env.quiesce()

    # Quiet lines in scope
    raced = recorder.lines()
    quiet = [line for line in owner if in_scope(line) and line not in raced]
    if not quiet:
        env.fail(f"{run.name}: every line in scope raced the walk, the case checks nothing quiet")
    for line in quiet:
        value = next(iter(view.read(line))) if len(view.read(line)) == 1 else None
        if op != OP_INVALIDATE and env.mem.data(line) != value:
            env.fail(f"{run.name}: memory of quiet line {line:#x} is not its latest value")
        if op == OP_INVALIDATE and env.mem.data(line) != memory_before[line]:
            env.fail(f"{run.name}: memory of {line:#x} changed, an invalidate writes nothing")
    for line in owner:
        if in_scope(line) and op != OP_INVALIDATE and env.mem.data(line) not in view.memory_after(line):
            env.fail(f"{run.name}: memory of {line:#x} holds a value the line never had after the start")
        if not in_scope(line) and any(entry[1] == line for entry in env.mem.write_log[run.writes:]):
            env.fail(f"{run.name}: {line:#x} is out of scope but was written to memory")

    # Read back every line
    reads = len(env.mem.read_log)
    for index, line in enumerate(sorted(owner)):
        env.up.read(line, ident=index % 8)
    await env.drain()
    await env.quiesce()
    fetched = {line for _, line, _ in env.mem.read_log[reads:]}
    for line in quiet:
        if op != OP_CLEAN and line not in fetched:
            env.fail(f"{run.name}: {line:#x} still cached after the command")
        if op == OP_CLEAN and line in fetched:
            env.fail(f"{run.name}: {line:#x} left the cache in a clean")
    for line in owner:
        if not in_scope(line) and line not in raced and line in fetched:
            env.fail(f"{run.name}: {line:#x} is out of scope but left the cache")
    if not env.sb.checked:
        env.fail("no read was checked against the racing view")
    return run


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_flush_partition_under_traffic(dut):
    env = maint_env(dut, latency=30)
    await env.start()
    await race_case(env, random.Random(env.build.seed * 43), OP_FLUSH, SCOPE_PARTITION, part=1,
                    racing_own=False)
    env.finish()


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_flush_slice_under_traffic(dut):
    env = maint_env(dut, latency=30)
    await env.start()
    await race_case(env, random.Random(env.build.seed * 47), OP_FLUSH, SCOPE_SLICE, own_parts=(1, 2, 3),
                    other_parts=())
    env.finish()


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_clean_partition_under_traffic(dut):
    env = maint_env(dut, latency=30)
    await env.start()
    await race_case(env, random.Random(env.build.seed * 53), OP_CLEAN, SCOPE_PARTITION, part=1)
    env.finish()


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_invalidate_partition_under_traffic(dut):
    env = maint_env(dut, latency=30)
    await env.start()
    await race_case(env, random.Random(env.build.seed * 59), OP_INVALIDATE, SCOPE_PARTITION, part=1)
    env.finish()


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_invalidate_slice_under_traffic(dut):
    env = maint_env(dut, latency=30)
    await env.start()
    await race_case(env, random.Random(env.build.seed * 61), OP_INVALIDATE, SCOPE_SLICE, own_parts=(1, 2),
                    other_parts=())
    env.finish()


# Review cases
async def fill_serial(env, set_index, count, user, first_tag, dirty=True):
    """Install count lines one at a time, so that line i takes way i of an empty set."""
    lines = []
    for tag in range(first_tag, first_tag + count):
        line = env.build.line_of(set_index, tag)
        env.preload(line, random_line_data(env.rng))
        if dirty:
            await serial_op(env, "write", line, random_line_data(env.rng), FULL_STRB, user=user)
        else:
            await serial_op(env, "read", line, user=user)
        lines.append(line)
    return lines


def fresh_lines(env, set_index, count, first_tag):
    lines = []
    for tag in range(first_tag, first_tag + count):
        line = env.build.line_of(set_index, tag)
        env.preload(line, random_line_data(env.rng))
        lines.append(line)
    return lines


async def flush_under_traffic(env, rng, run_args, in_scope, actors, watched, limit):
    """Start a command with traffic running, wait for DONE and stop. Memory of watched lines is checked."""
    view = take_over(env, None, write_backs=True)
    recorder = Recorder(env)
    stop = {"now": False}
    traffic = cocotb.start_soon(racing_traffic(env, rng, actors, stop))
    await ClockCycles(env.clock, 40)
    op, scope = run_args[:2]
    view.start(Command(op, scope, part=run_args[2] if len(run_args) > 2 else 0), in_scope)
    run = await start_command(env, op, scope, part=run_args[2] if len(run_args) > 2 else 0)
    await wait_done(env, run, limit)
    view.complete()
    stop["now"] = True
    await traffic
    await env.quiesce()
    raced = recorder.lines()
    for line in watched:
        memory = env.mem.data(line)
        if line not in raced and {memory} != set(view.read(line)):
            env.fail(f"{run.name}: memory of {line:#x}, which no request touched, is not its latest value")
        if memory not in view.memory_after(line):
            env.fail(f"{run.name}: memory of {line:#x} holds a value the line never had after the start")
    return run, view, raced


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_dr5_slice_flush_full_set(dut):
    env = maint_env(dut, latency=30)
    await env.start()
    rng = random.Random(env.build.seed * 67)
    full_set = env.build.sets - 7
    full = await fill_serial(env, full_set, 16, user_bits(part=1, core=1), 0x400)
    neighbours = await fill_serial(env, full_set - 1, 14, user_bits(part=2, core=2), 0x500)

    # Traffic on the full set and around it
    newcomers = fresh_lines(env, full_set, 6, 0x600)
    others = fresh_lines(env, 17, 8, 0x700) + fresh_lines(env, full_set + 1, 8, 0x780)
    actors = [(1, full, False), (1, newcomers, True), (3, others, True)]
    run, _, _ = await flush_under_traffic(env, rng, (OP_FLUSH, SCOPE_SLICE), lambda line: True, actors,
                                          full + neighbours, walk_limit(env, 64))
    for line in neighbours:
        if not any(entry[1] == line for entry in env.mem.write_log[run.writes:]):
            env.fail(f"{run.name}: dirty line {line:#x} never written back")
    await read_all_racing(env, full + neighbours + newcomers + others)
    env.finish()


async def read_all_racing(env, lines):
    for index, line in enumerate(sorted(lines)):
        env.up.read(line, ident=index % 8)
        if index % 16 == 15:
            await env.drain()
    await env.drain()


async def configure_join(env, part, way_mask):
    for offset, value in ((PART_CONFIG + PART_STRIDE * part, way_mask), (REG_JOIN_CTRL, part << 4 | 1)):
        await reg_write(env, offset, value)
        await expect_reg(env, offset)


async def join_release(dut, seed):
    env = maint_env(dut, latency=30)
    await env.start()
    rng = random.Random(env.build.seed * seed)
    join_part = 5
    await configure_join(env, join_part, 0x1FFF)

    # Join ways of one set full and dirty
    full_set = env.build.sets // 2 + 9
    joined = await fill_serial(env, full_set, 13, user_bits(part=2, core=2, join=True), 0x800)
    ordinary = await fill_serial(env, full_set, 3, user_bits(part=1, core=1), 0x880)
    for set_index in (full_set - 40, full_set + 40):
        joined += await fill_serial(env, set_index, 4, user_bits(part=3, core=3, join=True), 0x900)
    for line in joined:
        if env.model.line_state(line)["owner"] != join_part:
            env.fail(f"model: {line:#x} is not a join line")
    await check_counters(env, (1, 2, 3, join_part))

    # Reads of join lines, misses elsewhere
    newcomers = fresh_lines(env, full_set, 6, 0x980)
    others = fresh_lines(env, full_set + 3, 10, 0xA00)
    actors = [(2, joined, False), (1, ordinary + newcomers, True), (4, others, True)]
    await flush_under_traffic(env, rng, (OP_FLUSH, SCOPE_PARTITION, join_part),
                              lambda line: line in joined, actors, joined, walk_limit(env, 64))
    occupancy = await reg_read(env, 0x400 + PART_STRIDE * join_part + 0x10)
    if occupancy:
        env.fail(f"join partition occupancy {occupancy} after its release")
    crl_cov.sample_maint("join release")
    await read_all_racing(env, joined + ordinary + newcomers + others)
    env.finish()


# Join builds only
if JOIN_BUILT:
    @cocotb.test(timeout_time=1000, timeout_unit="ms")
    async def test_dr5_join_release_full_set(dut):
        await join_release(dut, 71)


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_dr11_flush_with_victim_in_wbb(dut):
    env = maint_env(dut)
    await env.start()
    for stage, set_index in (("slow B", 40), ("stalled AW", 80)):
        full = await fill_serial(env, set_index, 16, user_bits(part=1, core=1), 0xB00)
        target = await fill_serial(env, set_index + 1, 1, user_bits(part=1, core=1), 0xB80)
        newcomer = fresh_lines(env, set_index, 1, 0xC00)[0]

        # Victim held in the WBB
        outcome = env.model.serial_read(newcomer, user_bits(part=1, core=1))
        if outcome.victim != full[0]:
            env.fail(f"model victim {outcome.victim:#x}, the case needs {full[0]:#x}")
        env.mem.write_latency = 600
        if stage == "stalled AW":
            env.mem.aw.pause = True
        miss = env.up.read(newcomer, ident=1, user=user_bits(part=1, core=1))
        miss.expect_data = bytes(outcome.data)
        await env.wait_request(miss)
        if stage == "slow B":
            for _ in range(200):
                if full[0] in env.mem.writes_in_flight.values():
                    break
                await RisingEdge(env.clock)
            else:
                env.fail(f"victim {full[0]:#x} not sent within 200 cycles")

        run = await start_command(env, OP_FLUSH, SCOPE_LINE, set_index=set_index + 1, way=0)
        if stage == "stalled AW":
            await ClockCycles(env.clock, 100)
            env.mem.aw.pause = False

        def victim_written():
            written_at_done(env, run)
            if full[0] in env.mem.writes_in_flight.values() or env.mem.data(full[0]) != env.model.memory[full[0]]:
                env.fail(f"{run.name}: DONE before the victim {full[0]:#x} in the WBB was written")

        await wait_done(env, run, 5000, victim_written)
        env.mem.write_latency = 6
        await env.quiesce()
        if env.mem.data(target[0]) != env.model.memory[target[0]]:
            env.fail(f"{run.name}: memory of {target[0]:#x} differs from the model")
        await read_all(env, full[1:] + target + [newcomer])
    env.finish()


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_dr11_flush_after_held_write(dut):
    env = maint_env(dut)
    await env.start()
    user = user_bits(part=1, core=1)
    for round_index, strb in enumerate((PARTIAL, FULL_STRB)):
        line = fresh_lines(env, 200 + round_index, 1, 0xD00)[0]

        # Write held behind a fill
        read_outcome = env.model.serial_read(line, user)
        data = random_line_data(env.rng)
        env.model.serial_write(line, data, strb, user)
        env.sb.use_model = False
        env.mem.hold(line)
        read = env.up.read(line, ident=2, user=user)
        read.expect_data = bytes(read_outcome.data)
        await env.wait_memory_read(line)
        write = env.up.write(line, data, strb, ident=3, user=user)
        for _ in range(200):
            if write.accept_cycle is not None:
                break
            await RisingEdge(env.clock)
        else:
            env.fail("write behind the held fill not accepted")

        run = await start_command(env, OP_FLUSH, SCOPE_PARTITION, part=1)
        if write.accept_cycle >= run.access:
            env.fail(f"write accepted in cycle {write.accept_cycle}, not before the MAINT_CMD access {run.access}")
        await ClockCycles(env.clock, 100)
        env.mem.release(line)
        await wait_done(env, run, walk_limit(env, 1))
        await env.quiesce()
        if env.mem.data(line) != env.model.memory[line]:
            env.fail(f"{run.name}: memory of {line:#x} lacks the write accepted before the command, "
                     f"{first_difference(env.model.memory[line], env.mem.data(line))}")
        await read_all(env, [line])
    env.finish()


async def r2_case(env, op, set_index):
    user = user_bits(part=1, core=1)
    blockers = await fill_serial(env, set_index - 1, 16, user, 0xE00)
    full = await fill_serial(env, set_index, 16, user, 0xE00)
    victim = full[0]
    old = env.model.image(victim)
    newcomers = [fresh_lines(env, index, 1, 0xE80)[0] for index in (set_index - 1, set_index)]
    env.model.maint.exact = False
    env.sb.use_model = True

    # An entry presented on a stalled AW channel counts as sent, so a first eviction holds the
    # channel and the victim's entry waits unsent behind it. The command starts, and then a
    # full-line write overtakes the victim.
    env.mem.aw.pause = True
    writes = len(env.mem.write_log)
    env.up.read(newcomers[0], ident=1, user=user)
    await ClockCycles(env.clock, 40)
    env.up.read(newcomers[1], ident=1, user=user)
    await ClockCycles(env.clock, 40)
    run = await start_command(env, op, SCOPE_SLICE)
    new = random_line_data(env.rng)
    overtake = env.up.write(victim, new, FULL_STRB, ident=2, user=user)
    await env.wait_request(overtake)
    await ClockCycles(env.clock, 100)
    env.mem.aw.pause = False
    await wait_done(env, run, walk_limit(env, 32))
    await env.quiesce()

    # The set is visited long after the write, so the new line is in scope and written back too.
    history = [data for _, line, data, _ in env.mem.write_log[writes:] if line == victim]
    if not history or history[0] != old:
        env.fail(f"{run.name}: the WBB entry of {victim:#x} was cancelled by the full-line write, "
                 f"memory saw {len(history)} writes of it")
    if len(history) != 2 or history[1] != new:
        env.fail(f"{run.name}: {victim:#x} written {len(history)} times, expected the old line then the new one")
    if env.mem.data(victim) != new:
        env.fail(f"{run.name}: memory of {victim:#x} is not the new line after completion")
    await read_all_racing(env, blockers + full + newcomers)


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_r2_overtake_during_clean(dut):
    env = maint_env(dut)
    await env.start()
    await r2_case(env, OP_CLEAN, env.build.sets - 3)
    env.finish()


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_r2_overtake_during_flush(dut):
    env = maint_env(dut)
    await env.start()
    await r2_case(env, OP_FLUSH, env.build.sets - 5)
    env.finish()


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_r4_busy_set_does_not_hold_walk(dut):
    env = maint_env(dut, latency=30)
    await env.start()
    rng = random.Random(env.build.seed * 73)
    for busy_set, op in ((0, OP_FLUSH), (env.build.sets // 2, OP_CLEAN)):
        full = await fill_serial(env, busy_set, 16, user_bits(part=1, core=1), 0xF00 + busy_set)

        # Misses into the set throughout
        stream = fresh_lines(env, busy_set, 48, 0x1000 + busy_set)
        actors = [(1, stream, True), (1, full, True)]
        await flush_under_traffic(env, rng, (op, SCOPE_SLICE), lambda line: True, actors, full,
                                  walk_limit(env, 64))
        await read_all_racing(env, full + stream)
        env.model.maint.exact = True
        env.sb = Scoreboard(env)
        env.sb.model = env.model
        await env.reset()
    env.finish()


async def write_in_first_cycle(env, offset, value):
    """An APB write whose setup phase is the first cycle after reset ends."""
    await RisingEdge(env.reset_signal)
    return await ApbPort(env).transfer(offset, value, setup_now=True)


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_dr13_start_during_init_walk(dut):
    env = maint_env(dut)
    await env.start()
    rng = env.rng
    line = env.build.line_of(30, 0x1100)
    env.preload(line, random_line_data(rng))
    env.up.write(line, random_line_data(rng), FULL_STRB)
    await env.drain()
    await env.quiesce()

    # Starts during the init walk
    command = command_value(OP_FLUSH, SCOPE_SLICE)
    first = cocotb.start_soon(write_in_first_cycle(env, REG_MAINT_CMD, command))
    await env.reset(wait_init=False)
    _, error, access = await first
    if error:
        env.fail("MAINT_CMD write in the first cycle after reset answered PSLVERR")
    if access != env.reset_release_cycle + 1:
        env.fail(f"the first-cycle write closed in cycle {access}, reset ended in {env.reset_release_cycle}")
    env.model.maint.init_walk = True
    env.model.write_reg(REG_MAINT_CMD, command)

    polls = 0
    retried = False
    while not await reg_read(env, 0x00C) & 1:
        await expect_reg(env, REG_MAINT_STATUS, "during the init walk: ")
        await expect_reg(env, REG_MAINT_CMD, "during the init walk: ")
        crl_cov.sample_maint("refused during init walk")
        polls += 1
        if not retried and env.cycle - env.reset_release_cycle > env.build.init_walk // 2:
            await reg_write(env, REG_MAINT_CMD, command_value(OP_CLEAN, SCOPE_PARTITION))
            retried = True
        if env.cycle - env.reset_release_cycle > env.build.init_walk + 400:
            env.fail("STATUS.INIT_DONE not set after the init walk")
    if not retried or polls < 4:
        env.fail(f"only {polls} polls during the init walk")
    env.model.maint.init_walk = False
    await expect_reg(env, REG_MAINT_STATUS, "after the init walk: ")

    # Starts after the walk
    await reg_write(env, REG_MAINT_STATUS, STATUS_REFUSED)
    run = await start_command(env, OP_FLUSH, SCOPE_SLICE)
    await expect_reg(env, REG_MAINT_STATUS, "flush after the init walk: ")
    await reg_write(env, REG_MAINT_CMD, command_value(OP_INVALIDATE, SCOPE_SLICE))
    await expect_reg(env, REG_MAINT_STATUS, "start while busy: ")
    crl_cov.sample_maint("refused while busy")
    await wait_done(env, run, walk_limit(env))
    await env.quiesce()
    check_writes(env, run)
    env.finish()


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_pending_fills_in_scope(dut):
    env = maint_env(dut)
    await env.start()
    user = user_bits(part=1, core=1)
    for round_index, op in enumerate((OP_FLUSH, OP_INVALIDATE)):
        written, read = fresh_lines(env, (300 + round_index) % env.build.sets, 2, 0x1400)

        # Fills held in memory while the command starts
        data = random_line_data(env.rng)
        env.model.serial_write(written, data, PARTIAL, user)
        read_outcome = env.model.serial_read(read, user)
        env.sb.use_model = False
        for line in (written, read):
            env.mem.hold(line)
        env.up.write(written, data, PARTIAL, ident=1, user=user)
        pending = env.up.read(read, ident=2, user=user)
        pending.expect_data = bytes(read_outcome.data)
        for line in (written, read):
            await env.wait_memory_read(line)
        run = await start_command(env, op, SCOPE_PARTITION, part=1)

        # The walk handles both lines only once their fills have landed.
        held_from = env.cycle
        while env.cycle - held_from < env.build.sets + 200:
            status = await reg_read(env, REG_MAINT_STATUS)
            if status & STATUS_DONE:
                env.fail(f"{run.name}: DONE while the fills of lines in scope are held")
        for line in (written, read):
            env.mem.release(line)
        await wait_done(env, run, walk_limit(env, 2))
        await env.quiesce()
        check_writes(env, run)
        await read_all(env, [written, read])
        await check_counters(env, (1,))
    env.finish()


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_invalidate_keeps_wbb_entries(dut):
    env = maint_env(dut)
    await env.start()
    user = user_bits(part=1, core=1)
    set_index = 500 % env.build.sets
    blockers = await fill_serial(env, set_index - 1, 16, user, 0x1500)
    full = await fill_serial(env, set_index, 16, user, 0x1500)
    newcomers = [fresh_lines(env, index, 1, 0x1580)[0] for index in (set_index - 1, set_index)]

    # Two victims in the WBB, the second one unsent behind the first
    env.mem.aw.pause = True
    for newcomer in newcomers:
        outcome = env.model.serial_read(newcomer, user)
        request = env.up.read(newcomer, ident=1, user=user)
        request.expect_data = bytes(outcome.data)
        await env.wait_request(request)
    victims = [blockers[0], full[0]]
    run = await start_command(env, OP_INVALIDATE, SCOPE_SLICE)
    await ClockCycles(env.clock, 100)
    env.mem.aw.pause = False

    def victims_written():
        for victim in victims:
            if victim in env.mem.writes_in_flight.values() or env.mem.data(victim) != env.model.memory[victim]:
                env.fail(f"{run.name}: DONE before the WBB entry of {victim:#x} was written")

    await wait_done(env, run, walk_limit(env), victims_written)
    await env.quiesce()
    await read_all(env, blockers + full + newcomers)
    await check_counters(env, (1,))
    env.finish()


# Clean, refill and eviction of one way with write-backs held
async def stall_write_backs(env, set_index, user, first_tag):
    """Evict a dirty line with AW stalled, so its entry holds the channel and later ones wait unsent."""
    full = await fill_serial(env, set_index, 16, user, first_tag)
    newcomer = fresh_lines(env, set_index, 1, first_tag + 0x40)[0]
    outcome = env.model.serial_read(newcomer, user)
    if outcome.victim != full[0]:
        env.fail(f"model victim {outcome.victim:#x}, the case needs {full[0]:#x}")
    env.sb.use_model = False
    env.mem.aw.pause = True
    request = env.up.read(newcomer, ident=1, user=user)
    request.expect_data = bytes(outcome.data)
    await env.wait_request(request)
    for _ in range(200):
        await RisingEdge(env.clock)
        if env.dut.m_axi_awvalid.value == 1 and int(env.dut.m_axi_awaddr.value) == full[0]:
            return
    env.fail(f"write-back of {full[0]:#x} not presented on AW within 200 cycles")


async def mr1_round(env, scope, set_index, visit_wait):
    owner = user_bits(part=0, core=0)
    other = user_bits(part=2, core=2)
    way = 3
    await reg_write(env, PART_CONFIG + PART_STRIDE * 2, 1 << way)

    # L dirty in way 3, three clean lines of partition 0 below it
    await fill_serial(env, set_index, way, owner, 0x1600, dirty=False)
    line = (await fill_serial(env, set_index, 1, owner, 0x1610))[0]
    if env.model.line_state(line)["way"] != way:
        env.fail(f"model placed {line:#x} in way {env.model.line_state(line)['way']}, the case needs {way}")
    await stall_write_backs(env, set_index + 1, user_bits(part=1, core=1), 0x1700)
    writes = len(env.mem.write_log)

    # Clean while the entry for L must wait unsent
    run = await start_command(env, OP_CLEAN, scope, set_index=set_index, way=way, part=0)
    cleaned = [data for written, data, _ in run.outcome.mem_writes if written == line]
    if len(cleaned) != 1 or env.model.line_state(line)["dirty"]:
        env.fail(f"model: the {run.name} does not write {line:#x} back and leave it clean")
    await ClockCycles(env.clock, visit_wait)

    # Partial write hit, then partition 2 evicts L from its only way
    data = random_line_data(env.rng)
    outcome = env.model.serial_write(line, data, PARTIAL, owner)
    if outcome.kind != "hit":
        env.fail(f"model: the partial write of {line:#x} is a {outcome.kind}, the case needs a hit")
    write = env.up.write(line, data, PARTIAL, ident=2, user=owner)
    await env.wait_request(write)
    newcomer = fresh_lines(env, set_index, 1, 0x1680)[0]
    outcome = env.model.serial_read(newcomer, other)
    evicted = [data for written, data, _ in outcome.mem_writes if written == line]
    if outcome.victim != line or len(evicted) != 1:
        env.fail(f"model: the miss of {newcomer:#x} by partition 2 does not evict dirty {line:#x}")
    miss = env.up.read(newcomer, ident=3, user=other)
    miss.expect_data = bytes(outcome.data)
    await env.wait_request(miss)

    # Read of L from the unsent entries
    latest = env.model.image(line)
    check = env.up.read(line, ident=4, user=owner)
    check.expect_data = latest
    await env.wait_request(check)

    env.mem.aw.pause = False
    await wait_done(env, run, walk_limit(env, 2))
    await env.quiesce()
    await check_cleaned_then_evicted(env, run, line, writes, cleaned + evicted)


async def check_cleaned_then_evicted(env, run, line, writes, expected):
    """Memory saw the cleaned line and then the evicted one, and equals the model's image."""
    history = [data for _, written, data, _ in env.mem.write_log[writes:] if written == line]
    if history != expected:
        env.fail(f"{run.name}: memory saw {len(history)} writes of {line:#x}, expected the cleaned line "
                 f"and then the evicted one with the partial write")
    for address in sorted(set(env.mem.lines) | set(env.model.memory)):
        if env.mem.data(address) != env.model.memory.get(address, bytes(LINE_BYTES)):
            env.fail(f"{run.name}: memory of {address:#x} differs from the model")
    env.sb.use_model = True
    await reg_write(env, PART_CONFIG + PART_STRIDE * 2, 0xFFFF)


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_mr1_clean_then_eviction_of_one_way(dut):
    env = maint_env(dut)
    await env.start()

    # No walk rate is specified. We give the line command 200 cycles and the partition command 16
    # cycles a set up to its set to visit L, before the write that must follow the visit.
    await mr1_round(env, SCOPE_LINE, 40, 200)
    set_index = 6
    await mr1_round(env, SCOPE_PARTITION, set_index, WALK_CYCLES_PER_SET * (set_index + 1) + 200)
    env.finish()


# Read of a line close behind the miss that evicts it, while its cleaned copy is being written
async def read_behind_eviction_round(env, set_index, gap):
    owner = user_bits(part=0, core=0)
    other = user_bits(part=2, core=2)
    way = 3
    await reg_write(env, PART_CONFIG + PART_STRIDE * 2, 1 << way)
    await fill_serial(env, set_index, way, owner, 0x1B00, dirty=False)
    line = (await fill_serial(env, set_index, 1, owner, 0x1B10))[0]
    if env.model.line_state(line)["way"] != way:
        env.fail(f"model placed {line:#x} in way {env.model.line_state(line)['way']}, the case needs {way}")
    writes = len(env.mem.write_log)

    # The clean's write-back of L is sent and its B held back
    env.mem.write_latency = 600
    run = await start_command(env, OP_CLEAN, SCOPE_LINE, set_index=set_index, way=way)
    cleaned = [data for written, data, _ in run.outcome.mem_writes if written == line]
    if len(cleaned) != 1:
        env.fail(f"model: the {run.name} does not write {line:#x} back")
    for _ in range(400):
        if line in env.mem.writes_in_flight.values():
            break
        await RisingEdge(env.clock)
    else:
        env.fail(f"{run.name}: write-back of {line:#x} not sent within 400 cycles")

    # Write hit, then partition 2 evicts L from its only way with the read of L gap cycles behind
    env.sb.use_model = False
    data = random_line_data(env.rng)
    outcome = env.model.serial_write(line, data, PARTIAL, owner)
    if outcome.kind != "hit":
        env.fail(f"model: the partial write of {line:#x} is a {outcome.kind}, the case needs a hit")
    await env.wait_request(env.up.write(line, data, PARTIAL, ident=2, user=owner))
    newcomer = fresh_lines(env, set_index, 1, 0x1B80)[0]
    outcome = env.model.serial_read(newcomer, other)
    evicted = [data for written, data, _ in outcome.mem_writes if written == line]
    if outcome.victim != line or len(evicted) != 1:
        env.fail(f"model: the miss of {newcomer:#x} by partition 2 does not evict dirty {line:#x}")
    if line not in env.mem.writes_in_flight.values():
        env.fail(f"{run.name}: B of the write-back of {line:#x} came before the miss, the case needs it held")
    miss = env.up.read(newcomer, ident=3, user=other)
    miss.expect_data = bytes(outcome.data)
    await ClockCycles(env.clock, gap)
    check = env.up.read(line, ident=4, user=owner)
    check.expect_data = env.model.image(line)
    await env.wait_request(miss)
    await env.wait_request(check)

    env.mem.write_latency = 6
    await wait_done(env, run, walk_limit(env, 2))
    await env.quiesce()
    await check_cleaned_then_evicted(env, run, line, writes, cleaned + evicted)


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_read_behind_eviction_of_cleaned_line(dut):
    env = maint_env(dut)
    await env.start()

    # We try several gaps, because the ingress timing decides which one puts the read's WBB
    # compare in the first cycle of the evicted line's new entry.
    for gap in range(1, 5):
        await read_behind_eviction_round(env, 60 + 4 * gap, gap)
    env.finish()


# Walk against a steady stream of reads
async def steady_reads(env, lines, user, stop, outstanding=8, ident_base=4):
    """Back-to-back reads cycling through lines until stop is set."""
    count = 0
    while not stop["now"]:
        while env.sb.outstanding() + len(env.up.sent_reads) >= outstanding:
            await RisingEdge(env.clock)
        env.up.read(lines[count % len(lines)], ident=ident_base + count % 4, user=user)
        count += 1
        await RisingEdge(env.clock)
    await env.drain()
    return count


async def walk_beside_stream(env, op, scope, stream, stream_user, part=0, limit=None):
    """Start a command under a read stream, wait for DONE within limit and stop the stream.

    Every line the stream and the command meet must be in the command's scope.
    """
    view = take_over(env, None, write_backs=True)
    stop = {"now": False}
    reads = cocotb.start_soon(steady_reads(env, stream, stream_user, stop))
    await ClockCycles(env.clock, 40)
    view.start(Command(op, scope, part=part), lambda line: True)
    run = await start_command(env, op, scope, part=part)
    await wait_done(env, run, limit or walk_limit(env, 64))
    view.complete()
    stop["now"] = True
    count = await reads
    await env.quiesce()
    if env.sb.checked < count:
        env.fail(f"{run.name}: only {env.sb.checked} of {count} stream reads were checked")
    return run


async def mr2_case(env, op, scope, misses):
    """Dirty lines of partition 1 in a target set and elsewhere, read by a steady stream into the set."""
    user = user_bits(part=1, core=1)
    target = env.build.sets // 3
    resident = await fill_serial(env, target, 12, user, 0x1800)
    elsewhere = []
    for set_index in spread_sets(env, 8, first=5):
        elsewhere += await fill_serial(env, set_index, 2, user, 0x1900)
    stream = fresh_lines(env, target, 48, 0x1A00) if misses else resident
    images = {line: env.model.image(line) for line in resident + elsewhere + stream}

    # Reads only, so every line keeps one value and memory must end with it.
    run = await walk_beside_stream(env, op, scope, stream, user, part=1)
    for line, image in images.items():
        if env.mem.data(line) != image:
            env.fail(f"{run.name}: memory of {line:#x} is not its last written value, "
                     f"{first_difference(image, env.mem.data(line))}")
    await read_all_racing(env, list(images))
    env.finish()


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_mr2_slice_flush_beside_hits(dut):
    env = maint_env(dut, latency=30)
    await env.start()
    await mr2_case(env, OP_FLUSH, SCOPE_SLICE, misses=False)


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_mr2_partition_clean_beside_hits(dut):
    env = maint_env(dut, latency=30)
    await env.start()
    await mr2_case(env, OP_CLEAN, SCOPE_PARTITION, misses=False)


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_mr2_partition_flush_beside_misses(dut):
    env = maint_env(dut, latency=30)
    await env.start()
    await mr2_case(env, OP_FLUSH, SCOPE_PARTITION, misses=True)


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_mr2_slice_clean_beside_misses(dut):
    env = maint_env(dut, latency=30)
    await env.start()
    await mr2_case(env, OP_CLEAN, SCOPE_SLICE, misses=True)


# Lookups in other sets while the walk writes the tags
async def mr5_case(env, op, scope, writes):
    """Partition 1 lines in scope, partition 2 hits and misses in other sets, checked by the data view."""
    owner = user_bits(part=1, core=1)
    walked = []
    for set_index in spread_sets(env, 16, first=2):
        walked += await fill_serial(env, set_index, 4, owner, 0x1C00)
    hits = []
    misses = []
    for set_index in spread_sets(env, 16, first=9):
        hits += await fill_serial(env, set_index, 6, user_bits(part=2, core=2), 0x1D00, dirty=False)
        misses += fresh_lines(env, set_index, 6, 0x1E00)

    # No set fills up, so nothing is evicted and the model's exact walk stays right for the lines
    # of partition 1, while the data view follows the racing traffic of partition 2.
    env.sb.use_model = True
    stop = {"now": False}
    actors = [(2, hits + misses, writes)]
    traffic = cocotb.start_soon(racing_traffic(env, env.rng, actors, stop, outstanding=16))
    await ClockCycles(env.clock, 40)
    run = await start_command(env, op, scope, part=1)
    await wait_done(env, run, walk_limit(env, len(walked)))
    stop["now"] = True
    await traffic
    await env.quiesce()
    for line in walked:
        if env.mem.data(line) != env.model.memory[line]:
            env.fail(f"{run.name}: memory of {line:#x} differs from the model, "
                     f"{first_difference(env.model.memory[line], env.mem.data(line))}")
    await read_all(env, walked)
    env.sb.use_model = True
    await read_all_racing(env, hits + misses)
    env.finish()


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_mr5_partition_flush_beside_lookups(dut):
    env = maint_env(dut, latency=30)
    await env.start()
    await mr5_case(env, OP_FLUSH, SCOPE_PARTITION, writes=True)


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_mr5_partition_invalidate_beside_lookups(dut):
    env = maint_env(dut, latency=30)
    await env.start()
    await mr5_case(env, OP_INVALIDATE, SCOPE_PARTITION, writes=True)


# Known weakness: a way refilled as its fill frees
async def refill_stream(env, set_index, first_tag, user, delay, stop):
    """Read misses to new lines of the set, each sent delay cycles after the previous fill beat is taken."""
    sent = 0
    while not stop["now"]:
        line = fresh_lines(env, set_index, 1, first_tag + sent)[0]
        fills = len(env.mem.fill_log)
        env.up.read(line, ident=sent % 4, user=user)
        sent += 1
        while len(env.mem.fill_log) == fills:
            await RisingEdge(env.clock)
        await FallingEdge(env.clock)
        if delay:
            await ClockCycles(env.clock, delay, rising=False)
    await env.drain()
    return sent


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_mr3_refilled_way_during_partition_flush(dut):
    env = maint_env(dut, latency=30)
    await env.start()
    user = user_bits(part=1, core=1)
    way = 5
    target = env.build.sets // 4
    dirty = []
    for set_index in spread_sets(env, 8, first=1):
        dirty += await fill_serial(env, set_index, 2, user, 0x2000)
    await reg_write(env, PART_CONFIG + PART_STRIDE * 1, 1 << way)
    env.sb.use_model = True

    # The stream keeps way 5 of the target set busy from before the start until DONE or the bound.
    for delay in (0, 1, 2):
        stop = {"now": False}
        reads = cocotb.start_soon(refill_stream(env, target, 0x10000 * (delay + 1), user, delay, stop))
        await ClockCycles(env.clock, 200)
        run = await start_command(env, OP_FLUSH, SCOPE_PARTITION, part=1)
        await wait_done(env, run, walk_limit(env, len(dirty)))
        stop["now"] = True
        sent = await reads
        await env.quiesce()
        if sent < 2:
            env.fail(f"{run.name}: the stream sent {sent} misses, the case needs a refill")
        for line in dirty:
            if env.mem.data(line) != env.model.memory[line]:
                env.fail(f"{run.name}: memory of {line:#x} differs from the model")
        dirty = []
    env.finish()


# WBB entries of the walk
REG_MAINT_VISITS = 0x10C
WALK_WBB_LIMIT = 4


async def writes_in_flight_peak(env, peak, stop):
    """Largest number of downstream writes waiting for their B, sampled every cycle."""
    while not stop["now"]:
        await RisingEdge(env.clock)
        peak["writes"] = max(peak["writes"], len(env.mem.writes_in_flight))


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_walk_holds_four_wbb_entries(dut):
    env = maint_env(dut)
    await env.start()
    rng = random.Random(env.build.seed * 41)

    # Six dirty lines of partition 1 in each of six sets, written back against slow B responses
    placed = Placed(env)
    sets = spread_sets(env, 6)
    per_set = 6
    spread(env, placed, [1], sets, per_set, rng, kinds=("write",))
    await placed.install()
    env.mem.write_latency = 300

    # Only the walk writes back while the slice is quiet, so every write in flight is one of its
    # entries
    peak = {"writes": 0}
    stop = {"now": False}
    watcher = cocotb.start_soon(writes_in_flight_peak(env, peak, stop))
    run = await run_idle(env, OP_FLUSH, SCOPE_PARTITION, part=1)
    stop["now"] = True
    await watcher
    if len(run.outcome.mem_writes) != per_set * len(sets):
        env.fail(f"model writes back {len(run.outcome.mem_writes)} lines, the case needs {per_set * len(sets)}")
    if peak["writes"] > WALK_WBB_LIMIT:
        env.fail(f"{run.name}: {peak['writes']} write-backs waited for their B at once, "
                 f"the walk may hold {WALK_WBB_LIMIT} WBB entries")
    if peak["writes"] < WALK_WBB_LIMIT:
        env.fail(f"{run.name}: at most {peak['writes']} write-backs in flight, the case needs the walk at its limit")

    # One write-back a pass, and at most 1 + 2R decided visits a set, each possibly replayed once
    visits = await reg_read(env, REG_MAINT_VISITS)
    least = env.build.sets + (per_set - 1) * len(sets)
    most = 2 * (env.build.sets - len(sets)) + 2 * (1 + 2 * per_set) * len(sets)
    env.record("maintenance ops of a six-set partition flush", visits, f"{least} to {most}", least <= visits <= most)
    if not least <= visits <= most:
        env.fail(f"{run.name}: MAINT_VISITS {visits}, the walk needs {least} and may send {most}")
    await read_all(env, [line for line, _, _ in placed.lines])
    env.finish()


async def dirty_eviction_stream(env, set_index, first_tag, user, stop, depth=8):
    """Full-line write misses to new lines of one set, depth at a time, each evicting a dirty line."""
    sent = 0
    waiting = []
    while not stop["now"]:
        line = fresh_lines(env, set_index, 1, first_tag + sent)[0]
        waiting.append(env.up.write(line, random_line_data(env.rng), FULL_STRB, ident=sent % 4, user=user))
        sent += 1
        if len(waiting) >= depth:
            await env.wait_request(waiting.pop(0), limit=20000)
    for request in waiting:
        await env.wait_request(request, limit=20000)
    return sent


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def test_flush_partition_at_its_wbb_cap(dut):
    env = maint_env(dut)
    await env.start()
    user = user_bits(part=1, core=1)
    stream_set = env.build.sets // 2

    # Partition 1 fills one set with dirty lines and keeps evicting them against slow B responses,
    # so it sits at its 12 WBB entries while its own flush runs
    dirty = await fill_serial(env, 1, 6, user, 0x3000)
    dirty += await fill_serial(env, stream_set, 16, user, 0x3100)
    env.mem.write_latency = 400
    env.sb.use_model = True
    peak = {"writes": 0}
    stop = {"now": False}
    watcher = cocotb.start_soon(writes_in_flight_peak(env, peak, stop))
    stream = cocotb.start_soon(dirty_eviction_stream(env, stream_set, 0x10000, user, stop))
    await ClockCycles(env.clock, 300)
    run = await start_command(env, OP_FLUSH, SCOPE_PARTITION, part=1)
    await wait_done(env, run, walk_limit(env, len(dirty)) + 12 * env.mem.write_latency)
    stop["now"] = True
    sent = await stream
    await watcher
    await env.quiesce()
    if peak["writes"] < 12:
        env.fail(f"{run.name}: at most {peak['writes']} writes in flight, the case needs partition 1 at its cap")
    if sent < 16:
        env.fail(f"{run.name}: the stream sent {sent} writes, the case needs it to outlast the set's dirty lines")
    for line in dirty:
        if env.mem.data(line) != env.model.memory[line]:
            env.fail(f"{run.name}: memory of {line:#x} differs from the model")
    env.finish()
