"""Unit tests of the downstream partition check, on hand-made port traffic."""

from types import SimpleNamespace

import pytest

from crl_model import FULL_STRB, SliceModel, make_user
from crl_part_check import PartitionCheck

LINE = 0x4000


class Failed(Exception):
    pass


def fail(message):
    raise Failed(message)


@pytest.fixture
def check():
    model = SliceModel(sets=256, mshrs=16, predictor=False, join=False, feedback=False)
    env = SimpleNamespace(model=model, mem=SimpleNamespace(fill_errors={}), fail=fail)
    return PartitionCheck(env)


def request(check, kind, part, enter, done=None, strb=FULL_STRB, data=bytes(64), stash=False, prefetch=False):
    user = make_user(part=part, stash=stash, prefetch=prefetch)
    entry = SimpleNamespace(kind=kind, user=user, strb=strb if kind == "write" else 0, data=data, length=0,
                            line=LINE, enter_cycle=enter, done_cycle=done)
    check.enter(entry)
    return entry


def test_read_answered_before_the_fill_did_not_miss(check):
    request(check, "read", 1, 10, done=40)
    request(check, "write", 2, 20, strb=0xF)
    check.on_ar(30, LINE, 0, 2)
    check.on_fill(50, 0)
    check.check()
    check.clear()
    request(check, "read", 1, 10, done=40)
    request(check, "write", 2, 20, strb=0xF)
    check.on_ar(30, LINE, 0, 1)
    check.on_fill(50, 0)
    with pytest.raises(Failed, match="carries partition 1, expected one of 2"):
        check.check()


def test_write_back_carries_owner_from_the_miss(check):
    request(check, "read", 3, 10, done=60)
    check.on_ar(15, LINE, 0, 3)
    check.on_fill(50, 0)
    data = bytes(range(64))
    request(check, "write", 7, 70, strb=0xFF, data=data)
    check.on_aw(200, LINE, data, FULL_STRB, 3)
    check.check()
    check.on_aw(300, LINE, data, FULL_STRB, 7)
    with pytest.raises(Failed, match="expected one of 3"):
        check.check()


def test_noalloc_write_known_by_its_bytes(check):
    request(check, "write", 4, 10, strb=0xF0, data=bytes([1]) * 64)
    request(check, "write", 5, 12, strb=0xF0, data=bytes([2]) * 64)
    check.on_aw(20, LINE, bytes([2]) * 64, 0xF0, 5)
    check.check()
    check.on_aw(30, LINE, bytes([2]) * 64, 0xF0, 4)
    with pytest.raises(Failed, match="expected one of 5"):
        check.check()


def test_stash_partition_taken_while_the_request_was_in(check):
    check.model.write_reg(0x010, 9)
    check.sample(5)
    request(check, "write", 2, 10, strb=0xF, stash=True)
    check.on_ar(30, LINE, 0, 11)
    check.model.write_reg(0x010, 11)
    check.sample(500)
    with pytest.raises(Failed, match="carries partition 11, expected one of 9"):
        check.check()


def test_each_miss_has_its_own_allocator(check):
    request(check, "write", 2, 10, strb=0xF)
    check.on_ar(30, LINE, 0, 2)
    check.on_fill(60, 0)
    check.on_ar(90, LINE, 1, 2)
    with pytest.raises(Failed, match="expected none"):
        check.check()
