"""Self-tests of the reference model, with expectations worked out by hand."""

import pytest

from .crl_model import FULL_STRB, ZERO_LINE, SliceModel, make_user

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
