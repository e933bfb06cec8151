# Insertion predictor under serialized traffic, compared with the model's exact outcome

import random

import cocotb

import crl_cov
from crl_env import FULL_STRB, Env, random_line_data, user_bits
from crl_serial import check_counters, serial_op

PARTIAL = 0x0000_FFFF_0000_FF00


def set_lines(env, set_index, tags):
    lines = []
    for tag in tags:
        line = env.build.line_of(set_index, tag)
        env.preload(line, random_line_data(env.rng))
        lines.append(line)
    return lines


async def write(env, line, user):
    outcome, _ = await serial_op(env, "write", line, random_line_data(env.rng), FULL_STRB, user=user)
    sample_insertion(env, line, outcome)
    return outcome


async def read(env, line, user):
    outcome, _ = await serial_op(env, "read", line, user=user)
    sample_insertion(env, line, outcome)
    return outcome


def sample_insertion(env, line, outcome):
    if outcome.kind == "miss":
        state = env.model.line_state(line)
        if state is not None:
            crl_cov.sample_insertion(state["rrpv"])


def expect(env, what, seen, wanted):
    if seen != wanted:
        env.fail(f"model: {what} is {seen}, the case needs {wanted}")


async def fill_and_reuse(env, lines, user):
    """Dirty lines in every way, then a write hit on each, so the set sits at RRPV 0."""
    for line in lines:
        await write(env, line, user)
    for line in lines:
        outcome = await write(env, line, user)
        expect(env, f"write to resident {line:#x}", outcome.kind, "hit")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_scan_after_training(dut):
    env = Env(dut, predictor_active=True)
    await env.start()
    predictor = env.build.predictor
    hot = user_bits(part=1, core=1, signature=0x011)
    scan = user_bits(part=1, core=1, signature=0x022)
    lines = set_lines(env, 17, range(0x100, 0x116))

    # Right after reset every counter is zero, so the first lines go in distant.
    await write(env, lines[0], hot)
    expect(env, "first insertion RRPV", env.model.line_state(lines[0])["rrpv"], 3 if predictor else 2)
    crl_cov.sample_predictor("distant insertion")

    await fill_and_reuse(env, lines[1:16], hot)
    await write(env, lines[0], hot)
    expect(env, "hot counter", env.model.predictor_counter(1, 0x011), 7 if predictor else 0)

    # A scan with an untrained signature keeps replacing one way, where plain SRRIP walks the set.
    ways = [(await write(env, line, scan)).way for line in lines[16:22]]
    expect(env, "scan ways", ways, [0] * 6 if predictor else list(range(6)))
    for line in lines[1:16]:
        await read(env, line, hot)
    crl_cov.sample_predictor("scan resistance")
    await check_counters(env, [1])
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_no_cross_training(dut):
    env = Env(dut, predictor_active=True)
    await env.start()
    predictor = env.build.predictor
    shared = 0x2345
    filler = 0x0077

    # Partition 1 trains the shared signature up to saturation.
    trainer = user_bits(part=1, core=1, signature=shared)
    await fill_and_reuse(env, set_lines(env, 30, range(0x200, 0x210)), trainer)
    expect(env, "partition 1 counter", env.model.predictor_counter(1, shared), 7 if predictor else 0)
    expect(env, "partition 2 counter", env.model.predictor_counter(2, shared), 0)

    # Each partition fills a set of its own and reuses it, then misses once with the shared
    # signature and once with its filler signature. The shared line is the next victim only
    # where it went in distant, which is partition 2, whose counter was never trained.
    for part, set_index in ((1, 31), (2, 32)):
        lines = set_lines(env, set_index, range(0x300, 0x312))
        await fill_and_reuse(env, lines[:16], user_bits(part=part, core=part, signature=filler))
        newcomer = await write(env, lines[16], user_bits(part=part, core=part, signature=shared))
        expect(env, f"partition {part} shared-signature way", newcomer.way, 0)
        distant = predictor and part == 2
        expect(env, f"partition {part} shared-signature RRPV", env.model.line_state(lines[16])["rrpv"],
               3 if distant else 2)
        follower = await write(env, lines[17], user_bits(part=part, core=part, signature=filler))
        expect(env, f"partition {part} next victim way", follower.way, 0 if distant else 1)
        await read(env, lines[16], user_bits(part=part, core=part, signature=filler))
    crl_cov.sample_predictor("no cross-training")
    await check_counters(env, [1, 2])
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_unused_eviction_decrements(dut):
    env = Env(dut, predictor_active=True)
    await env.start()
    predictor = env.build.predictor
    user = user_bits(part=3, core=3, signature=0x1A5)
    lines = set_lines(env, 40, range(0x400, 0x413))

    # One reuse takes the counter to 1, so the next fifteen lines go in at RRPV 2.
    await write(env, lines[0], user)
    await write(env, lines[0], user)
    for line in lines[1:16]:
        await write(env, line, user)
    expect(env, "counter after one reuse", env.model.predictor_counter(3, 0x1A5), 1 if predictor else 0)

    # The first eviction of an unused line takes the counter back to zero after this insertion
    # has read it, so only the second newcomer goes in distant and is the third one's victim.
    ways = [(await write(env, line, user)).way for line in lines[16:19]]
    expect(env, "newcomer ways", ways, [1, 2, 2] if predictor else [1, 2, 3])
    expect(env, "counter after the evictions", env.model.predictor_counter(3, 0x1A5), 0)
    crl_cov.sample_predictor("decrement")
    await check_counters(env, [3])
    env.finish()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_random_serial_predictor(dut):
    env = Env(dut, predictor_active=True)
    await env.start()
    rng = random.Random(env.build.seed * 1000 + 23)
    signatures = [0x0001, 0x0401, 0x1234, 0x3FFF]
    sets = [50, 51]
    pool = [line for set_index in sets for line in set_lines(env, set_index, range(0x500, 0x518))]
    distant = 0

    # Two partitions share the signatures and the sets, and 0x0001 and 0x0401 fold together.
    for _ in range(320):
        part = rng.choice((4, 5))
        user = user_bits(part=part, core=part, signature=rng.choice(signatures))
        line = rng.choice(pool)
        choice = rng.random()
        if choice < 0.45:
            outcome = await read(env, line, user)
        elif choice < 0.55:
            outcome = await read(env, line, user | user_bits(prefetch=True))
        else:
            strb = FULL_STRB if choice < 0.8 else PARTIAL
            outcome, _ = await serial_op(env, "write", line, random_line_data(rng), strb, user=user)
            sample_insertion(env, line, outcome)
        state = env.model.line_state(line)
        if outcome.kind == "miss" and state is not None and state["rrpv"] == 3:
            distant += 1
    await check_counters(env, [4, 5])
    for line in pool:
        await read(env, line, user_bits(part=4, core=4))
    await check_counters(env, [4, 5])

    dut._log.info("distant insertions in the random run: %d", distant)
    if env.build.predictor and not distant:
        env.fail("model: the random run never inserted a line distant")
    if not env.build.predictor and distant:
        env.fail("model: a build without the predictor inserted a line distant")
    crl_cov.sample_predictor("random serial")
    env.finish()
