# Partition way masks, occupancy limits, MSHR reservations and stash placement

import random
from collections import namedtuple

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import crl_cov
from crl_env import FULL_STRB, OKAY, Env, random_line_data, user_bits
from crl_serial import check_counters, serial_op

PART_CONFIG = 0x200
PART_COUNTERS = 0x400
PART_STRIDE = 0x20
OCCUPANCY = 0x10
REG_STASH_PART = 0x010
CONFIG_FIELDS = {"way_mask": 0x00, "min_lines": 0x04, "max_lines": 0x08, "mshr_reserve": 0x0C, "weight": 0x10}
PARTIAL = 0x0F0F_0000_FFFF_00F0

# Read tracker limits from the specification's outstanding-request rules
TRACKER_ENTRIES = 128
TRACKER_GUARANTEE = 4
PARTS = 16

Actor = namedtuple("Actor", "part pool stash")


# Configuration through APB, mirrored into the model
async def configure(env, part, **fields):
    for name, value in fields.items():
        offset = PART_CONFIG + PART_STRIDE * part + CONFIG_FIELDS[name]
        await env.reg_write(offset, value)
        env.model.write_reg(offset, value)
        seen = await env.reg_read(offset)
        expected = env.model.read_reg(offset)
        if seen != expected:
            env.fail(f"partition {part} {name} reads {seen:#x} after writing {value:#x}, model says {expected:#x}")


async def set_stash_part(env, part):
    await env.reg_write(REG_STASH_PART, part)
    env.model.write_reg(REG_STASH_PART, part)
    seen = await env.reg_read(REG_STASH_PART)
    if seen != env.model.read_reg(REG_STASH_PART):
        env.fail(f"STASH_PART reads {seen:#x} after writing {part}")


async def occupancy(env, part):
    return await env.reg_read(PART_COUNTERS + PART_STRIDE * part + OCCUPANCY)


class OccupancyWatch:
    """Polls occupancy registers and checks them against the model's limits."""

    def __init__(self, env, parts):
        self.env = env
        self.parts = parts
        self.last = {}
        self.peak = {}
        self.samples = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        while True:
            for part in self.parts:
                seen = await occupancy(env, part)
                config = env.model.parts[part]
                if seen > config.max_lines:
                    env.fail(f"partition {part} occupancy {seen}, above its maximum {config.max_lines}")

                # Only another partition's allocation lowers an occupancy, so once a partition
                # reaches its minimum it never drops below it.
                floor = min(self.last.get(part, 0), config.min_lines)
                if seen < floor:
                    env.fail(f"partition {part} occupancy fell from {self.last[part]} to {seen}, "
                             f"below its minimum {config.min_lines}")
                self.last[part] = seen
                self.peak[part] = max(seen, self.peak.get(part, 0))
                self.samples += 1

    def stop(self):
        self.task.cancel()
        if not self.samples:
            self.env.fail("occupancy watch took no sample")


# Shared helpers
async def settle(env):
    await env.drain()
    await env.quiesce()


async def wait_accepted(env, requests, limit):
    for _ in range(limit):
        if all(request.accept_cycle is not None for request in requests):
            return True
        await RisingEdge(env.clock)
    return False


async def place(env, steps):
    """Queue each (offset, issue) on the falling edge offset cycles from now."""
    requests = []
    now = 0
    await FallingEdge(env.clock)
    for offset, issue in sorted(steps, key=lambda step: step[0]):
        while now < offset:
            await FallingEdge(env.clock)
            now += 1
        requests.append(issue())
    return requests


def check_memory(env, what, outcomes, reads_before, writes_before):
    expected_reads = sorted(line for outcome in outcomes for line in outcome.mem_reads)
    seen_reads = sorted(line for _, line, _ in env.mem.read_log[reads_before:])
    if seen_reads != expected_reads:
        env.fail(f"{what}: memory reads {[hex(x) for x in seen_reads]}, "
                 f"model says {[hex(x) for x in expected_reads]}")
    expected_writes = sorted((line, strb) for outcome in outcomes for line, _, strb in outcome.mem_writes)
    seen_writes = sorted((line, strb) for _, line, _, strb in env.mem.write_log[writes_before:])
    if seen_writes != expected_writes:
        env.fail(f"{what}: memory writes {[(hex(x), hex(s)) for x, s in seen_writes]}, "
                 f"model says {[(hex(x), hex(s)) for x, s in expected_writes]}")


def issue_exact(env, kind, line, user, ident, data=None, strb=FULL_STRB):
    """Send one request whose outcome the model decides now, in acceptance order."""
    if kind == "read":
        outcome = env.model.serial_read(line, user)
        request = env.up.read(line, ident, user)
        request.expect_data = bytes(outcome.data)
    else:
        data = data or random_line_data(env.rng)
        outcome = env.model.serial_write(line, data, strb, user)
        request = env.up.write(line, data, strb, ident, user)
    request.expect_resp = OKAY if outcome.resp == "OKAY" else 2
    return outcome, request


def preload_lines(env, set_index, tags):
    lines = []
    for tag in tags:
        line = env.build.line_of(set_index, tag)
        env.preload(line, random_line_data(env.rng))
        lines.append(line)
    return lines


async def serial_mix(env, rng, actors, count):
    for _ in range(count):
        actor = rng.choice(actors)
        line = rng.choice(actor.pool)
        user = user_bits(part=actor.part, core=actor.part, signature=rng.randrange(1 << 14))
        choice = rng.random()
        if choice < 0.4:
            await serial_op(env, "read", line, user=user, ident=rng.randrange(4))
        elif choice < 0.5:
            await serial_op(env, "read", line, user=user | user_bits(prefetch=True), ident=rng.randrange(4))
        else:
            if actor.stash and rng.random() < 0.6:
                user |= user_bits(stash=True)
            strb = FULL_STRB if choice < 0.75 else PARTIAL
            await serial_op(env, "write", line, random_line_data(rng), strb, user=user, ident=rng.randrange(4))


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_serial_partitions(dut):
    env = Env(dut)
    await env.start()
    rng = random.Random(env.build.seed * 1000 + 11)
    parts = list(range(8))

    # Disjoint and overlapping masks, limits, reservations and weights
    await configure(env, 1, way_mask=0x000F, mshr_reserve=2, weight=3)
    await configure(env, 2, way_mask=0x00F0, mshr_reserve=2, weight=1)
    await configure(env, 3, way_mask=0xFF00, min_lines=4, weight=2)
    await configure(env, 4, max_lines=6, weight=5)
    await configure(env, 5, min_lines=3, way_mask=0xFFFF)
    await configure(env, 6, way_mask=0x3000, weight=0)
    await configure(env, 7, way_mask=0xFFFF, mshr_reserve=1, weight=15)
    await set_stash_part(env, 6)

    # Way masks in one set
    pools = {part: preload_lines(env, 5, range(0x10 * part, 0x10 * part + size))
             for part, size in ((1, 6), (2, 6), (3, 10))}
    await serial_mix(env, rng, [Actor(part, pool, False) for part, pool in pools.items()], 140)
    await check_counters(env, parts)
    crl_cov.sample_partition("way masks")

    # Maximum occupancy over four sets, against partition 0 in the same sets
    capped = [line for set_index in range(8, 12) for line in preload_lines(env, set_index, range(0x40, 0x44))]
    free = [line for set_index in range(8, 12) for line in preload_lines(env, set_index, range(0x50, 0x56))]
    await serial_mix(env, rng, [Actor(4, capped, False), Actor(4, capped, False), Actor(0, free, False)], 120)
    await check_counters(env, parts)
    crl_cov.sample_partition("maximum occupancy")

    # Minimum occupancy, with partition 7 flooding the set that partition 5 uses
    protected = preload_lines(env, 20, range(0x60, 0x66))
    flood = preload_lines(env, 20, range(0x70, 0x84))
    for line in protected[:5]:
        await serial_op(env, "write", line, random_line_data(rng), FULL_STRB, user=user_bits(part=5))
    await serial_mix(env, rng, [Actor(5, protected, False), Actor(7, flood, False), Actor(7, flood, False)], 120)
    await check_counters(env, parts)
    crl_cov.sample_partition("minimum occupancy")

    # Stash writes from every partition into one set, some hitting partition 1's lines
    owned = preload_lines(env, 24, range(0x90, 0x94))
    stashed = preload_lines(env, 24, range(0xA0, 0xA6))
    await serial_mix(env, rng, [Actor(1, owned, False), Actor(2, owned + stashed, True),
                                Actor(3, stashed, True), Actor(0, stashed + owned, True)], 120)
    await check_counters(env, parts)
    crl_cov.sample_partition("stash allocation")

    # Every line back, each by its own partition
    for part, pool in list(pools.items()) + [(4, capped), (0, free), (5, protected), (7, flood), (1, owned),
                                             (2, stashed)]:
        for line in pool:
            await serial_op(env, "read", line, user=user_bits(part=part))
    await check_counters(env, parts)
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_stash_hit_keeps_owner(dut):
    env = Env(dut)
    await env.start()
    rng = env.rng
    parts = [1, 3, 6]
    await configure(env, 1, way_mask=0x000F)
    await configure(env, 6, way_mask=0xF000)
    await set_stash_part(env, 6)
    owner = user_bits(part=1, core=1)
    stash = user_bits(part=3, core=3, stash=True)
    lines = preload_lines(env, 33, range(1, 12))

    # Partition 1 owns a clean and a dirty line, then partition 3 stashes into both.
    await serial_op(env, "read", lines[0], user=owner)
    await serial_op(env, "write", lines[1], random_line_data(rng), FULL_STRB, user=owner)
    for line, strb in ((lines[0], FULL_STRB), (lines[1], PARTIAL), (lines[0], PARTIAL)):
        outcome, _ = await serial_op(env, "write", line, random_line_data(rng), strb, user=stash)
        if outcome.kind != "hit" or env.model.line_state(line)["owner"] != 1:
            env.fail(f"model: stash write to {line:#x} was {outcome.kind}, not a hit on partition 1's line")
    await check_counters(env, parts)
    crl_cov.sample_partition("stash hit on another partition")

    # Misses go to partition 6, full lines without a memory read.
    await serial_op(env, "write", lines[2], random_line_data(rng), FULL_STRB, user=stash)
    await serial_op(env, "write", lines[3], random_line_data(rng), PARTIAL, user=stash)
    await serial_op(env, "read", lines[2], user=user_bits(part=2))
    await check_counters(env, parts)

    # Partition 1 refills its ways until both lines leave, charged to partition 1. Each newcomer
    # is read twice, because a trained predictor inserts it distant and the next miss would
    # take it again.
    for line in preload_lines(env, 33, range(0x10, 0x20)):
        if all(env.model.line_state(old) is None for old in lines[:2]):
            break
        await serial_op(env, "read", line, user=owner)
        await serial_op(env, "read", line, user=owner)
    else:
        env.fail("model: partition 1's lines never left its ways")
    await check_counters(env, parts)
    for line in lines[:4]:
        await serial_op(env, "read", line, user=owner)
    await check_counters(env, parts)
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_way_mask_change_in_flight(dut):
    env = Env(dut)
    await env.start()
    rng = env.rng
    env.sb.use_model = False
    user = user_bits(part=1, core=1)
    await configure(env, 1, way_mask=0x000F)

    for round_index, set_index in enumerate((40, 41)):
        lines = preload_lines(env, set_index, range(0x20, 0x2A))
        first, second = lines[0], lines[1]

        # Two misses wait for memory with the old mask, then the mask moves to ways 4 to 7.
        for line in (first, second):
            env.mem.hold(line)
        reads = len(env.mem.read_log)
        writes = len(env.mem.write_log)
        # AR and AW share the acceptance slot, so the read goes only after the write is in.
        write_miss, write = issue_exact(env, "write", first, user, 1, strb=PARTIAL)
        if not await wait_accepted(env, [write], 200):
            env.fail("partial write miss not accepted")
        read_miss, _ = issue_exact(env, "read", second, user, 2)
        for line in (first, second):
            await env.wait_memory_read(line)
        await configure(env, 1, way_mask=0x00F0)
        await ClockCycles(env.clock, 4)
        for line in (first, second):
            env.mem.release(line)
        await settle(env)
        check_memory(env, "misses in flight across a mask change", [write_miss, read_miss], reads, writes)
        if (write_miss.way, read_miss.way) != (0, 1):
            env.fail(f"model placed the misses in ways {write_miss.way} and {read_miss.way}, not 0 and 1")
        crl_cov.sample_partition("mask change in flight")

        # Later allocations use ways 4 to 7 and leave the two lines alone.
        for line in lines[2:7]:
            await serial_op(env, "write", line, random_line_data(rng), FULL_STRB, user=user)
        for line in (first, second):
            outcome, _ = await serial_op(env, "read", line, user=user)
            if outcome.kind != "hit":
                env.fail(f"model: {line:#x} not a hit after the mask change")

        # Back to ways 0 and 1, which now hold the two lines that were in flight.
        await configure(env, 1, way_mask=0x0003)
        for line in lines[7:10]:
            await serial_op(env, "write", line, random_line_data(rng), FULL_STRB, user=user)
        await check_counters(env, [1])
        await configure(env, 1, way_mask=0x000F)
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_promotion_by_another_partition(dut):
    env = Env(dut)
    await env.start()
    rng = env.rng
    env.sb.use_model = False
    prefetcher = user_bits(part=1, core=1, prefetch=True)
    demander = user_bits(part=2, core=2)

    # Partition 4 can only allocate way 0, so it evicts the promoted line whatever its RRPV. The
    # model counts a merge as a hit and sets RRPV 0, where the slice counts a miss and leaves RRPV
    # alone, so only HITS plus MISSES of partition 2 is compared.
    await configure(env, 4, way_mask=0x0001)
    for index, kind in enumerate(("read", "partial", "full")):
        set_index = 48 + index
        line, evictor = preload_lines(env, set_index, (0x30, 0x31))
        env.mem.hold(line)
        reads = len(env.mem.read_log)
        writes = len(env.mem.write_log)
        prefetch_outcome, prefetch = issue_exact(env, "read", line, prefetcher, 4)
        await env.wait_memory_read(line)
        await env.wait_request(prefetch)
        if kind == "read":
            demand_outcome, demand = issue_exact(env, "read", line, demander, 5)
        else:
            demand_outcome, demand = issue_exact(env, "write", line, demander, 5,
                                                 strb=FULL_STRB if kind == "full" else PARTIAL)
        await ClockCycles(env.clock, 12)
        env.mem.release(line)
        await settle(env)
        check_memory(env, f"demand {kind} on an in-flight prefetch", [prefetch_outcome, demand_outcome],
                     reads, writes)
        if demand.resp != OKAY:
            env.fail(f"demand {kind} merged into a prefetch answered {demand.resp}")

        await serial_op(env, "read", line, user=demander)
        await serial_op(env, "read", evictor, user=user_bits(part=4))
        crl_cov.sample_partition("promotion by another partition")

    for part in (1, 4):
        await check_counters(env, [part])
    expected = env.model.counters(2)
    hits = await env.reg_read(PART_COUNTERS + PART_STRIDE * 2)
    misses = await env.reg_read(PART_COUNTERS + PART_STRIDE * 2 + 4)
    if hits + misses != expected["hits"] + expected["misses"]:
        env.fail(f"partition 2 counted {hits} hits and {misses} misses, model has "
                 f"{expected['hits'] + expected['misses']} requests")
    if await occupancy(env, 2) != expected["occupancy"]:
        env.fail("partition 2 owns lines after merging into partition 1's prefetches")
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_prefetch_cap_and_promotion(dut):
    from crl_model import PREFETCH_MSHR_MAX

    env = Env(dut)
    await env.start()
    prefetch = user_bits(part=1, core=1, prefetch=True)

    held = [preload_lines(env, 64 + index, (0x40,))[0] for index in range(PREFETCH_MSHR_MAX)]
    for line in held:
        env.mem.hold(line)
        env.up.read(line, 1, prefetch)
    for line in held:
        await env.wait_memory_read(line)

    # One over the cap is dropped.
    extra = preload_lines(env, 80, (0x41,))[0]
    request = env.up.read(extra, 2, prefetch)
    await env.wait_request(request, limit=300)
    await ClockCycles(env.clock, 30)
    if any(line == extra for _, line, _ in env.mem.read_log):
        env.fail(f"prefetch read memory with {PREFETCH_MSHR_MAX} prefetch MSHRs in flight")

    # A demand merge turns one prefetch MSHR into a demand miss, so one more prefetch fits.
    demand = env.up.read(held[0], 3, user_bits(part=1, core=1))
    ok = await wait_accepted(env, [demand], 200)
    if not ok:
        env.fail("demand read of a prefetched line not accepted")
    await ClockCycles(env.clock, 20)
    later = preload_lines(env, 81, (0x42,))[0]
    env.up.read(later, 2, prefetch)
    for _ in range(100):
        if later in env.mem.reads_in_flight.values():
            break
        await RisingEdge(env.clock)
    else:
        env.fail("no prefetch allocated after a demand promoted one of the capped prefetches")
    crl_cov.sample_partition("prefetch cap")

    for line in held:
        env.mem.release(line)
    await settle(env)
    if demand.resp != OKAY:
        env.fail("promoted demand read did not get OKAY")
    env.finish()


async def dr6_pair(env, kind, gap, first, second, user):
    reads = len(env.mem.read_log)
    writes = len(env.mem.write_log)
    outcomes = []

    def issue(line, ident):
        def send():
            outcome, request = issue_exact(env, kind, line, user, ident)
            outcomes.append(outcome)
            return request
        return send

    one, two = await place(env, [(0, issue(first, 1)), (gap, issue(second, 2))])
    await settle(env)
    check_memory(env, f"DR-6 {kind} pair {gap} cycles apart", outcomes, reads, writes)
    return two.accept_cycle - one.accept_cycle, outcomes


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_dr6_back_to_back_at_limits(dut):
    env = Env(dut)
    await env.start()
    env.sb.use_model = False
    build = env.build
    watch = OccupancyWatch(env, [1, 2])
    near = set()

    # Partition 1 one line below its maximum allocates twice in two empty sets.
    capped = user_bits(part=1, core=1)
    set_index = 96
    for line in preload_lines(env, set_index, (1, 2, 3)):
        await serial_op(env, "write", line, random_line_data(env.rng), FULL_STRB, user=capped)
    set_index += 1
    for kind in ("read", "write"):
        for gap in (1, 2, 3):
            await configure(env, 1, max_lines=env.model.occupancy[1] + 1)
            first = preload_lines(env, set_index, (0x10,))[0]
            second = preload_lines(env, set_index + 1, (0x10,))[0]
            set_index += 2
            seen, outcomes = await dr6_pair(env, kind, gap, first, second, capped)
            if [outcome.kind for outcome in outcomes] != ["miss", "noalloc"]:
                env.fail(f"model outcomes {[outcome.kind for outcome in outcomes]} for the pair at the maximum")
            if seen <= 3:
                near.add(("max", seen))
            if await occupancy(env, 1) != env.model.occupancy[1]:
                env.fail(f"partition 1 occupancy differs from the model's {env.model.occupancy[1]}")
            crl_cov.sample_partition("DR-6 maximum")

    # Partition 3 may only allocate way 0, where partition 2 holds a dirty line, and partition 2
    # is one line above its minimum.
    protected = user_bits(part=2, core=2)
    evictor = user_bits(part=3, core=3)
    await configure(env, 3, way_mask=0x0001)
    for line in preload_lines(env, set_index, (1, 2, 3)):
        await serial_op(env, "write", line, random_line_data(env.rng), FULL_STRB, user=protected)
    set_index += 1
    for kind in ("read", "write"):
        for gap in (1, 2, 3):
            first = preload_lines(env, set_index, (0x20, 0x21))
            second = preload_lines(env, set_index + 1, (0x20, 0x21))
            set_index += 2
            for line in (first[0], second[0]):
                await serial_op(env, "write", line, random_line_data(env.rng), FULL_STRB, user=protected)
            await configure(env, 2, min_lines=env.model.occupancy[2] - 1)
            seen, outcomes = await dr6_pair(env, kind, gap, first[1], second[1], evictor)
            if [outcome.kind for outcome in outcomes] != ["miss", "noalloc"]:
                env.fail(f"model outcomes {[outcome.kind for outcome in outcomes]} for the pair at the minimum")
            if seen <= 3:
                near.add(("min", seen))
            if await occupancy(env, 2) != env.model.occupancy[2]:
                env.fail(f"partition 2 occupancy differs from the model's {env.model.occupancy[2]}")
            crl_cov.sample_partition("DR-6 minimum")

    watch.stop()
    await check_counters(env, [1, 2, 3])
    if not {("max", 1), ("min", 1)} <= near:
        env.fail(f"DR-6: back-to-back acceptance never reached, distances seen {sorted(near)}")
    if build.sets < set_index:
        env.fail("DR-6 ran out of sets")
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_dr7_reserved_mshrs(dut):
    env = Env(dut)
    await env.start()
    build = env.build
    reserve = 4
    await configure(env, 2, mshr_reserve=reserve)
    allowed = build.mshrs - reserve

    # Partition 1 sends one read per MSHR and every fill is held.
    hog = [preload_lines(env, 128 + index, (0x50,))[0] for index in range(build.mshrs)]
    hog_set = set(hog)
    for line in hog:
        env.mem.hold(line)
    waiting = [env.up.read(line, index % 16, user_bits(part=1, core=1)) for index, line in enumerate(hog)]
    peak = 0

    async def count(cycles):
        nonlocal peak
        for _ in range(cycles):
            held = sum(1 for line in env.mem.reads_in_flight.values() if line in hog_set)
            peak = max(peak, held)
            if held > allowed:
                env.fail(f"partition 1 holds {held} MSHRs, while partition 2 reserves {reserve} "
                         f"of {build.mshrs}")
            await RisingEdge(env.clock)

    await count(300)
    held = sum(1 for line in env.mem.reads_in_flight.values() if line in hog_set)
    if held != allowed:
        env.fail(f"partition 1 took {held} MSHRs, the reservation rule allows {allowed}")

    # Partition 2 still gets MSHRs while partition 1 waits for one.
    reserved = [preload_lines(env, 192 + index, (0x51,))[0] for index in range(reserve)]
    requests = [env.up.read(line, 40 + index, user_bits(part=2, core=2)) for index, line in enumerate(reserved)]
    waits = []
    for request in requests:
        await env.wait_request(request, limit=400)
    for request in requests:
        issued = next((cycle for cycle, line, _ in env.mem.read_log if line == request.line), None)
        if issued is None:
            env.fail(f"{request.describe()} finished without a memory read")
        waits.append(issued - request.accept_cycle)
    dut._log.info("reserved reads: acceptance to memory read %s cycles", waits)
    crl_cov.sample_partition("DR-7 reservation")

    # Partition 3 has no reservation, so it waits as long as partition 2's is unmet.
    outsider = preload_lines(env, 200, (0x52,))[0]
    late = env.up.read(outsider, 50, user_bits(part=3, core=3))
    await count(150)
    if any(line == outsider for _, line, _ in env.mem.read_log):
        env.fail("partition 3 took an MSHR that partition 2's reservation keeps free")

    for line in hog:
        env.mem.release(line)
    await settle(env)
    for request in waiting + [late]:
        if request.resp != OKAY:
            env.fail(f"{request.describe()} answered {request.resp}")
    env.record("DR-7 reserved read, acceptance to memory read, cycles", max(waits))
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_dr8_tracker_share(dut):
    env = Env(dut)
    await env.start()
    share = TRACKER_ENTRIES - (PARTS - 1) * TRACKER_GUARANTEE
    reader = user_bits(part=1, core=1)

    # Cached lines, so every read is a hit and waits only for R.
    lines = preload_lines(env, 300 % env.build.sets, range(1, 9))
    for index, line in enumerate(lines):
        env.up.read(line, index, reader)
    await settle(env)

    env.up.r.pause = True
    hogs = [env.up.read(lines[index % len(lines)], index % 8, reader) for index in range(share)]
    if not await wait_accepted(env, hogs, 2000):
        count = sum(1 for request in hogs if request.accept_cycle is not None)
        env.fail(f"partition 1 got {count} reads accepted, its tracker share is {share}")

    others = [env.up.read(lines[index], 8 + index, user_bits(part=2, core=2)) for index in range(TRACKER_GUARANTEE)]
    if not await wait_accepted(env, others, 100):
        env.fail(f"partition 2 reads not accepted while partition 1 holds its tracker share of {share}")
    crl_cov.sample_partition("DR-8 tracker share")

    # One more read of partition 1 is over its share and must wait for its own R beats. It waits
    # in the AR skid register, so the read behind it is not accepted.
    over = env.up.read(lines[0], 12, reader)
    behind = env.up.read(lines[1], 13, reader)
    if await wait_accepted(env, [over, behind], 100):
        env.fail(f"partition 1 read accepted beyond its tracker share of {share}")
    if over.enter_cycle is not None:
        env.fail(f"partition 1 read entered the request table beyond its tracker share of {share}")
    env.up.r.pause = False
    await settle(env)
    env.finish()


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def test_random_partition_invariants(dut):
    env = Env(dut, latency=30)
    await env.start()
    rng = random.Random(env.build.seed * 1000 + 17)
    await configure(env, 0, way_mask=0x00FF, max_lines=14, weight=1)
    await configure(env, 1, way_mask=0x0FF0, min_lines=10, mshr_reserve=2, weight=2)
    await configure(env, 2, way_mask=0xFF00, min_lines=6, mshr_reserve=1, weight=3)
    await configure(env, 3, way_mask=0xFFFF, max_lines=16, weight=4)
    await set_stash_part(env, 2)
    env.up.set_backpressure(rng, 0.2)
    env.mem.set_backpressure(rng, 0.2)

    # Three sets, so every partition competes for ways and the limits bind.
    sets = rng.sample(range(env.build.sets), 3)
    pools = {}
    for part, size in ((0, 30), (1, 24), (2, 16), (3, 40)):
        pools[part] = [env.build.line_of(sets[index % 3], 0x1000 * (part + 1) + index) for index in range(size)]
        for line in pools[part]:
            env.preload(line, random_line_data(rng))

    watch = OccupancyWatch(env, [0, 1, 2, 3])
    written = set()
    for index in range(1500):
        while env.sb.outstanding() + len(env.up.sent_reads) + len(env.up.sent_writes) >= 24:
            await RisingEdge(env.clock)
        part = rng.randrange(4)
        line = rng.choice(pools[part])
        user = user_bits(part=part, core=part, signature=rng.randrange(1 << 14))
        choice = rng.random()
        if choice < 0.45:
            env.up.read(line, rng.randrange(8), user)
        elif choice < 0.6:
            env.up.read(line, rng.randrange(8), user | user_bits(prefetch=True))
        else:
            if part == 3 and rng.random() < 0.3:
                user |= user_bits(stash=True)
            strb = FULL_STRB if rng.random() < 0.5 else PARTIAL
            env.up.write(line, random_line_data(rng), strb, rng.randrange(8), user)
            written.add(line)
        if rng.random() < 0.2:
            await ClockCycles(env.clock, rng.randrange(1, 4))
    await settle(env)
    watch.stop()
    dut._log.info("occupancy samples %d, peaks %s, last %s", watch.samples, watch.peak, watch.last)
    for part in (0, 3):
        if watch.peak[part] < env.model.parts[part].max_lines:
            env.fail(f"partition {part} peaked at {watch.peak[part]} lines and never met its maximum")
    for part in (1, 2):
        if watch.peak[part] < env.model.parts[part].min_lines:
            env.fail(f"partition {part} peaked at {watch.peak[part]} lines and never met its minimum")
    crl_cov.sample_partition("random invariants")

    env.up.set_backpressure(rng, 0)
    env.mem.set_backpressure(rng, 0)
    for index, line in enumerate(sorted(written)):
        env.up.read(line, index % 8, user_bits())
        if index % 16 == 15:
            await env.drain()
    await settle(env)
    env.finish()
