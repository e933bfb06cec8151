# Join partition placement, protection of join lines and release, against the model

import itertools
import os
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import crl_cov
from crl_env import FULL_STRB, Env, random_line_data, user_bits
from crl_serial import check_counters, check_register, serial_op
from test_partitions import configure, occupancy, preload_lines, settle

REG_BUILD = 0x008
REG_JOIN_CTRL = 0x014
PARTS = 16
WAYS = 16
PARTIAL = 0x00FF_0F00_F000_FF0F

# Join builds take one signature each from 0x200 up, and every other request stays below. The
# specification leaves open which partition indexes a join line's predictor counter, so no counter
# that a join line reads or trains is shared with another line.
JOIN_SIGNATURES = 0x200
SIGNATURE_LIMIT = 0x400

JOIN_BUILT = os.environ.get("CRL_JOIN", "1") == "1"


def join_test(built, **options):
    """Register a test only on the builds whose JOIN_EN matches."""

    def register(function):
        return cocotb.test(**options)(function) if built == JOIN_BUILT else function

    return register


class Requesters:
    def __init__(self, rng):
        self.rng = rng
        self.signatures = itertools.count(JOIN_SIGNATURES)

    def ordinary(self, part, **flags):
        return user_bits(part=part, core=part, signature=self.rng.randrange(JOIN_SIGNATURES), **flags)

    def join(self, part, **flags):
        signature = next(self.signatures)
        if signature >= SIGNATURE_LIMIT:
            raise RuntimeError("join-build signatures used up")
        return user_bits(part=part, core=part, signature=signature, join=True, **flags)


def is_join_build(user):
    return bool(user >> 24 & 1)


def expect(env, what, seen, wanted):
    if seen != wanted:
        env.fail(f"model: {what} is {seen}, the case needs {wanted}")


async def set_join(env, enable, part):
    value = part << 4 | int(enable)
    await env.reg_write(REG_JOIN_CTRL, value)
    env.model.write_reg(REG_JOIN_CTRL, value)
    return await check_register(env, REG_JOIN_CTRL)


def join_lines(env, line):
    """Lines of the join partition in the set of line, as the model holds them."""
    model = env.model
    if not model.join_enable:
        return set()
    return {way.line for way in model.tags[env.build.set_of(line)] if way.valid and way.owner == model.join_part}


def resident(env, line):
    return env.model.line_state(line) is not None


# One serialized request, with the model's placement checked against the join rules
async def request(env, kind, line, user, strb=FULL_STRB):
    model = env.model
    protected = join_lines(env, line)
    if kind == "read":
        outcome, _ = await serial_op(env, "read", line, user=user)
    else:
        outcome, _ = await serial_op(env, "write", line, random_line_data(env.rng), strb, user=user)

    if model.join_enable:
        join_ways = model.parts[model.join_part].way_mask
        if outcome.kind == "miss" and outcome.way is not None:
            in_join_way = bool(join_ways >> outcome.way & 1)
            owner = model.line_state(line)["owner"]
            if is_join_build(user) and (not in_join_way or owner != model.join_part):
                env.fail(f"model: join build of {line:#x} went to way {outcome.way}, owner {owner}")
            if not is_join_build(user) and in_join_way:
                env.fail(f"model: ordinary miss of {line:#x} took join way {outcome.way}")
        lost = protected - join_lines(env, line)
        if lost:
            env.fail(f"model: join lines {[hex(x) for x in sorted(lost)]} left the cache")

    if is_join_build(user) and model.join_enable:
        crl_cov.sample_join_outcome(outcome.kind)
        if outcome.victim is not None:
            crl_cov.sample_join("join build evicts ordinary line")
        if outcome.kind in ("noalloc", "dropped"):
            full_case = "prefetch" if outcome.kind == "dropped" else kind
            crl_cov.sample_join(f"join ways full {full_case}")
    return outcome


@join_test(True, timeout_time=200, timeout_unit="ms")
async def test_join_placement(dut):
    env = Env(dut)
    await env.start()
    await check_register(env, REG_BUILD)
    rng = random.Random(env.build.seed * 1000 + 31)
    who = Requesters(rng)
    join_part, join_ways = 9, 0xF000
    parts = [0, 1, 2, 3, 4, join_part]
    await configure(env, join_part, way_mask=join_ways)
    await configure(env, 2, way_mask=0xF0FF)
    await configure(env, 3, way_mask=0x0FFF)

    # Partition 1 fills a set with dirty lines before there is a join partition
    first = preload_lines(env, 6, range(0x100, 0x110))
    for line in first:
        await request(env, "write", line, who.ordinary(1))
    await set_join(env, True, join_part)

    # Join builds from four partitions push partition 1 out of the join ways
    builds = preload_lines(env, 6, range(0x200, 0x208))
    steps = [(2, "read", FULL_STRB), (3, "write", PARTIAL), (0, "read", FULL_STRB), (4, "write", FULL_STRB)]
    for line, (part, kind, strb) in zip(builds, steps):
        outcome = await request(env, kind, line, who.join(part), strb)
        expect(env, f"join build of {line:#x}", outcome.kind, "miss")
    expect(env, "join partition occupancy", env.model.occupancy[join_part], 4)
    await check_counters(env, parts)
    crl_cov.sample_join("join build allocation")

    # Join ways full of join lines, so later builds read or write memory without allocating
    steps = [(1, "read", FULL_STRB), (3, "write", PARTIAL), (2, "write", FULL_STRB)]
    for line, (part, kind, strb) in zip(builds[4:], steps):
        outcome = await request(env, kind, line, who.join(part), strb)
        expect(env, f"join build of {line:#x} with the join ways full", outcome.kind, "noalloc")
    outcome = await request(env, "read", builds[7], who.join(1, prefetch=True))
    expect(env, "join-build prefetch with the join ways full", outcome.kind, "dropped")
    outcome = await request(env, "read", builds[4], who.join(0))
    expect(env, "second join build of a line that was not allocated", outcome.kind, "noalloc")
    outcome = await request(env, "read", builds[0], who.join(3, prefetch=True))
    expect(env, "join-build prefetch of a join line", outcome.kind, "prefetch_hit")
    await check_counters(env, parts)

    # Ordinary traffic from every partition here, with hits on the join lines mixed in
    pool = first + preload_lines(env, 6, range(0x300, 0x318))
    for index in range(64):
        part = rng.choice(parts)
        kind = rng.choice(("read", "write", "write"))
        strb = rng.choice((FULL_STRB, PARTIAL))
        if index % 5 == 4:
            outcome = await request(env, kind, rng.choice(builds[:4]), who.ordinary(part), strb)
            expect(env, "ordinary request to a join line", outcome.kind, "hit")
            crl_cov.sample_join("ordinary hit on join line")
        else:
            await request(env, kind, rng.choice(pool), who.ordinary(part), strb)
    for line in builds[:4]:
        expect(env, f"join line {line:#x} after ordinary traffic", resident(env, line), True)
    await check_counters(env, parts)
    crl_cov.sample_join("join lines survive traffic")

    # A join build that hits an ordinary line leaves its owner alone
    target = next(line for line in pool if resident(env, line))
    owner = env.model.line_state(target)["owner"]
    outcome = await request(env, "write", target, who.join(0), PARTIAL)
    expect(env, "join build to an ordinary line", (outcome.kind, env.model.line_state(target)["owner"]),
           ("hit", owner))
    crl_cov.sample_join("join build hit on ordinary line")

    # The join partition's own maximum limits join builds
    capped = preload_lines(env, 7, range(0x400, 0x404))
    await configure(env, join_part, max_lines=env.model.occupancy[join_part] + 2)
    kinds = [(await request(env, "read", line, who.join(part))).kind for line, part in zip(capped, (1, 2, 3, 4))]
    expect(env, "join builds against the join partition's maximum", kinds, ["miss", "miss", "noalloc", "noalloc"])
    await configure(env, join_part, max_lines=env.build.sets * WAYS)
    crl_cov.sample_join("join maximum occupancy")

    # A requester at its own maximum still builds, because the line is the join partition's
    await configure(env, 4, max_lines=0)
    outcome = await request(env, "read", capped[2], who.ordinary(4))
    expect(env, "ordinary miss of partition 4 at its maximum", outcome.kind, "noalloc")
    outcome = await request(env, "write", capped[2], who.join(4))
    expect(env, "join build of partition 4 at its maximum", outcome.kind, "miss")
    await configure(env, 4, max_lines=env.build.sets * WAYS)
    crl_cov.sample_join("requester at its maximum")

    # Everything back, join lines still hitting
    for line in builds + capped + pool:
        await request(env, "read", line, who.ordinary(0))
    for line in builds[:4] + capped[:3]:
        expect(env, f"join line {line:#x} at the end", resident(env, line), True)
    await check_counters(env, parts)
    env.finish()


@join_test(True, timeout_time=200, timeout_unit="ms")
async def test_join_lines_survive_every_partition(dut):
    env = Env(dut)
    await env.start()
    rng = random.Random(env.build.seed * 1000 + 37)
    who = Requesters(rng)
    join_part, join_ways = 4, 0x0330
    await configure(env, join_part, way_mask=join_ways)
    await configure(env, 7, way_mask=join_ways | 0x0001)
    await configure(env, 11, way_mask=join_ways)
    await configure(env, 13, way_mask=0x0F0F)
    await set_join(env, True, join_part)

    # Every join way of one set, and one join way of another
    full_set, sparse_set = 12, 13
    joined = preload_lines(env, full_set, range(0x500, 0x504)) + preload_lines(env, sparse_set, (0x500,))
    for index, line in enumerate(joined):
        kind, strb = (("read", FULL_STRB), ("write", FULL_STRB), ("write", PARTIAL))[index % 3]
        outcome = await request(env, kind, line, who.join((5 * index + 1) % PARTS), strb)
        expect(env, f"join build of {line:#x}", outcome.kind, "miss")

    # Misses, write hits and reads from all sixteen partitions into both sets
    pools = {set_index: preload_lines(env, set_index, range(0x600, 0x614)) for set_index in (full_set, sparse_set)}
    for _ in range(3):
        for part in range(PARTS):
            for _ in range(2):
                kind = rng.choice(("read", "write", "write"))
                strb = rng.choice((FULL_STRB, PARTIAL))
                line = rng.choice(joined) if rng.random() < 0.15 else rng.choice(pools[rng.choice((full_set, sparse_set))])
                await request(env, kind, line, who.ordinary(part), strb)
    for line in joined:
        expect(env, f"join line {line:#x} after traffic from every partition", resident(env, line), True)
    await check_counters(env, range(PARTS))
    crl_cov.sample_join("every partition skips join ways")

    # The three join ways left empty are still there for join builds
    late = preload_lines(env, sparse_set, range(0x700, 0x704))
    kinds = [(await request(env, "write", line, who.join(part), PARTIAL)).kind for line, part in zip(late, (0, 7, 11, 15))]
    expect(env, "join builds into the sparse set", kinds, ["miss", "miss", "miss", "noalloc"])
    crl_cov.sample_join("empty join ways kept")

    for line in joined + late:
        await request(env, "read", line, who.ordinary(rng.randrange(PARTS)))
    for pool in pools.values():
        for line in pool:
            await request(env, "read", line, who.ordinary(0))
    await check_counters(env, range(PARTS))
    env.finish()


class JoinWatch:
    """Polls the join partition's occupancy and the memory traffic of lines known to be join lines."""

    def __init__(self, env, part, capacity):
        self.env = env
        self.part = part
        self.capacity = capacity
        self.last = 0
        self.samples = 0
        self.protected = set()
        self.reads_seen = 0
        self.writes_seen = 0
        self.task = cocotb.start_soon(self._run())

    def protect(self, lines):
        self.protected = set(lines)
        self.reads_seen = len(self.env.mem.read_log)
        self.writes_seen = len(self.env.mem.write_log)

    async def _run(self):
        env = self.env
        while True:
            seen = await occupancy(env, self.part)

            # Only allocations run, and none may evict a join line, so the count never falls.
            if seen < self.last:
                env.fail(f"join partition occupancy fell from {self.last} to {seen}")
            if seen > self.capacity:
                env.fail(f"join partition occupancy {seen}, more than its {self.capacity} join ways")
            self.last = seen
            self.samples += 1
            self.check_memory()

    def check_memory(self):
        env = self.env
        for _, line, _ in env.mem.read_log[self.reads_seen:]:
            if line in self.protected:
                env.fail(f"memory read of join line {line:#x}, so it was evicted")
        for _, line, _, _ in env.mem.write_log[self.writes_seen:]:
            if line in self.protected:
                env.fail(f"memory write of join line {line:#x}, so it was evicted")
        self.reads_seen = len(env.mem.read_log)
        self.writes_seen = len(env.mem.write_log)

    def stop(self):
        self.task.cancel()
        self.check_memory()
        if not self.samples:
            self.env.fail("join occupancy watch took no sample")


async def random_traffic(env, rng, count, choose):
    for _ in range(count):
        while env.sb.outstanding() + len(env.up.sent_reads) + len(env.up.sent_writes) >= 24:
            await RisingEdge(env.clock)
        kind, line, user, strb = choose()
        if kind == "read":
            env.up.read(line, rng.randrange(8), user)
        else:
            env.up.write(line, random_line_data(rng), strb, rng.randrange(8), user)
        if rng.random() < 0.2:
            await ClockCycles(env.clock, rng.randrange(1, 4))


async def cached_lines(env, rng, lines):
    """Join-build reads one at a time, with the join ways full. Only a line not cached reads memory."""
    found = set()
    for line in lines:
        before = len(env.mem.read_log)
        user = user_bits(part=rng.randrange(4), signature=rng.randrange(JOIN_SIGNATURES, SIGNATURE_LIMIT), join=True)
        await env.wait_request(env.up.read(line, rng.randrange(8), user))
        await env.quiesce()
        if all(logged != line for _, logged, _ in env.mem.read_log[before:]):
            found.add(line)
    return found


@join_test(True, timeout_time=300, timeout_unit="ms")
async def test_random_join_invariant(dut):
    env = Env(dut, latency=30)
    await env.start()
    rng = random.Random(env.build.seed * 1000 + 41)
    join_part, join_ways = 6, 0x0F00
    join_width = bin(join_ways).count("1")
    await configure(env, join_part, way_mask=join_ways)
    await configure(env, 1, way_mask=0x0FF0)
    await configure(env, 2, way_mask=0xFF00)
    await configure(env, 3, way_mask=0x00FF)
    await set_join(env, True, join_part)
    env.up.set_backpressure(rng, 0.2)
    env.mem.set_backpressure(rng, 0.2)

    # Join builds use their own lines, eight per set, and ordinary requests never touch those
    # that did not allocate, so every cached one of them is a join line.
    sets = rng.sample(range(env.build.sets), 3)
    capacity = join_width * len(sets)
    join_pool = [env.build.line_of(set_index, 0x8000 + index) for set_index in sets for index in range(8)]
    pools = {part: [env.build.line_of(sets[index % 3], 0x1000 * (part + 1) + index) for index in range(size)]
             for part, size in ((0, 24), (1, 16), (2, 12), (3, 16))}
    for line in join_pool + [line for pool in pools.values() for line in pool]:
        env.preload(line, random_line_data(rng))
    written = set()

    def pick(part, line, join=False):
        low, high = (JOIN_SIGNATURES, SIGNATURE_LIMIT) if join else (0, JOIN_SIGNATURES)
        user = user_bits(part=part, core=part, signature=rng.randrange(low, high), join=join)
        choice = rng.random()
        if choice < 0.4:
            return "read", line, user, FULL_STRB
        if choice < 0.5:
            return "read", line, user | user_bits(prefetch=True), FULL_STRB
        written.add(line)
        return "write", line, user, FULL_STRB if choice < 0.75 else PARTIAL

    def phase_one():
        part = rng.randrange(4)
        if rng.random() < 0.35:
            return pick(part, rng.choice(join_pool), join=True)
        return pick(part, rng.choice(pools[part]))

    # Fill the join ways under traffic, watching the join partition's occupancy
    watch = JoinWatch(env, join_part, capacity)
    issued = 0
    while issued < 300 or watch.last < capacity:
        if issued >= 900:
            env.fail(f"join partition holds {watch.last} lines after {issued} requests, {capacity} join ways")
        await random_traffic(env, rng, 50, phase_one)
        issued += 50
    await settle(env)
    seen = await occupancy(env, join_part)
    if seen != capacity:
        env.fail(f"join partition occupancy {seen} after filling, expected {capacity}")
    cached = await cached_lines(env, rng, join_pool)
    if len(cached) != capacity or any(sum(env.build.set_of(line) == s for line in cached) != join_width for s in sets):
        env.fail(f"{len(cached)} join-build lines cached, expected {join_width} in each of the sets {sets}")

    # Join ways full: ordinary traffic, hits on join lines and join builds that cannot allocate
    watch.protect(cached)
    spare = [line for line in join_pool if line not in cached]
    others = [line for pool in pools.values() for line in pool]

    def phase_two():
        part = rng.randrange(4)
        choice = rng.random()
        if choice < 0.15:
            return pick(part, rng.choice(spare), join=True)
        if choice < 0.25:
            return pick(part, rng.choice(others), join=True)
        if choice < 0.4:
            return pick(part, rng.choice(sorted(cached)))
        return pick(part, rng.choice(pools[part]))

    await random_traffic(env, rng, 450, phase_two)
    await settle(env)
    seen = await occupancy(env, join_part)
    if seen != capacity:
        env.fail(f"join partition occupancy {seen} after ordinary traffic, expected {capacity}")
    after = await cached_lines(env, rng, join_pool)
    if after != cached:
        env.fail(f"cached join-build lines changed: lost {[hex(x) for x in sorted(cached - after)]}, "
                 f"gained {[hex(x) for x in sorted(after - cached)]}")
    watch.stop()
    dut._log.info("join occupancy samples %d", watch.samples)
    crl_cov.sample_join("random join invariant")

    # Read back what was written, the join-build lines through the probe above
    env.up.set_backpressure(rng, 0)
    env.mem.set_backpressure(rng, 0)
    for index, line in enumerate(sorted(written - set(join_pool))):
        env.up.read(line, index % 8, user_bits())
        if index % 16 == 15:
            await env.drain()
    await settle(env)
    env.finish()


@join_test(True, timeout_time=200, timeout_unit="ms")
async def test_join_disable_and_enable(dut):
    env = Env(dut)
    await env.start()
    rng = random.Random(env.build.seed * 1000 + 43)
    who = Requesters(rng)
    join_part, join_ways = 5, 0x000F
    parts = [1, 2, 3, join_part]
    await configure(env, join_part, way_mask=join_ways)
    await configure(env, 2, way_mask=0x00FF)
    await set_join(env, True, join_part)

    # Four join lines, three of them dirty, then partition 1 churns the other twelve ways
    set_index = 21
    joined = preload_lines(env, set_index, range(0x800, 0x804))
    steps = [(1, "write", FULL_STRB), (2, "write", PARTIAL), (3, "read", FULL_STRB), (join_part, "write", FULL_STRB)]
    for line, (part, kind, strb) in zip(joined, steps):
        outcome = await request(env, kind, line, who.join(part), strb)
        expect(env, f"join build of {line:#x}", outcome.kind, "miss")
    others = iter(preload_lines(env, set_index, range(0x900, 0x940)))
    for line in itertools.islice(others, 18):
        await request(env, "write", line, who.ordinary(1))
    await check_counters(env, parts)

    # With ENABLE clear they are ordinary lines of partition 5, which partition 1 may evict. Its
    # own lines go in distant, so it reuses each one to keep the next miss off it.
    value = await set_join(env, False, join_part)
    expect(env, "JOIN_CTRL with ENABLE clear", value, join_part << 4)
    for way in env.model.tags[set_index]:
        if way.valid and way.owner == 1:
            await request(env, "read", way.line, who.ordinary(1))
    for line in others:
        if not any(resident(env, old) for old in joined):
            break
        await request(env, "write", line, who.ordinary(1))
        await request(env, "read", line, who.ordinary(1))
    else:
        env.fail("model: partition 5's lines never left the set")
    expect(env, "partition 5 occupancy", env.model.occupancy[join_part], 0)
    await check_counters(env, parts)
    crl_cov.sample_join("disable releases join lines")

    # The join-build flag means nothing while ENABLE is clear
    plain = preload_lines(env, set_index, range(0xA00, 0xA04))
    for line, part in zip(plain, (2, join_part, join_part, join_part)):
        outcome = await request(env, "write", line, who.join(part), FULL_STRB)
        state = env.model.line_state(line)
        expect(env, f"flagged write of partition {part} while disabled", (outcome.kind, state["owner"]), ("miss", part))
        if part == join_part:
            expect(env, f"way of {line:#x}", bool(join_ways >> state["way"] & 1), True)
        await request(env, "read", line, who.ordinary(part))
    crl_cov.sample_join("join build ignored while disabled")

    # Enabling again makes partition 5's lines join lines, whatever allocated them
    await set_join(env, True, join_part)
    for line in itertools.islice(others, 12):
        await request(env, "write", line, who.ordinary(1))
    for line in plain[1:]:
        expect(env, f"partition 5 line {line:#x} after enabling", resident(env, line), True)
    late = preload_lines(env, set_index, range(0xB00, 0xB02))
    kinds = [(await request(env, "read", line, who.join(3))).kind for line in late]
    expect(env, "join builds after enabling again", kinds, ["miss", "noalloc"])
    await check_counters(env, parts)
    crl_cov.sample_join("enable protects partition lines")

    for line in joined + plain + late:
        await request(env, "read", line, who.ordinary(1))
    await check_counters(env, parts)
    env.finish()


@join_test(False, timeout_time=100, timeout_unit="ms")
async def test_join_build_ignored_without_join(dut):
    env = Env(dut)
    await env.start()
    await check_register(env, REG_BUILD)
    who = Requesters(random.Random(env.build.seed * 1000 + 47))
    join_part = 9
    await configure(env, join_part, way_mask=0xF000)
    await configure(env, 2, way_mask=0x00FF)
    value = await set_join(env, True, join_part)
    expect(env, "JOIN_CTRL after writing ENABLE", value, join_part << 4)

    # Flagged requests allocate in their own partition's ways as ordinary requests
    set_index = 9
    flagged = preload_lines(env, set_index, range(0xA00, 0xA06))
    for index, (line, part) in enumerate(zip(flagged, (1, 2, join_part, 2, 1, join_part))):
        kind = "read" if index % 2 else "write"
        outcome = await request(env, kind, line, who.join(part))
        owner = env.model.line_state(line)["owner"]
        expect(env, f"flagged {kind} of partition {part}", (outcome.kind, owner), ("miss", part))
    await check_counters(env, [1, 2, join_part])

    # Partition 1 evicts them like any other line
    for line in preload_lines(env, set_index, range(0xB00, 0xB30)):
        if not any(resident(env, old) for old in flagged):
            break
        await request(env, "write", line, who.ordinary(1))
    else:
        env.fail("model: the flagged lines never left the set")
    await check_counters(env, [1, 2, join_part])
    crl_cov.sample_join("join build ignored without join")
    env.finish()
