"""Self-tests of the reference model, with expectations worked out by hand."""

import pytest

from .crl_model import (FULL_STRB, ZERO_LINE, RegisterError, SliceModel, filter_hashes, make_user,
                        predictor_index)

SETS = 256


def line(index, set_index=0):
    return (index << 14) | (set_index << 6)


@pytest.fixture
def model():
    return SliceModel(sets=SETS, mshrs=16, predictor=False, join=False, feedback=False)


def fill_set(model, user=0, count=16):
    for index in range(count):
        outcome = model.serial_read(line(index), user)
        assert (outcome.kind, outcome.way, outcome.mem_reads) == ("miss", index, [line(index)])


def test_set_fills_then_evicts_lowest_way(model):
    fill_set(model)
    assert model.set_rrpvs(0) == [2] * 16

    first = model.serial_read(line(16), 0)
    assert (first.way, first.victim) == (0, line(0))
    assert model.set_rrpvs(0) == [2] + [3] * 15

    second = model.serial_read(line(17), 0)
    assert (second.way, second.victim) == (1, line(1))
    assert model.counters(0) == dict(hits=0, misses=18, evictions=2, writebacks=0, occupancy=16)


def test_ageing_spares_hit_lines(model):
    fill_set(model)
    assert model.serial_read(line(5), 0).kind == "hit"
    assert model.serial_read(line(0), 0).kind == "hit"

    assert model.serial_read(line(16), 0).way == 1
    assert model.set_rrpvs(0) == [1, 2, 3, 3, 3, 1] + [3] * 10

    ways = [model.serial_read(line(17 + step), 0).way for step in range(13)]
    assert ways == [2, 3, 4] + list(range(6, 16))

    last = model.serial_read(line(30), 0)
    assert (last.way, last.victim) == (1, line(16))
    assert model.set_rrpvs(0) == [2, 2, 3, 3, 3, 2] + [3] * 10


def test_set_of_recent_hits_ages_by_three(model):
    fill_set(model)
    for index in range(16):
        assert model.serial_read(line(index), 0).kind == "hit"
    assert model.set_rrpvs(0) == [0] * 16

    assert model.serial_read(line(16), 0).way == 0
    assert model.set_rrpvs(0) == [2] + [3] * 15
    assert model.serial_read(line(17), 0).way == 1


def test_prefetch_hit_leaves_state(model):
    fill_set(model)
    outcome = model.serial_read(line(3), make_user(prefetch=True))
    assert (outcome.kind, outcome.data) == ("prefetch_hit", ZERO_LINE)
    assert model.line_state(line(3))["rrpv"] == 2
    assert model.counters(0)["hits"] == 0

    assert model.serial_read(line(3), 0).kind == "hit"
    assert model.line_state(line(3))["rrpv"] == 0


def test_dirty_victim_written_back(model):
    data = bytes(range(64))
    outcome = model.serial_write(line(0), data, FULL_STRB, 0)
    assert (outcome.kind, outcome.way, outcome.mem_reads, outcome.mem_writes) == ("miss", 0, [], [])
    assert model.line_state(line(0))["dirty"]

    for index in range(1, 16):
        model.serial_read(line(index), 0)
    outcome = model.serial_read(line(16), 0)
    assert outcome.victim == line(0)
    assert outcome.mem_writes == [(line(0), data, FULL_STRB)]
    assert model.memory[line(0)] == data
    assert model.counters(0)["writebacks"] == 1


def test_partial_writes_merge(model):
    model.preload(line(0), b"\x11" * 64)
    outcome = model.serial_write(line(0), b"\xaa" * 64, 0xF, 0)
    assert (outcome.kind, outcome.mem_reads) == ("miss", [line(0)])
    assert model.serial_read(line(0), 0).data == b"\xaa" * 4 + b"\x11" * 60

    assert model.serial_write(line(0) + 8, b"\xbb" * 64, 0x30, 0).kind == "hit"
    merged = b"\xaa" * 4 + b"\xbb" * 2 + b"\x11" * 58
    assert model.expect_read(line(0), 0) == merged
    assert model.memory[line(0)] == b"\x11" * 64

    # Way 0 sits at RRPV 0, so it outlives two rounds of ageing.
    writebacks = {}
    for index in range(1, 47):
        outcome = model.serial_read(line(index), 0)
        if outcome.mem_writes:
            writebacks[index] = (outcome.way, outcome.mem_writes)
    assert writebacks == {46: (0, [(line(0), merged, FULL_STRB)])}


def test_prefetch_fill_and_drop(model):
    outcome = model.serial_read(line(0), make_user(part=2, prefetch=True))
    assert (outcome.kind, outcome.data, outcome.mem_reads) == ("miss", ZERO_LINE, [line(0)])
    assert model.counters(2) == dict(hits=0, misses=0, evictions=0, writebacks=0, occupancy=1)

    model.write_reg(0x200 + 3 * 0x20, 0)
    outcome = model.serial_read(line(1), make_user(part=3, prefetch=True))
    assert (outcome.kind, outcome.mem_reads) == ("dropped", [])

    model.preload(line(1), b"\x5a" * 64)
    outcome = model.serial_read(line(1), make_user(part=3))
    assert (outcome.kind, outcome.data, outcome.mem_reads) == ("noalloc", b"\x5a" * 64, [line(1)])

    outcome = model.serial_write(line(2), b"\x77" * 64, 0xFF, make_user(part=3))
    assert outcome.kind == "noalloc"
    assert outcome.mem_writes == [(line(2), b"\x77" * 8 + bytes(56), 0xFF)]
    assert model.counters(3) == dict(hits=0, misses=2, evictions=0, writebacks=0, occupancy=0)


def test_eviction_charged_to_owner(model):
    fill_set(model, user=make_user(part=1))
    outcome = model.serial_read(line(16), make_user(part=2))
    assert outcome.victim == line(0)
    assert model.counters(1) == dict(hits=0, misses=16, evictions=1, writebacks=0, occupancy=15)
    assert model.counters(2) == dict(hits=0, misses=1, evictions=0, writebacks=0, occupancy=1)
    assert model.read_reg(0x400 + 0x20 + 0x8) == 1
    assert model.read_reg(0x400 + 0x40 + 0x10) == 1

    model.write_reg(0x01C, 1)
    assert model.counters(1) == dict(hits=0, misses=0, evictions=0, writebacks=0, occupancy=15)


def test_error_fill_not_installed(model):
    model.fill_error(line(0))
    outcome = model.serial_read(line(0), 0)
    assert (outcome.kind, outcome.resp, outcome.data) == ("miss", "SLVERR", ZERO_LINE)
    assert model.line_state(line(0)) is None
    assert model.counters(0)["occupancy"] == 0
    assert model.read_reg(0x020) == 2
    assert model.read_reg(0x024) == line(0)

    outcome = model.serial_read(line(0), 0)
    assert (outcome.kind, outcome.resp, outcome.mem_reads) == ("miss", "OKAY", [line(0)])


def test_reset_discards_dirty_lines(model):
    model.serial_write(line(0), b"\x99" * 64, FULL_STRB, 0)
    model.reset()
    outcome = model.serial_read(line(0), 0)
    assert (outcome.kind, outcome.data) == ("miss", ZERO_LINE)
    assert model.counters(0)["misses"] == 1


def test_requests_without_effect(model):
    assert model.serial_write(line(0), b"\x01" * 64, 0, 0).kind == "ignored"
    assert model.serial_read(line(0), 0, length=3).resp == "SLVERR"
    assert model.counters(0) == dict(hits=0, misses=0, evictions=0, writebacks=0, occupancy=0)


def test_registers(model):
    assert model.read_reg(0x000) == 0x4352_4C4C
    assert model.read_reg(0x008) == 0x1008
    assert model.read_reg(0x200 + 0x08) == 4096
    model.write_reg(0x200, 0x1234, strb=0x1)
    assert model.read_reg(0x200) == 0xFF34


def test_version_and_replay_count(model):
    assert model.read_reg(0x004) == 0x0001_0000
    assert model.read_reg(0x02C) == 0
    with pytest.raises(RegisterError):
        model.write_reg(0x02C, 1)
    for offset in (0x030, 0x0FC, 0x110, 0x1FC):
        with pytest.raises(RegisterError):
            model.read_reg(offset)
    assert model.read_reg(0x10C) == 0
    with pytest.raises(RegisterError):
        model.write_reg(0x10C, 1)


# Insertion predictor

SIGNATURE = 0x155


@pytest.fixture
def predicted():
    return SliceModel(sets=SETS, mshrs=16, predictor=True, join=False, feedback=False)


def test_predictor_index_fold():
    assert predictor_index(0, 0x0155) == 0x155
    assert predictor_index(2, 0x3C05) == (2 << 10) | 0x00A
    assert predictor_index(15, 0x3FFF) == (15 << 10) | 0x3F0


def test_untrained_signature_inserts_distant(predicted):
    user = make_user(signature=SIGNATURE)
    fill_set(predicted, user)
    assert predicted.set_rrpvs(0) == [3] * 16

    # Every newcomer is distant again, so a scan keeps replacing way 0.
    for index in range(16, 20):
        outcome = predicted.serial_read(line(index), user)
        assert (outcome.way, outcome.victim) == (0, line(index - 1 if index > 16 else 0))
    assert predicted.set_rrpvs(0) == [3] * 16
    assert predicted.predictor_counter(0, SIGNATURE) == 0


def test_first_demand_hit_trains(predicted):
    user = make_user(signature=SIGNATURE)
    fill_set(predicted, user)
    assert predicted.serial_read(line(3), user).kind == "hit"
    assert predicted.serial_read(line(3), user).kind == "hit"
    assert predicted.predictor_counter(0, SIGNATURE) == 1

    # The insertion reads 1 before the unreused victim in way 0 takes it back to 0.
    outcome = predicted.serial_read(line(16), user)
    assert (outcome.way, outcome.victim) == (0, line(0))
    assert predicted.predictor_counter(0, SIGNATURE) == 0
    assert predicted.set_rrpvs(0) == [2, 3, 3, 0] + [3] * 12

    outcome = predicted.serial_read(line(17), user)
    assert (outcome.way, outcome.victim) == (1, line(1))
    assert predicted.set_rrpvs(0) == [2, 3, 3, 0] + [3] * 12


def test_write_hit_trains_and_prefetch_hit_does_not(predicted):
    user = make_user(signature=SIGNATURE)
    predicted.serial_read(line(0), user)
    predicted.serial_read(line(0), make_user(signature=SIGNATURE, prefetch=True))
    assert predicted.predictor_counter(0, SIGNATURE) == 0
    predicted.serial_write(line(0), bytes(64), 0x1, user)
    assert predicted.predictor_counter(0, SIGNATURE) == 1
    assert predicted.line_state(line(0))["reuse"]


def test_counters_saturate(predicted):
    user = make_user(signature=SIGNATURE)
    for index in range(9):
        predicted.serial_read(line(index), user)
        predicted.serial_read(line(index), user)
    assert predicted.predictor_counter(0, SIGNATURE) == 7

    # Lines reused before eviction leave the counter alone.
    fill_set(predicted, make_user(signature=0x2AA), count=0)
    for index in range(9, 25):
        predicted.serial_read(line(index), make_user(signature=0x2AA))
    assert predicted.predictor_counter(0, SIGNATURE) == 7
    assert predicted.predictor_counter(0, 0x2AA) == 0


def test_partitions_do_not_cross_train(predicted):
    trained = make_user(part=1, signature=SIGNATURE)
    for index in range(4):
        predicted.serial_read(line(index, 1), trained)
        predicted.serial_read(line(index, 1), trained)
    assert predicted.predictor_counter(1, SIGNATURE) == 4
    assert predicted.predictor_counter(2, SIGNATURE) == 0

    predicted.serial_read(line(0, 2), make_user(part=2, signature=SIGNATURE))
    predicted.serial_read(line(1, 2), make_user(part=1, signature=SIGNATURE))
    assert predicted.line_state(line(0, 2))["rrpv"] == 3
    assert predicted.line_state(line(1, 2))["rrpv"] == 2

    # Signatures with the same fold share a counter within a partition.
    predicted.serial_read(line(2, 2), make_user(part=1, signature=(0x155 ^ 0x3) | 0x3 << 10))
    assert predicted.line_state(line(2, 2))["rrpv"] == 2


def test_trained_set_survives_a_scan(predicted):
    hot = make_user(signature=0x011)
    scan = make_user(signature=0x022)
    fill_set(predicted, hot)
    for index in range(16):
        predicted.serial_read(line(index), hot)
    assert predicted.predictor_counter(0, 0x011) == 7

    # The first scan line ages the set and takes way 0, then the scan stays there.
    outcome = predicted.serial_read(line(16), scan)
    assert (outcome.way, predicted.set_rrpvs(0)) == (0, [3] * 16)
    for index in range(17, 21):
        assert predicted.serial_read(line(index), scan).way == 0
    for index in range(1, 16):
        assert predicted.serial_read(line(index), hot).kind == "hit"


def test_stash_trains_owner_counter(predicted):
    predicted.write_reg(0x010, 5)
    stash = make_user(part=2, signature=SIGNATURE, stash=True)
    predicted.serial_write(line(0), bytes(64), FULL_STRB, stash)
    assert predicted.line_state(line(0))["owner"] == 5
    predicted.serial_read(line(0), make_user(part=3))
    assert predicted.predictor_counter(5, SIGNATURE) == 1
    assert predicted.predictor_counter(2, SIGNATURE) == 0


def test_lean_build_always_inserts_at_two(model):
    user = make_user(signature=SIGNATURE)
    fill_set(model, user)
    model.serial_read(line(0), user)
    assert model.predictor_counter(0, SIGNATURE) == 0
    assert model.set_rrpvs(0) == [0] + [2] * 15


# Fills held in their MSHR

def test_merge_is_a_miss(predicted):
    predicted.hold_fill(line(0))
    first = predicted.serial_read(line(0), make_user(part=1))
    merged = predicted.serial_read(line(0), make_user(part=2))
    assert (first.kind, merged.kind, merged.mem_reads) == ("miss", "miss", [])
    assert predicted.line_state(line(0))["rrpv"] == 3
    assert not predicted.line_state(line(0))["reuse"]
    assert predicted.counters(2) == dict(hits=0, misses=1, evictions=0, writebacks=0, occupancy=0)
    with pytest.raises(RuntimeError):
        predicted.serial_write(line(0), bytes(64), FULL_STRB, 0)

    predicted.release_fill(line(0))
    assert predicted.serial_read(line(0), make_user(part=2)).kind == "hit"
    assert predicted.predictor_counter(1, 0) == 1


def test_pending_way_is_no_candidate(predicted):
    predicted.hold_fill(line(0))
    predicted.serial_read(line(0), 0)
    for index in range(1, 16):
        predicted.serial_read(line(index), 0)
    assert predicted.serial_read(line(16), 0).way == 1
    assert predicted.serial_read(line(0), make_user(prefetch=True)).kind == "dropped"


def test_write_merge_marks_line_dirty(predicted):
    predicted.hold_fill(line(0))
    predicted.serial_read(line(0), make_user(prefetch=True))
    outcome = predicted.serial_write(line(0), b"\x42" * 64, 0xF, make_user(part=4))
    assert (outcome.kind, outcome.mem_reads) == ("miss", [])
    assert predicted.line_state(line(0))["dirty"]
    assert predicted.counters(4)["misses"] == 1
    assert predicted.expect_read(line(0), 0)[:4] == b"\x42" * 4


# Prefetch feedback

@pytest.fixture
def throttled():
    model = SliceModel(sets=SETS, mshrs=16, predictor=True, join=False, feedback=True)
    model.write_reg(0x600, 5000)
    return model


def prefetch(core):
    return make_user(part=core, core=core, prefetch=True)


def demand(core):
    return make_user(part=core, core=core)


def test_filter_hashes():
    assert filter_hashes(0x48D_159E_2680) == (0x92, 0xF4)
    assert filter_hashes(0x40) == (0x01, 0x01)
    assert filter_hashes(0x100 << 6) == (0x01, 0x01)
    assert filter_hashes(0x200 << 6) == (0x02, 0x01)


def test_feedback_registers():
    model = SliceModel(sets=SETS, mshrs=16, predictor=True, join=False, feedback=True)
    reset = {0x600: 0, 0x604: 25, 0x608: 75, 0x60C: 10, 0x610: 10, 0x614: 0, 0x640: 7, 0x67C: 7,
             0x700: 0, 0x7FC: 0}
    assert {offset: model.read_reg(offset) for offset in reset} == reset
    model.write_reg(0x604, 0xFFFF_FFFF)
    model.write_reg(0x614, 0xFF)
    model.write_reg(0x600, 0x1234_5678, strb=0x6)
    assert (model.read_reg(0x604), model.read_reg(0x614), model.read_reg(0x600)) == (0x7F, 0x7, 0x0034_5600)
    for offset in (0x618, 0x63C, 0x680, 0x6FC):
        with pytest.raises(RegisterError):
            model.read_reg(offset)
    for offset in (0x640, 0x700, 0x7F4):
        with pytest.raises(RegisterError):
            model.write_reg(offset, 1)


def test_feedback_counts_and_low_accuracy(throttled):
    for index in range(4):
        assert throttled.serial_read(line(index), prefetch(1)).kind == "miss"
    throttled.serial_read(line(2), demand(1))
    throttled.serial_read(line(2), demand(1))
    throttled.serial_read(line(3), prefetch(1))

    # One in four is exactly the threshold, so the level holds.
    assert throttled.end_interval()[1] == 7
    assert throttled.feedback_counts(1) == dict(fills=4, used=1, late=0, pollution=0)

    throttled.write_reg(0x614, 2)
    for index in range(4, 9):
        throttled.serial_read(line(index), prefetch(1))
    throttled.serial_read(line(5), make_user(part=3, core=3))
    levels = throttled.end_interval()
    assert (levels[1], levels[3]) == (2, 7)
    assert throttled.feedback_counts(1) == dict(fills=5, used=1, late=0, pollution=0)
    assert throttled.read_reg(0x644) == 2
    assert throttled.throttle_levels == (0o7777_7777_7777_7777 & ~(0o7 << 3)) | 2 << 3


def test_pollution_steps_down(throttled):
    fill_set(throttled, demand(2))
    outcome = throttled.serial_read(line(16), prefetch(2))
    assert outcome.victim == line(0)
    throttled.serial_read(line(16), demand(2))

    # Core 2 misses on the line its prefetch pushed out, core 3 on the same line does not count.
    throttled.serial_read(line(0), demand(2))
    throttled.serial_write(line(0) + 0x4000 * 40, bytes(64), FULL_STRB, demand(2))
    throttled.write_reg(0x600, 0)
    throttled.write_reg(0x600, 5000)
    assert throttled.feedback_unit.working[2]["pollution"] == 0
    throttled.serial_read(line(17), prefetch(2))
    throttled.serial_read(line(17), demand(2))
    victim = throttled.serial_read(line(18), prefetch(2)).victim
    throttled.serial_read(victim, demand(3))
    throttled.serial_read(victim + 0x4000 * 100, demand(2))
    assert throttled.end_interval()[2] == 7
    assert throttled.feedback_counts(2) == dict(fills=2, used=1, late=0, pollution=0)
    assert throttled.feedback_counts(3) == dict(fills=0, used=0, late=0, pollution=0)

    victim = throttled.serial_read(line(19), prefetch(2)).victim
    throttled.serial_read(line(19), demand(2))
    throttled.serial_read(victim, demand(2))
    assert throttled.end_interval()[2] == 6
    assert throttled.feedback_counts(2) == dict(fills=1, used=1, late=0, pollution=1)


def test_late_prefetch_steps_up(throttled):
    throttled.write_reg(0x614, 4)
    throttled.serial_read(line(0), prefetch(5))
    assert throttled.end_interval()[5] == 4

    throttled.hold_fill(line(1))
    throttled.serial_read(line(1), prefetch(5))
    throttled.serial_read(line(1), make_user(part=6, core=6))
    throttled.release_fill(line(1))
    throttled.serial_read(line(1), make_user(part=6, core=6))
    assert throttled.end_interval()[5] == 5
    assert throttled.feedback_unit.rules[5] == "step up"
    assert throttled.feedback_counts(5) == dict(fills=1, used=1, late=1, pollution=0)
    assert throttled.feedback_counts(6) == dict(fills=0, used=0, late=0, pollution=0)

    # No prefetch in an interval leaves the level alone.
    assert throttled.end_interval()[5] == 5


def test_minimum_above_level(throttled):
    fill_set(throttled, demand(0), count=16)
    throttled.write_reg(0x614, 5)
    throttled.serial_read(line(16), prefetch(7))
    throttled.serial_read(line(16), demand(7))
    throttled.serial_read(line(0), demand(7))
    assert throttled.end_interval()[7] == 6

    throttled.write_reg(0x614, 7)
    victim = throttled.serial_read(line(17), prefetch(7)).victim
    throttled.serial_read(line(17), demand(7))
    throttled.serial_read(victim, demand(7))
    assert throttled.end_interval()[7] == 6
    throttled.serial_read(line(18), prefetch(7))
    assert throttled.end_interval()[7] == 7


def test_counts_saturate(throttled):
    for _ in range(70000):
        throttled.feedback_unit.count("fills", 9)
    throttled.end_interval()
    assert throttled.read_reg(0x700 + 0x90) == 0xFFFF


def test_feedback_stopped_or_left_out():
    model = SliceModel(sets=SETS, mshrs=16, predictor=True, join=False, feedback=True)
    model.serial_read(line(0), prefetch(1))
    with pytest.raises(RuntimeError):
        model.end_interval()
    model.write_reg(0x600, 100)
    assert model.feedback_unit.working[1]["fills"] == 0

    lean = SliceModel(sets=SETS, mshrs=16, predictor=False, join=False, feedback=False)
    lean.write_reg(0x600, 100)
    lean.write_reg(0x614, 3)
    lean.serial_read(line(0), prefetch(1))
    assert (lean.read_reg(0x600), lean.read_reg(0x614), lean.read_reg(0x640), lean.read_reg(0x700)) == (100, 3, 7, 0)
    assert lean.throttle_levels == (1 << 48) - 1
    with pytest.raises(RuntimeError):
        lean.end_interval()


# Maintenance engine

from .crl_maint_model import (OP_CLEAN, OP_FLUSH, OP_INVALIDATE, SCOPE_LINE, SCOPE_PARTITION,  # noqa: E402
                              SCOPE_SLICE, Command, RacingImage, command_value, target_value)

MAINT_CMD = 0x100
MAINT_TARGET = 0x104
MAINT_STATUS = 0x108


def start(model, op, scope, **target):
    model.write_reg(MAINT_TARGET, target_value(**target))
    outcome = model.write_reg(MAINT_CMD, command_value(op, scope))
    assert model.read_reg(MAINT_STATUS) == 0x1
    model.maint.complete()
    assert model.read_reg(MAINT_STATUS) == 0x2
    return outcome


def dirty_mix(model):
    """Ways 0 to 3 of set 0: dirty part 1, clean part 1, dirty part 2, clean part 2."""
    data = [bytes([index + 1]) * 64 for index in range(4)]
    for index in range(4):
        model.preload(line(index), bytes([0xE0 + index]) * 64)
    model.serial_write(line(0), data[0], FULL_STRB, make_user(part=1))
    model.serial_read(line(1), make_user(part=1))
    model.serial_write(line(2), data[2], FULL_STRB, make_user(part=2))
    model.serial_read(line(3), make_user(part=2))
    return data


def test_clean_writes_back_and_keeps_lines(model):
    data = dirty_mix(model)
    outcome = start(model, OP_CLEAN, SCOPE_SLICE)
    assert outcome.mem_writes == [(line(0), data[0], FULL_STRB), (line(2), data[2], FULL_STRB)]
    assert model.memory[line(0)] == data[0]
    assert [model.line_state(line(index))["dirty"] for index in range(4)] == [False] * 4
    assert model.counters(1) == dict(hits=0, misses=2, evictions=0, writebacks=1, occupancy=2)
    assert model.serial_read(line(0), make_user(part=1)).kind == "hit"

    # Nothing is dirty any more, so a second clean writes nothing.
    assert start(model, OP_CLEAN, SCOPE_SLICE).mem_writes == []


def test_invalidate_discards_dirty_data(model):
    data = dirty_mix(model)
    outcome = start(model, OP_INVALIDATE, SCOPE_PARTITION, part=1)
    assert outcome.mem_writes == []
    assert outcome.invalidated == [line(0), line(1)]
    assert model.counters(1) == dict(hits=0, misses=2, evictions=0, writebacks=0, occupancy=0)
    assert model.counters(2)["occupancy"] == 2

    again = model.serial_read(line(0), make_user(part=1))
    assert (again.kind, again.data, again.mem_reads) == ("miss", b"\xe0" * 64, [line(0)])
    assert model.serial_read(line(2), make_user(part=2)).data == data[2]


def test_flush_of_one_line(model):
    data = dirty_mix(model)
    outcome = start(model, OP_FLUSH, SCOPE_LINE, set_index=0, way=2)
    assert outcome.mem_writes == [(line(2), data[2], FULL_STRB)]
    assert model.line_state(line(2)) is None
    assert model.counters(2) == dict(hits=0, misses=2, evictions=0, writebacks=1, occupancy=1)

    # An invalid way and a set beyond the build's set bits
    assert start(model, OP_FLUSH, SCOPE_LINE, set_index=0, way=9).invalidated == []
    assert start(model, OP_FLUSH, SCOPE_LINE, set_index=SETS, way=0).invalidated == [line(0)]


def test_maintenance_registers(model):
    model.write_reg(MAINT_TARGET, 0xFFFF_FFFF)
    assert model.read_reg(MAINT_TARGET) == 0x0F0F_07FF
    model.write_reg(MAINT_TARGET, 0, strb=0x4)
    assert model.read_reg(MAINT_TARGET) == 0x0F00_07FF

    # OP zero and a command without byte lane 0 do nothing, scope 3 is refused
    assert model.write_reg(MAINT_CMD, 0x20) is None
    assert model.write_reg(MAINT_CMD, 0x23, strb=0xE) is None
    assert model.read_reg(MAINT_STATUS) == 0
    assert model.write_reg(MAINT_CMD, 0x33) is None
    assert (model.read_reg(MAINT_CMD), model.read_reg(MAINT_STATUS)) == (0, 0x4)

    model.write_reg(MAINT_STATUS, 0x4, strb=0x2)
    assert model.read_reg(MAINT_STATUS) == 0x4
    model.write_reg(MAINT_STATUS, 0x7)
    assert model.read_reg(MAINT_STATUS) == 0

    # A start while busy is refused and keeps the running command
    model.write_reg(MAINT_CMD, 0xFFFF_FF21)
    assert (model.read_reg(MAINT_CMD), model.read_reg(MAINT_STATUS)) == (0x21, 0x1)
    model.write_reg(MAINT_CMD, 0x13)
    assert (model.read_reg(MAINT_CMD), model.read_reg(MAINT_STATUS)) == (0x21, 0x5)
    model.write_reg(MAINT_STATUS, 0x1)
    assert model.read_reg(MAINT_STATUS) == 0x5
    model.maint.complete()
    assert model.read_reg(MAINT_STATUS) == 0x6

    model.maint.init_walk = True
    model.write_reg(MAINT_STATUS, 0x6)
    model.write_reg(MAINT_CMD, 0x13)
    assert model.read_reg(MAINT_STATUS) == 0x4


def test_maintenance_visits(model):
    assert model.read_reg(0x10C) == 0
    with pytest.raises(RegisterError):
        model.write_reg(0x10C, 1)
    start(model, OP_CLEAN, SCOPE_SLICE)
    assert model.read_reg(0x10C) is None


def test_maintenance_interrupt(model):
    model.write_reg(0x018, 0xFF)
    assert model.read_reg(0x018) == 0x7
    start(model, OP_CLEAN, SCOPE_SLICE)
    assert model.irq
    model.write_reg(0x018, 0x3)
    assert not model.irq
    model.write_reg(0x018, 0x4)
    model.write_reg(MAINT_STATUS, 0x2)
    assert not model.irq


def test_release_without_engine():
    lean = SliceModel(sets=SETS, mshrs=16, predictor=False, join=False, feedback=False, maintenance=False)
    with pytest.raises(RegisterError):
        lean.read_reg(MAINT_STATUS)
    with pytest.raises(RegisterError):
        lean.write_reg(MAINT_CMD, 0x21)
    lean.write_reg(0x018, 0x7)
    assert lean.read_reg(0x018) == 0x3


def test_join_release_flushes_join_lines():
    joined = SliceModel(sets=SETS, mshrs=16, predictor=False, join=True, feedback=False)
    joined.write_reg(0x200 + 5 * 0x20, 0x1FFF)
    joined.write_reg(0x014, 5 << 4 | 1)
    for index in range(13):
        joined.serial_write(line(index), bytes([index]) * 64, FULL_STRB, make_user(part=index % 3, join_build=True))
    assert joined.counters(5)["occupancy"] == 13
    outcome = start(joined, OP_FLUSH, SCOPE_PARTITION, part=5)
    assert [written for written, _, _ in outcome.mem_writes] == [line(index) for index in range(13)]
    assert joined.counters(5) == dict(hits=0, misses=0, evictions=0, writebacks=13, occupancy=0)


def test_racing_invalidate_allows_either_value():
    memory = {line(0): b"\x01" * 64}
    image = {line(0): b"\x02" * 64, line(1): b"\x03" * 64}
    view = RacingImage(lambda at: image.get(at, memory.get(at, ZERO_LINE)),
                       lambda at: memory.get(at, ZERO_LINE), [line(0), line(1)], write_backs=False)
    command = Command(OP_INVALIDATE, SCOPE_PARTITION, part=1)
    view.start(command, lambda at: at == line(0))
    assert view.read(line(0)) == {b"\x01" * 64, b"\x02" * 64}
    assert view.read(line(1)) == {b"\x03" * 64}

    view.write(line(0), b"\x0a" * 64, 0x1)
    assert view.read(line(0)) == {b"\x0a" + b"\x01" * 63, b"\x0a" + b"\x02" * 63, b"\x01" * 64}

    # Completion leaves only the values of a visit already made
    view.complete()
    assert view.read(line(0)) == {b"\x0a" + b"\x01" * 63, b"\x01" * 64}
    view.write(line(0), b"\x0b" * 64, 0x2)
    assert view.read(line(0)) == {b"\x0a\x0b" + b"\x01" * 62, b"\x01\x0b" + b"\x01" * 62}
    assert view.read(line(1)) == {b"\x03" * 64}


def test_racing_read_after_visit():
    view = RacingImage(lambda at: b"\x02" * 64, lambda at: b"\x01" * 64, [line(0)], write_backs=False)
    view.start(Command(OP_INVALIDATE, SCOPE_SLICE), lambda at: True)
    assert view.unvisited(line(0)) == {b"\x02" * 64}
    view.visit_seen(line(0))
    assert view.read(line(0)) == {b"\x01" * 64}
    view.write(line(0), b"\x07" * 64, 0x1)
    assert view.read(line(0)) == {b"\x07" + b"\x01" * 63, b"\x01" * 64}


def test_racing_flush_keeps_one_value():
    view = RacingImage(lambda at: b"\x02" * 64, lambda at: b"\x01" * 64, [line(0)])
    view.start(Command(OP_FLUSH, SCOPE_SLICE), lambda at: True)
    view.write(line(0), b"\x05" * 64, FULL_STRB)
    assert view.read(line(0)) == {b"\x05" * 64}
    with pytest.raises(RuntimeError):
        view.memory_after(line(0))
    view.complete()
    assert view.memory_after(line(0)) == {b"\x02" * 64, b"\x05" * 64}
    assert view.memory_after(line(1)) == {b"\x02" * 64}


# Partition carried downstream

def test_miss_and_write_back_carry_owner(model):
    miss = model.serial_write(line(0), bytes(64), 0xFF, make_user(part=3))
    assert (miss.mem_reads, miss.read_parts) == ([line(0)], [3])
    for index in range(1, 16):
        model.serial_read(line(index), make_user(part=7))
    evicting = model.serial_read(line(16), make_user(part=9))
    assert evicting.read_parts == [9]
    assert ([written for written, _, _ in evicting.mem_writes], evicting.write_parts) == ([line(0)], [3])


def test_stash_and_noalloc_partitions(model):
    model.write_reg(0x010, 6)
    stash = model.serial_write(line(0), bytes(64), 0xF, make_user(part=2, stash=True))
    assert stash.read_parts == [6]
    model.write_reg(0x200 + 4 * 0x20, 0)
    write = model.serial_write(line(1), bytes(64), 0xF0, make_user(part=4))
    assert (write.kind, write.write_parts) == ("noalloc", [4])
    read = model.serial_read(line(2), make_user(part=4))
    assert (read.kind, read.read_parts) == ("noalloc", [4])


def test_promoted_prefetch_keeps_its_partition(predicted):
    predicted.hold_fill(line(0))
    first = predicted.serial_read(line(0), make_user(part=5, prefetch=True))
    merged = predicted.serial_read(line(0), make_user(part=1))
    assert (first.read_parts, merged.read_parts) == ([5], [])
    assert predicted.mshr_part(line(0)) == 5
    predicted.release_fill(line(0))
    assert predicted.line_state(line(0))["owner"] == 5


def test_error_fill_write_goes_out_with_requester(model):
    model.fill_error(line(0))
    outcome = model.serial_write(line(0), bytes(range(64)), 0xF00, make_user(part=11))
    assert (outcome.read_parts, outcome.write_parts) == ([11], [11])


def test_join_line_written_back_by_join_partition():
    joined = SliceModel(sets=SETS, mshrs=16, predictor=False, join=True, feedback=False)
    joined.write_reg(0x200 + 5 * 0x20, 0x0001)
    joined.write_reg(0x014, 5 << 4 | 1)
    build = joined.serial_write(line(0), bytes(64), 0xF, make_user(part=2, join_build=True))
    assert build.read_parts == [5]
    outcome = start(joined, OP_FLUSH, SCOPE_PARTITION, part=5)
    assert outcome.write_parts == [5]
