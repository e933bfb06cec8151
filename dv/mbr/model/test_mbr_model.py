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


def hold_model():
    model = MbrModel(parts=4)
    for part in range(4):
        model.partitions[part].min_rate = 0
        model.partitions[part].max_rate = 0
        model.partitions[part].minb = -BEAT
    model.partitions[0].minb = 0
    model.pointer = {"ar": 0, "aw": 0}
    return model


def test_cross_channel_hold():
    # A class 0 reader stalled on AR holds the class 1 writer on AW from the next cycle
    model = hold_model()
    assert model.stall_of(0b0001) is True
    assert model.stall_of(0b0010) is False
    assert model.step(0, 0b0010, 0, 0b0010, rd_stalled=0b0001) == []
    assert model.step(0, 0b0010, 0, 0b0010) != []
    model = hold_model()
    assert model.step(0, 0b0010, 0, 0b0010, rd_stalled=0b0001) == []
    assert model.step(0, 0b0010, 0, 0) == []
    assert model.read(part_reg(1, THROTTLED)) == (1, 0)
    assert model.step(0, 0b0010, 0, 0) != []

    # A class 0 writer still issues, and the class 1 writer beside it counts as held
    model = hold_model()
    model.step(0, 0, 0, 0, rd_stalled=0b0001)
    assert model.step(0, 0b0011, 0, 0b0001) == []
    assert model.read(part_reg(1, THROTTLED)) == (1, 0)
    assert model.read(part_reg(0, THROTTLED)) == (0, 0)

    # The other direction, and a stalled class 1 head holds nothing
    model = hold_model()
    model.step(0, 0, 0, 0, wr_stalled=0b0001)
    assert model.step(0b0100, 0, 0, 0, wr_stalled=0b0010) == []
    assert model.step(0b0100, 0, 0, 0) != []

    # The stall is judged with the classes of its own cycle
    model = hold_model()
    model.partitions[0].minb = -1
    model.partitions[0].min_rate = 1
    model.step(0, 0, 0, 0, rd_stalled=0b0001)
    assert model.class_of(0) == CLASS_0
    assert model.step(0, 0b0010, 0, 0b0010) == []

    # No hold while regulation is disabled in the cycle of the hold
    model = hold_model()
    model.step(0, 0, 0, 0, rd_stalled=0b0001)
    model.enable = 0
    assert model.step(0, 0b0010, 0, 0b0010) == []
    assert model.read(part_reg(1, THROTTLED)) == (0, 0)


def test_cross_channel_hold_unknown():
    # A possible stall accepts either grant in the next cycle, and the grant settles THROTTLED
    model = hold_model()
    assert model.stall_of((0, 0b0001)) is None
    model.step(0, 0, 0, 0, rd_stalled=(0, 0b0001))
    assert model.step(0, 0b0010, 0, 0b0010, rd_stalled=(0, 0b0001)) == []
    assert model.read(part_reg(1, THROTTLED)) == (0, 0)
    assert model.step(0, 0b0010, 0, 0, rd_stalled=(0, 0b0001)) == []
    assert model.read(part_reg(1, THROTTLED)) == (1, 0)

    # With a class 0 grant the hold stays unknown, so THROTTLED may be one higher
    assert model.step(0, 0b0011, 0, 0b0001, rd_stalled=(0, 0b0001)) == []
    addr = part_reg(1, THROTTLED)
    value, _ = model.read(addr)
    slack = model.read_slack(addr)
    assert (value, slack) == (1, 1)
    assert model.accepts(addr, 2, value, slack) and not model.accepts(addr, 3, value, slack)
    assert not model.accepts(addr, 0, value, slack)
    idle(model)
    model.settle(addr, 2, value, slack)
    assert model.read(addr) == (2, 0) and model.read_slack(addr) == 0

    # Still a wrong class 0 pick under either value
    model.step(0, 0, 0, 0, rd_stalled=(0, 0b0001))
    assert model.step(0, 0b0011, 0, 0) != []


def test_cross_channel_hold_by_queue():
    # A read granted in class 0 holds classes 1 and 2 on AW from the next cycle until taken,
    # although its partition has dropped to class 1 with the grant
    model = hold_model()
    assert model.step(0b0001, 0b0010, 0b0001, 0b0010) == []
    assert model.class_of(0) == CLASS_1
    assert model.step(0, 0b0010, 0, 0) == []
    assert model.step(0, 0b0010, 0, 0) == []
    assert model.read(part_reg(1, THROTTLED)) == (2, 0)
    assert model.cross_held["aw"] == 0b0010 and model.queue_hold["aw"]
    assert model.step(0, 0b0010, 0, 0b0010) != []
    model = hold_model()
    model.step(0b0001, 0, 0b0001, 0)
    model.taken("ar")
    assert model.step(0, 0b0010, 0, 0b0010) == []

    # A class 0 writer still issues, and the class 1 reader beside it is not held
    model = hold_model()
    model.step(0b0001, 0, 0b0001, 0)
    model.partitions[2].minb = 0
    assert model.step(0b0010, 0b0110, 0b0010, 0b0100) == []
    assert model.read(part_reg(1, THROTTLED)) == (1, 0)

    # The flag goes with its entry: a class 1 read ahead of it does not end the hold
    model = hold_model()
    model.step(0b0010, 0, 0b0010, 0)
    model.step(0b0001, 0, 0b0001, 0)
    model.taken("ar")
    assert model.step(0, 0b0100, 0, 0) == []
    assert model.step(0, 0b0100, 0, 0b0100) != []
    model.taken("ar")
    assert model.step(0, 0b0100, 0, 0) != []

    # A class 1 request holds nothing, and a burst never enters the output queue
    model = hold_model()
    model.step(0b0010, 0, 0b0010, 0)
    assert model.step(0, 0b0100, 0, 0b0100) == []
    model = hold_model()
    model.step(0b0001, 0, 0b0001, 0, [(False, 0x40, 1)])
    assert not model.output["ar"]
    assert model.step(0, 0b0010, 0, 0b0010) == []

    # The AW output queue holds AR the same way
    model = hold_model()
    model.step(0, 0b0001, 0, 0b0001)
    assert model.step(0b0100, 0, 0, 0) == []
    assert model.step(0b0100, 0, 0b0100, 0) != []

    # The queue settles a possible stall, so THROTTLED has no slack
    model = hold_model()
    model.step(0b0001, 0, 0b0001, 0, rd_stalled=(0, 0b0001))
    model.partitions[0].minb = 0
    assert model.step(0, 0b0010, 0, 0, rd_stalled=(0, 0b0001)) == []
    assert model.read_slack(part_reg(1, THROTTLED)) == 0
    assert model.read(part_reg(1, THROTTLED)) == (1, 0)
    assert model.step(0, 0b0010, 0, 0b0010) != []

    # No hold while regulation is disabled in the cycle of the hold
    model = hold_model()
    model.step(0b0001, 0, 0b0001, 0)
    model.enable = 0
    assert model.step(0, 0b0010, 0, 0b0010) == []
    assert model.read(part_reg(1, THROTTLED)) == (0, 0)
