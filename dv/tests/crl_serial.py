# One request at a time, checked against the model's exact outcome

from crl_env import FULL_STRB, LINE_BYTES, OKAY, SLVERR, first_difference

import crl_cov

PART_COUNTERS = 0x400
PART_STRIDE = 0x20
COUNTER_OFFSETS = {"hits": 0x00, "misses": 0x04, "evictions": 0x08, "writebacks": 0x0C, "occupancy": 0x10}


def _resp(text):
    return SLVERR if text == "SLVERR" else OKAY


def _describe(kind, addr, user, strb=None):
    text = f"serial {kind} addr={addr:#x} user={user:#x}"
    if strb is not None:
        text += f" strb={strb:#018x}"
    return text


async def serial_op(env, kind, addr, data=None, strb=FULL_STRB, user=0, ident=0, length=0):
    """Issue one request on an idle slice and compare it with the model's outcome."""
    env.sb.use_model = False
    reads_before = len(env.mem.read_log)
    writes_before = len(env.mem.write_log)

    if kind == "read":
        outcome = env.model.serial_read(addr, user, length)
        request = env.up.read(addr, ident, user, length)
        request.expect_resp = _resp(outcome.resp)
        if not length:
            request.expect_data = bytes(outcome.data)
        stimulus = _describe("read", addr, user)
    else:
        outcome = env.model.serial_write(addr, data, strb, user, length)
        request = env.up.write(addr, data, strb, ident, user, length)
        request.expect_resp = _resp(outcome.resp)
        stimulus = _describe("write", addr, user, strb)

    await env.wait_request(request)
    await env.quiesce()
    if outcome.kind in crl_cov.OUTCOMES:
        crl_cov.sample_outcome(outcome.kind)

    seen_reads = sorted(line for _, line, _ in env.mem.read_log[reads_before:])
    expected_reads = sorted(outcome.mem_reads)
    if seen_reads != expected_reads:
        env.fail(
            f"{stimulus} ({outcome.kind}): memory reads expected "
            f"{[hex(x) for x in expected_reads]}, seen {[hex(x) for x in seen_reads]}"
        )

    seen_writes = sorted(env.mem.write_log[writes_before:], key=lambda item: item[1])
    expected_writes = sorted(outcome.mem_writes, key=lambda item: item[0])
    if [(line, strb_) for _, line, _, strb_ in seen_writes] != [(line, strb_) for line, _, strb_ in expected_writes]:
        env.fail(
            f"{stimulus} ({outcome.kind}): memory writes expected "
            f"{[(hex(line), hex(s)) for line, _, s in expected_writes]}, "
            f"seen {[(hex(line), hex(s)) for _, line, _, s in seen_writes]}"
        )
    if env.partitions is not None:
        check_parts(env, f"{stimulus} ({outcome.kind})", outcome, reads_before, writes_before)
    for (_, line, data_seen, strb_seen), (_, data_expected, _) in zip(seen_writes, expected_writes):
        masked_seen = bytes(b if strb_seen >> i & 1 else 0 for i, b in enumerate(data_seen))
        masked_expected = bytes(b if strb_seen >> i & 1 else 0 for i, b in enumerate(data_expected))
        if masked_seen != masked_expected:
            env.fail(
                f"{stimulus} ({outcome.kind}): write-back of {line:#x} differs, "
                f"{first_difference(masked_expected, masked_seen)}"
            )
    return outcome, request


def check_parts(env, what, outcome, reads_before, writes_before):
    """Partition of each memory read and write, matched to the model's by line."""
    mem = env.mem
    reads = list(zip(mem.read_log[reads_before:], mem.read_parts[reads_before:]))
    writes = list(zip(mem.write_log[writes_before:], mem.write_parts[writes_before:]))
    if len(reads) != len(outcome.mem_reads) or len(writes) != len(outcome.mem_writes):
        env.fail(f"{what}: {len(reads)} memory reads and {len(writes)} writes, model says "
                 f"{len(outcome.mem_reads)} and {len(outcome.mem_writes)}")
    seen = [(line, part) for (_, line, _), part in reads] + [(line, part) for (_, line, _, _), part in writes]
    expected = list(zip(outcome.mem_reads, outcome.read_parts)) + [
        (line, part) for (line, _, _), part in zip(outcome.mem_writes, outcome.write_parts)]
    for (line, want), (_, got) in zip(sorted(expected), sorted(seen)):
        if want != got:
            env.fail(f"{what}: memory request of {line:#x} carries partition {got}, model says {want}")


async def check_counters(env, parts):
    for part in parts:
        expected = env.model.counters(part)
        for name, offset in COUNTER_OFFSETS.items():
            seen = await env.reg_read(PART_COUNTERS + PART_STRIDE * part + offset)
            want = expected[name] & (0xFFFF if name == "occupancy" else 0xFFFFFFFF)
            if seen != want:
                env.fail(f"partition {part} {name} counter reads {seen}, model says {want}")


async def check_register(env, offset):
    seen = await env.reg_read(offset)
    expected = env.model.read_reg(offset)
    if seen != expected:
        env.fail(f"register {offset:#05x} reads {seen:#x}, model says {expected:#x}")
    return seen


def zero_line():
    return bytes(LINE_BYTES)
