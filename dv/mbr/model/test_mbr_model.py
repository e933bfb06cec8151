# Checks of the regulator model against hand-worked cases

import pytest

from crl_mbr_model import (
    BEAT,
    BURST,
    CLASS_0,
    CLASS_1,
    CLASS_2,
    CLASS_NONE,
    LEVEL_FLOOR,
    LIMIT,
    MAX_LEVEL,
    MAX_RATE,
    MBR_ID,
    MIN_LEVEL,
    MIN_RATE,
    PORT_BURST,
    READ_BEATS,
    REG_CTRL,
    REG_DEPTHS,
    REG_ERR_ADDR_HI,
    REG_ERR_ADDR_LO,
    REG_ERR_COUNT,
    REG_ERR_ID,
    REG_ERR_STATUS,
    REG_ID,
    REG_IRQ_ENABLE,
    REG_PORT_LEVEL,
    REG_PORT_RATE,
    THROTTLED,
    WRITE_BEATS,
    MbrModel,
    bucket_next,
    id_hash,
    part_reg,
    rate_code,
)


def idle(model, cycles=1):
    for _ in range(cycles):
        assert model.step(0, 0, 0, 0) == []


def test_bucket_formula():
    assert bucket_next(10 * BEAT, 0x800, 64 * BEAT, 1) == 9 * BEAT + 0x800
    assert bucket_next(64 * BEAT, 0x2000, 64 * BEAT, 0) == 64 * BEAT
    assert bucket_next(-2 * BEAT + 1, 0, 64 * BEAT, 2) == LEVEL_FLOOR
    assert bucket_next(100 * BEAT, 0, 8 * BEAT, 0) == 8 * BEAT
    assert bucket_next(0, 1, 4 * BEAT, 1) == -BEAT + 1


def test_id_hash():
    assert id_hash(0) == 0
    assert id_hash(0x3FF) == 0xF ^ 0xF ^ 0x3
    assert id_hash(0x123) == 1 ^ 2 ^ 3
    assert rate_code(0.5) == 0x800
    assert rate_code(0.94) == 3850


def test_reset_values():
    model = MbrModel()
    assert model.read(REG_ID) == (MBR_ID, 0)
    assert model.read(REG_CTRL) == (1, 0)
    assert model.read(REG_PORT_RATE) == (0x2000, 0)
    assert model.read(REG_DEPTHS) == (0x100404, 0)
    assert model.read(REG_PORT_LEVEL) == (4 * BEAT, 0)
    assert model.read(REG_IRQ_ENABLE) == (0, 0)
    assert model.read(part_reg(15, MIN_RATE)) == (0, 0)
    assert model.read(part_reg(15, MAX_RATE)) == (0x2000, 0)
    assert model.read(part_reg(3, BURST)) == (64, 0)
    assert model.read(part_reg(3, MIN_LEVEL)) == (64 * BEAT, 0)
    assert model.read(0x018) == (0, 1)
    assert model.read(0x038) == (0, 1)
    assert model.read(part_reg(2, 0x24)) == (0, 1)
    assert model.read(part_reg(16, MIN_RATE)) == (0, 1)
    assert model.read(REG_CTRL | 3) == (1, 0)


def test_access_rules():
    model = MbrModel()
    assert model.write(REG_ID, 0) == 1
    assert model.write(part_reg(1, MIN_LEVEL), 0) == 1
    assert model.write(0x0FC, 0) == 1
    assert model.write(part_reg(1, MIN_RATE), 0x12345, strb=0x1) == 0
    assert model.read(part_reg(1, MIN_RATE)) == (0x45, 0)
    assert model.write(part_reg(1, MIN_RATE), 0xFFFF, strb=0x2) == 0
    assert model.read(part_reg(1, MIN_RATE)) == (0x3F45, 0)
    assert model.write(part_reg(1, BURST), 0) == 0
    assert model.read(part_reg(1, BURST)) == (1, 0)
    assert model.write(part_reg(1, LIMIT), 3) == 0
    assert model.read(part_reg(1, LIMIT)) == (1, 0)
    assert model.write(REG_CTRL, 0, strb=0) == 0
    assert model.read(REG_CTRL) == (1, 0)


def test_classes_and_port_bucket():
    model = MbrModel(parts=4)
    state = model.partitions[0]
    state.minb = 0
    assert model.class_of(0) == CLASS_0
    state.minb = -1
    assert model.class_of(0) == CLASS_1
    state.maxb = -1
    assert model.class_of(0) == CLASS_2
    state.hard_limit = 1
    assert model.class_of(0) == CLASS_NONE
    model.enable = 0
    assert model.class_of(0) == CLASS_1
    model.enable = 1
    model.portb = -1
    assert not model.may_issue(CLASS_1) and not model.may_issue(CLASS_2) and model.may_issue(CLASS_0)


def test_round_robin_and_classes():
    model = MbrModel(parts=4)
    for part in range(4):
        model.partitions[part].minb = -BEAT
    # First pick is free, then the pointer follows the grant
    assert model.check_arbitration("ar", 0b0110, 0b0100) == []
    assert model.check_arbitration("ar", 0b0111, 0b0001) == []
    assert model.check_arbitration("ar", 0b0111, 0b0001) != []
    assert model.check_arbitration("ar", 0b0000, 0b0000) == []
    # A class 0 head wins over the pointer
    model.partitions[3].minb = 0
    assert model.expected_grants("aw", 0b1111) == {3}
    assert model.check_arbitration("aw", 0b1001, 0b0001) != []
    # No grant while the port bucket holds classes 1 and 2
    model.partitions[3].minb = -BEAT
    model.portb = -1
    assert model.check_arbitration("ar", 0b1111, 0b0010) != []
    assert model.check_arbitration("ar", 0b1111, 0) == []


def test_grants_charge_buckets_and_counters():
    model = MbrModel(parts=2)
    model.port_rate = 0x800
    model.partitions[1].max_rate = 0
    model.partitions[1].min_rate = 0
    model.partitions[0].max_rate = 0
    model.partitions[0].min_rate = 0
    model.pointer = {"ar": 1, "aw": 1}
    assert model.step(0b10, 0b10, 0b10, 0b10) == []
    state = model.partitions[1]
    assert state.minb == 62 * BEAT and state.maxb == 62 * BEAT
    assert model.portb == PORT_BURST - 2 * BEAT + 0x800
    assert model.read(part_reg(1, READ_BEATS)) == (1, 0)
    assert model.read(part_reg(1, WRITE_BEATS)) == (1, 0)
    assert model.read(REG_PORT_LEVEL) == (2 * BEAT + 0x800, 0)


def test_rate_write_and_burst_cut():
    model = MbrModel(parts=1)
    model.write(part_reg(0, MAX_RATE), 0)
    model.write(part_reg(0, BURST), 8)
    assert model.partitions[0].maxb == 64 * BEAT
    idle(model)
    assert model.partitions[0].maxb == 8 * BEAT
    model.write(part_reg(0, MIN_RATE), 0x400)
    model.partitions[0].minb = 0
    idle(model)
    assert model.read(part_reg(0, MIN_LEVEL)) == (0x400, 0)


def test_negative_level_reads_sign_extended():
    model = MbrModel(parts=1)
    model.partitions[0].maxb = -BEAT
    assert model.read(part_reg(0, MAX_LEVEL)) == (0xFFFFF000, 0)


def test_throttled_and_clear_wins():
    model = MbrModel(parts=2)
    model.partitions[1].hard_limit = 1
    model.partitions[1].maxb = -BEAT
    model.partitions[1].max_rate = 0
    model.step(0b10, 0, 0, 0)
    model.step(0b10, 0b10, 0, 0)
    assert model.read(part_reg(1, THROTTLED)) == (2, 0)
    model.step(0b10, 0, 0, 0)
    model.write(part_reg(1, THROTTLED), 0, strb=0)
    assert model.read(part_reg(1, THROTTLED)) == (0, 0)


def test_error_recording():
    model = MbrModel()
    model.irq_enable = 1
    model.step(0, 0, 0, 0, [(False, 0x1234_5678_9ABC, 0x2A5), (True, 0x40, 7)])
    assert model.read(REG_ERR_STATUS) == (1, 0)
    assert model.read(REG_ERR_ADDR_LO) == (0x5678_9ABC, 0)
    assert model.read(REG_ERR_ADDR_HI) == (0x1234, 0)
    assert model.read(REG_ERR_ID) == (0x2A5, 0)
    assert model.read(REG_ERR_COUNT) == (2, 0)
    assert model.irq == 1
    model.step(0, 0, 0, 0, [(True, 0x80, 9)])
    assert model.read(REG_ERR_ADDR_LO) == (0x5678_9ABC, 0)
    model.write(REG_ERR_STATUS, 1)
    assert model.read(REG_ERR_STATUS) == (0, 0) and model.irq == 0
    model.step(0, 0, 0, 0, [(True, 0x80, 9)])
    assert model.read(REG_ERR_STATUS) == (3, 0)
    model.write(REG_ERR_COUNT, 0, strb=0)
    assert model.read(REG_ERR_COUNT) == (0, 0)


@pytest.mark.parametrize("rate", [0.25, 0.5, 0.94])
def test_long_run_rate(rate):
    """A partition granted whenever it may issue gets its MAX_RATE under a hard limit."""
    model = MbrModel(parts=1)
    model.write(part_reg(0, MAX_RATE), rate_code(rate))
    model.write(part_reg(0, LIMIT), 1)
    model.write(part_reg(0, BURST), 4)
    grants = 0
    cycles = 8000
    for _ in range(cycles):
        grant = int(model.class_of(0) != CLASS_NONE)
        grants += grant
        model.step(1, 0, grant, 0)
    assert grants <= rate * cycles + 4 + 2
    assert grants >= rate * cycles - 4
