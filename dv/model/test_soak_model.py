"""Unit tests of the soak image."""

from crl_maint_model import OP_FLUSH, OP_INVALIDATE, SCOPE_LINE, SCOPE_PARTITION, SCOPE_SLICE, Command
from crl_soak_model import SoakImage, strobe_mask

LINE = 0x1000
OTHER = 0x2040


class Memory:
    def __init__(self):
        self.log = {}

    def set(self, line, cycle, value):
        self.log.setdefault(line, []).append((cycle, value))

    def since(self, line, cycle):
        entries = self.log.get(line, [])
        found = {value for at, value in entries if at >= cycle}
        before = [value for at, value in entries if at < cycle]
        found.add(before[-1] if before else 0)
        return found


def image_with(memory, values):
    image = SoakImage(memory.since, lambda line: (line >> 6) & 0xFF)
    for line, value in values.items():
        memory.set(line, 0, value)
        image.add(line, value)
    return image


def test_writes_merge_in_order():
    memory = Memory()
    image = image_with(memory, {LINE: 0x1111})
    image.write(LINE, 0xAB, 0x1)
    token = image.accept_read(LINE, 10)
    assert image.allowed(token) == {0x11AB}
    image.write(LINE, 0xCD00, 0x2)
    assert image.allowed(token) == {0x11AB}
    assert image.allowed(image.accept_read(LINE, 11)) == {0xCDAB}


def test_flush_loses_nothing():
    memory = Memory()
    image = image_with(memory, {LINE: 0x1111})
    image.write(LINE, 0x22, 0x1)
    image.start(Command(OP_FLUSH, SCOPE_SLICE), 20)
    image.write(LINE, 0x3300, 0x2)
    assert image.allowed(image.accept_read(LINE, 21)) == {0x3322}
    memory.set(LINE, 30, 0x1122)
    assert image.complete(lambda line: 0x1122) == []
    # Memory older than the start is a lost write-back.
    image.start(Command(OP_FLUSH, SCOPE_SLICE), 40)
    assert image.complete(lambda line: 0x1111) == [LINE]


def test_invalidate_branches_then_settles():
    memory = Memory()
    image = image_with(memory, {LINE: 0x1111, OTHER: 0x5555})
    image.write(LINE, 0x22, 0x1)
    image.add_owner(LINE, 3)
    image.add_owner(OTHER, 4)
    image.start(Command(OP_INVALIDATE, SCOPE_PARTITION, part=3), 50)
    image.write(LINE, 0x4400, 0x2)
    image.write(OTHER, 0x66, 0x1)
    during = image.allowed(image.accept_read(LINE, 51))
    # Visit still to come, visit before the write (memory 0x1111 then the write), or after it
    assert during == {0x4422, 0x4411, 0x1111}
    assert image.allowed(image.accept_read(OTHER, 51)) == {0x5566}
    image.complete(lambda line: 0)
    # Partition 3 is the only owner, so the visit has surely been made.
    assert image.state(LINE).values == {0x4411, 0x1111}
    token = image.accept_read(LINE, 60)
    image.seen(token, 0x4411)
    assert image.state(LINE).values == {0x4411}


def test_line_command_keeps_both_branches():
    memory = Memory()
    image = image_with(memory, {LINE: 0x1111})
    image.write(LINE, 0x22, 0x1)
    image.start(Command(OP_INVALIDATE, SCOPE_LINE, set_index=(LINE >> 6) & 0xFF, way=2), 70)
    image.complete(lambda line: 0)
    assert image.state(LINE).values == {0x1122, 0x1111}


def test_read_after_later_invalidate_start_may_see_memory():
    memory = Memory()
    image = image_with(memory, {LINE: 0x1111})
    image.write(LINE, 0x22, 0x1)
    token = image.accept_read(LINE, 80)
    image.start(Command(OP_INVALIDATE, SCOPE_SLICE), 81)
    assert image.allowed(token) == {0x1122, 0x1111}


def test_strobe_mask():
    assert strobe_mask(0b101) == 0xFF00FF


def test_invalidate_history_holds_values_between_writes():
    memory = Memory()
    image = image_with(memory, {LINE: 0x1111})
    image.add_owner(LINE, 4)
    image.start(Command(OP_INVALIDATE, SCOPE_SLICE), 20)
    image.write(LINE, 0xAAAA, 0x3)
    image.write(LINE, 0x00BB, 0x1)
    image.write(LINE, 0xCCCC, 0x3)
    image.complete(lambda line: 0x1111)
    # The visit fell between the first two writes, and memory saw the line before the third.
    assert 0x11BB in image.state(LINE).history
    assert 0x11BB not in image.state(LINE).values


FULL = (1 << 64) - 1


def test_versions_number_writes_in_order():
    memory = Memory()
    image = image_with(memory, {LINE: 0x1111})
    image.write(LINE, 0x22, 0x1, cycle=5)
    image.write(LINE, 0x3300, 0x2, cycle=9)
    assert image.memory_versions(LINE, 0x1111, FULL, 20) == {0}
    assert image.memory_versions(LINE, 0x1122, FULL, 20) == {1}
    assert image.memory_versions(LINE, 0x3322, FULL, 20) == {2}
    # A version cannot reach memory before its write was accepted.
    assert image.memory_versions(LINE, 0x3322, FULL, 8) == set()
    # A noalloc write carries its own bytes.
    assert image.memory_versions(LINE, 0x3300, 0x2, 20) == {2}
    assert image.memory_versions(LINE, 0x4400, 0x2, 20) == set()


def test_rewritten_value_keeps_both_versions():
    memory = Memory()
    image = image_with(memory, {LINE: 0x1111})
    image.write(LINE, 0x22, 0x1)
    image.write(LINE, 0x22, 0x1)
    assert image.memory_versions(LINE, 0x1122, FULL, 1) == {1, 2}


def test_invalidate_branch_takes_versions_of_its_writes():
    memory = Memory()
    image = image_with(memory, {LINE: 0x1111})
    image.add_owner(LINE, 4)
    image.write(LINE, 0x22, 0x1, cycle=10)
    image.start(Command(OP_INVALIDATE, SCOPE_SLICE), 20)
    image.write(LINE, 0xAA00, 0x2, cycle=21)
    image.write(LINE, 0xBB0000, 0x4, cycle=22)
    image.complete(lambda line: 0x1111)
    # The visit came before write 2, so memory's 0x1111 took writes 2 and 3.
    assert image.memory_versions(LINE, 0xBBAA11, FULL, 30) == {3}
    assert image.memory_versions(LINE, 0xAA11, FULL, 30) == {2}
    # Or just before write 3, and a line that lost its writes goes back to version 0.
    assert image.memory_versions(LINE, 0xBB1111, FULL, 30) == {3}
    assert image.memory_versions(LINE, 0x1111, FULL, 30) == {0}
