# Prefetch feedback counts, levels and throttle sideband against the model

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.apb.constants import APBSlvErr

import crl_cov
from crl_env import FULL_STRB, OKAY, SLVERR, Env, random_line_data, user_bits
from crl_serial import serial_op

REG_FB_INTERVAL = 0x600
REG_FB_ACCURACY_LOW = 0x604
REG_FB_ACCURACY_HIGH = 0x608
REG_FB_LATE_HIGH = 0x60C
REG_FB_POLLUTION_HIGH = 0x610
REG_FB_MIN_LEVEL = 0x614
REG_FB_LEVEL = 0x640
REG_FB_COUNTS = 0x700
COUNT_NAMES = ("fills", "used", "late", "pollution")
CORES = 16
LEVEL_MAX = 7
STROBE_DELAY = 21
TARGET_INTERVALS = 2

# Room left before an interval end for one serialized request, in cycles. A request that still
# straddles an end fails the test rather than being counted in the wrong interval.
OP_MARGIN = 400


class Sideband:
    """Watches the throttle outputs and the APB writes of FB_INTERVAL on one cycle count."""

    def __init__(self, env):
        self.env = env
        self.cycle = 0
        self.strobes = []
        self.interval_writes = []
        self.stray_changes = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        last = None
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if dut.rst_n.value != 1:
                last = None
                continue
            level = int(dut.throttle_level.value)
            if dut.throttle_valid.value == 1:
                self.strobes.append((self.cycle, level))
            elif last is not None and level != last:
                self.stray_changes.append((self.cycle, last, level))
            last = level
            access = (dut.apb_psel.value == 1 and dut.apb_penable.value == 1 and dut.apb_pwrite.value == 1
                      and dut.apb_pready.value == 1)
            if access and int(dut.apb_paddr.value) & 0xFFC == REG_FB_INTERVAL:
                self.interval_writes.append((self.cycle, int(dut.apb_pwdata.value)))


class Intervals:
    """Keeps serialized traffic inside intervals and checks every interval end."""

    def __init__(self, env, sideband, length, cores):
        self.env = env
        self.sideband = sideband
        self.length = length
        self.cores = cores
        self.start = None
        self.ends = 0
        self.history = []

    async def begin(self):
        await set_register(self.env, REG_FB_INTERVAL, self.length)
        await ClockCycles(self.env.clock, 2)
        if not self.sideband.interval_writes:
            self.env.fail("the monitor saw no APB write of FB_INTERVAL")
        self.start = self.sideband.interval_writes[-1][0]

    def end_of(self, index):
        return self.start + index * self.length

    async def room(self, margin=OP_MARGIN):
        """Wait past the coming interval end unless the next request fits before it."""
        if self.sideband.cycle + margin >= self.end_of(self.ends + 1):
            await self.close()

    async def close(self):
        env = self.env
        index = self.ends + 1
        expected = self.end_of(index) + STROBE_DELAY
        while self.sideband.cycle < expected + 4:
            await RisingEdge(env.clock)
        self.ends = index
        strobes = self.sideband.strobes
        if not env.build.feedback:
            if strobes:
                env.fail(f"throttle strobe at cycle {strobes[0][0]} in a build without feedback")
            await check_levels(env, self.cores)
            return
        if len(strobes) != index:
            env.fail(f"{len(strobes)} throttle strobes by cycle {self.sideband.cycle}, expected {index}, "
                     f"the last one {STROBE_DELAY} cycles after the end of interval {index} (cycle {expected})")
        cycle, bits = strobes[-1]
        if cycle != expected:
            env.fail(f"strobe of interval {index} in cycle {cycle}, expected {expected}")
        levels = env.model.end_interval()
        if bits != env.model.throttle_levels:
            env.fail(f"interval {index}: sideband levels {format_levels(bits)}, model {levels}")
        rules = env.model.feedback_unit.rules
        self.history.append((cycle, list(levels), {core: rules[core] for core in self.cores}))
        for core in self.cores:
            crl_cov.sample_level_rule(rules[core])
        crl_cov.sample_feedback("strobe")
        await check_levels(env, self.cores)

    async def op(self, coroutine_function, *args, **kwargs):
        await self.room()
        before = self.sideband.cycle
        result = await coroutine_function(*args, **kwargs)
        if self.sideband.cycle >= self.end_of(self.ends + 1):
            self.env.fail(f"a request from cycle {before} ran past the interval end at "
                          f"{self.end_of(self.ends + 1)}, raise the margin")
        return result


def format_levels(bits):
    return [bits >> (3 * core) & 7 for core in range(CORES)]


async def set_register(env, offset, value):
    try:
        await env.reg_write(offset, value)
        seen = await env.reg_read(offset)
    except APBSlvErr:
        env.fail(f"PSLVERR on an access to feedback register {offset:#05x}")
    env.model.write_reg(offset, value)
    if seen != env.model.read_reg(offset):
        env.fail(f"register {offset:#05x} reads {seen:#x} after writing {value:#x}, "
                 f"model says {env.model.read_reg(offset):#x}")


async def check_levels(env, cores):
    for core in range(CORES):
        seen = await env.reg_read(REG_FB_LEVEL + 4 * core)
        expected = env.model.read_reg(REG_FB_LEVEL + 4 * core)
        if seen != expected:
            env.fail(f"FB_LEVEL of core {core} reads {seen}, model says {expected}")
    for core in cores:
        for index, name in enumerate(COUNT_NAMES):
            offset = REG_FB_COUNTS + 0x10 * core + 4 * index
            seen = await env.reg_read(offset)
            expected = env.model.read_reg(offset)
            if seen != expected:
                env.fail(f"FB_{name.upper()} of core {core} reads {seen}, model says {expected}")
    bits = int(env.dut.throttle_level.value)
    if bits != env.model.throttle_levels:
        env.fail(f"sideband levels {format_levels(bits)}, model {format_levels(env.model.throttle_levels)}")


def core_user(core, prefetch=False, signature=0):
    return user_bits(part=core, core=core, signature=signature, prefetch=prefetch)


def set_lines(env, set_index, tags):
    lines = []
    for tag in tags:
        line = env.build.line_of(set_index, tag)
        env.preload(line, random_line_data(env.rng))
        lines.append(line)
    return lines


async def late_prefetch(env, line, prefetcher, demander):
    """A prefetch whose fill is held while a demand read merges into it."""
    env.sb.use_model = False
    reads = len(env.mem.read_log)
    writes = len(env.mem.write_log)
    env.mem.hold(line)
    env.model.hold_fill(line)
    outcomes = []
    requests = []
    for ident, user in ((1, prefetcher), (2, demander)):
        outcome = env.model.serial_read(line, user)
        request = env.up.read(line, ident, user)
        request.expect_data = bytes(outcome.data)
        request.expect_resp = OKAY if outcome.resp == "OKAY" else SLVERR
        outcomes.append(outcome)
        requests.append(request)
        if ident == 1:
            await env.wait_memory_read(line)
            await env.wait_request(request)

    # The demand has merged long before the fill is let go.
    await ClockCycles(env.clock, 16)
    env.mem.release(line)
    env.model.release_fill(line)
    await env.wait_request(requests[1])
    await env.quiesce()

    expected_reads = sorted(read for outcome in outcomes for read in outcome.mem_reads)
    seen_reads = sorted(read for _, read, _ in env.mem.read_log[reads:])
    if seen_reads != expected_reads:
        env.fail(f"late prefetch of {line:#x}: memory reads {[hex(x) for x in seen_reads]}, "
                 f"model says {[hex(x) for x in expected_reads]}")
    expected_writes = sorted((victim, strb) for outcome in outcomes for victim, _, strb in outcome.mem_writes)
    seen_writes = sorted((victim, strb) for _, victim, _, strb in env.mem.write_log[writes:])
    if seen_writes != expected_writes:
        env.fail(f"late prefetch of {line:#x}: memory writes differ from the model")
    if [outcome.kind for outcome in outcomes] != ["miss", "miss"]:
        env.fail(f"model: late prefetch outcomes {[outcome.kind for outcome in outcomes]}")


async def program(env, **settings):
    offsets = {"accuracy_low": REG_FB_ACCURACY_LOW, "accuracy_high": REG_FB_ACCURACY_HIGH,
               "late_high": REG_FB_LATE_HIGH, "pollution_high": REG_FB_POLLUTION_HIGH,
               "min_level": REG_FB_MIN_LEVEL}
    for name, value in settings.items():
        await set_register(env, offsets[name], value)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_feedback_counts_and_levels(dut):
    env = Env(dut)
    await env.start()
    sideband = Sideband(env)
    feedback = env.build.feedback
    accurate, useless, polluter, late, idle = 1, 2, 3, 4, 5
    cores = [accurate, useless, polluter, late, idle]
    await program(env, accuracy_low=40, accuracy_high=70, late_high=20, pollution_high=25, min_level=1)
    intervals = Intervals(env, sideband, 5000, cores)
    await intervals.begin()

    # The polluting core owns a full set, so each of its prefetches pushes out one of its lines.
    polluted_set = set_lines(env, 60, range(0x600, 0x610))
    for line in polluted_set:
        await intervals.op(serial_op, env, "write", line, random_line_data(env.rng), FULL_STRB,
                           user=core_user(polluter))

    tag = 0x700
    for round_index in range(4):
        # Accurate core: every prefetch is used by a later demand read.
        for _ in range(3):
            line = set_lines(env, 61 + round_index % 4, (tag,))[0]
            tag += 1
            await intervals.op(serial_op, env, "read", line, user=core_user(accurate, prefetch=True))
            await intervals.op(serial_op, env, "read", line, user=core_user(accurate))

        # Useless core: prefetches nobody asks for, and from the second round a few used ones.
        for step in range(4):
            line = set_lines(env, 70 + step, (tag,))[0]
            tag += 1
            await intervals.op(serial_op, env, "read", line, user=core_user(useless, prefetch=True))
            if round_index and step == 0:
                await intervals.op(serial_op, env, "read", line, user=core_user(useless))

        # Polluting core: its prefetch evicts a line that it then misses on.
        prefetched = set_lines(env, 60, (tag,))[0]
        tag += 1
        outcome, _ = await intervals.op(serial_op, env, "read", prefetched, user=core_user(polluter, prefetch=True))
        await intervals.op(serial_op, env, "read", prefetched, user=core_user(polluter))
        if outcome.victim is not None:
            await intervals.op(serial_op, env, "read", outcome.victim, user=core_user(polluter))
            crl_cov.sample_feedback("pollution")

        # Late core: unused prefetches drop it to the minimum first, then demand reads of
        # another core merge into its prefetches in flight and it climbs one level a round.
        for _ in range(2):
            line = set_lines(env, 80 + round_index, (tag,))[0]
            tag += 1
            if not round_index:
                await intervals.op(serial_op, env, "read", line, user=core_user(late, prefetch=True))
                continue
            await intervals.room(OP_MARGIN + 200)
            before = intervals.ends
            await late_prefetch(env, line, core_user(late, prefetch=True), core_user(idle))
            if intervals.sideband.cycle >= intervals.end_of(before + 1):
                env.fail("a late prefetch ran past the interval end, raise the margin")
            await intervals.op(serial_op, env, "read", line, user=core_user(idle))
            crl_cov.sample_feedback("late")

        # Close the interval after every round, so each round is one evaluation.
        await intervals.close()
        crl_cov.sample_feedback("levels")

    if feedback:
        dut._log.info("levels after each interval: %s", [levels[:6] for _, levels, _ in intervals.history])
        rules = {rule for _, _, decided in intervals.history for rule in decided.values()}
        if rules != {"no fills", "low accuracy", "step up", "step down", "hold"}:
            env.fail(f"model: the rounds applied only the rules {sorted(rules)}")
        final = [env.model.feedback_unit.levels[core] for core in cores]
        if final != [7, 1, 3, 4, 7]:
            env.fail(f"model: final levels {final} of cores {cores}, the rounds work out to [7, 1, 3, 4, 7]")
    if sideband.stray_changes:
        env.fail(f"sideband levels changed without a strobe: {sideband.stray_changes[:3]}")
    env.finish()


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_low_accuracy_reaches_minimum(dut):
    env = Env(dut)
    await env.start()
    sideband = Sideband(env)
    feedback = env.build.feedback
    core = 6
    length = 3000
    await program(env, min_level=0)
    intervals = Intervals(env, sideband, length, [core])
    await intervals.begin()

    tag = 0x800
    set_index = 100

    async def prefetch(used):
        nonlocal tag, set_index
        line = set_lines(env, set_index, (tag,))[0]
        tag += 1
        set_index = 100 + (set_index - 99) % 64
        await intervals.op(serial_op, env, "read", line, user=core_user(core, prefetch=True))
        if used:
            await intervals.op(serial_op, env, "read", line, user=core_user(core))

    # One whole interval of accurate prefetching keeps the core at the top level.
    while intervals.ends < 1:
        await prefetch(used=True)
    if feedback and env.model.feedback_unit.levels[core] != LEVEL_MAX:
        env.fail(f"model: core {core} left the top level while its prefetches were all used")

    # The accuracy falls about 60% into the second interval.
    while sideband.cycle < intervals.end_of(1) + length * 6 // 10:
        await prefetch(used=True)
    fall = sideband.cycle
    reached = None
    while intervals.ends < 4:
        await prefetch(used=False)
        if feedback and reached is None and env.model.feedback_unit.levels[core] == 0:
            reached = intervals.history[-1][0]
            break

    if not feedback:
        # Without feedback the strobe never fires and the level stays at the top.
        if sideband.strobes:
            env.fail("throttle strobe in a build without feedback")
        crl_cov.sample_feedback("no feedback")
        env.finish()
        return

    if reached is None:
        env.fail(f"core {core} never reached the minimum level, levels {intervals.history}")
    taken = (reached - fall) / length
    passed = taken <= TARGET_INTERVALS
    dut._log.info("low accuracy at cycle %d, minimum level on the sideband at cycle %d, %.2f intervals "
                  "(target %d)", fall, reached, taken, TARGET_INTERVALS)
    env.record("low accuracy to minimum level, intervals", round(taken, 2), f"<= {TARGET_INTERVALS}", passed)
    crl_cov.sample_feedback("minimum within two intervals")
    env.finish()
    if not passed:
        env.fail(f"minimum level reached {taken:.2f} intervals after the accuracy fell, "
                 f"target {TARGET_INTERVALS}")
