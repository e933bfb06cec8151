"""Unit tests of the soak image and of the retire rule."""

from crl_maint_model import OP_FLUSH, OP_INVALIDATE, SCOPE_LINE, SCOPE_PARTITION, SCOPE_SLICE, Command
from crl_soak_model import (DEMAND, EMPTY_WRITE, FULL_WRITE, PARTIAL_WRITE, PREFETCH, RETIRE_BOUND, LineRequest,
                             SoakImage, retirement, strobe_mask)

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


# Retirement: AR at 106, fill beat at 208, RREADY high throughout
ISSUES = [106]
FILLS = [208]
ALWAYS_READY = list(range(4000))


def retire(enter, first_beat, requests, ahead=0, fills=FILLS, issues=ISSUES, ready=ALWAYS_READY):
    return retirement(enter, first_beat, ahead, fills, issues, requests, ready)


def two_reads():
    return [LineRequest(100, DEMAND), LineRequest(110, DEMAND)]


def test_primary_read_past_bound_fails():
    found = retire(100, 1208, two_reads())
    assert found.primary and found.fill == 208 and found.issue == 106
    assert found.waited == 1000
    assert found.failed()


def test_merged_read_past_bound_fails():
    found = retire(110, 1208, two_reads())
    assert not found.primary
    assert found.waited == 1000
    assert found.failed()


def test_reads_inside_bound_pass():
    requests = two_reads()
    assert not retire(100, 208 + 40, requests).failed()
    assert not retire(110, 208 + RETIRE_BOUND, requests).failed()
    assert retire(110, 208 + RETIRE_BOUND + 1, requests).failed()


def test_wait_counts_ready_cycles_after_the_read_ahead():
    requests = two_reads()
    # The read ahead on the ID finished at 600, so only 100 cycles count.
    found = retire(110, 700, requests, ahead=600)
    assert found.start == 600 and found.waited == 100 and not found.failed()
    # RREADY low from 300 to 799 leaves 200 of the 700 cycles after the fill.
    ready = [cycle if cycle < 300 else (300 if cycle < 800 else cycle - 500) for cycle in range(4000)]
    found = retire(100, 908, requests, ready=ready)
    assert found.waited == 200 and not found.failed()


def test_read_behind_write_during_fill_left_out():
    # A full-line write entered between the primary read and the merged one.
    requests = [LineRequest(100, DEMAND), LineRequest(104, FULL_WRITE), LineRequest(110, DEMAND)]
    found = retire(110, 1208, requests)
    assert found.held_by == 104 and not found.failed()
    # The primary read has no write ahead of it.
    assert retire(100, 1208, requests).failed()
    # A write after a prefetch that may have allocated holds back a read before the AR too.
    requests = [LineRequest(96, PREFETCH), LineRequest(98, PARTIAL_WRITE), LineRequest(100, DEMAND)]
    assert retire(100, 1208, requests).held_by == 98


def test_write_before_the_fill_keeps_the_read():
    # Answered before the fill beat, the read at 50 came before the allocator, and so did the
    # write at 80 with no request that may allocate between them.
    requests = [LineRequest(50, DEMAND, answered=60), LineRequest(80, FULL_WRITE), LineRequest(100, DEMAND)]
    assert retire(100, 1208, requests).failed()
    # A partial write may have allocated the MSHR itself, and an empty write never waits.
    requests = [LineRequest(50, DEMAND, answered=60), LineRequest(92, EMPTY_WRITE), LineRequest(95, PARTIAL_WRITE),
                LineRequest(100, DEMAND)]
    assert retire(100, 1208, requests).failed()
    # A request that entered after the AR did not allocate, so the write behind it is not held.
    requests = [LineRequest(50, DEMAND, answered=60), LineRequest(80, FULL_WRITE), LineRequest(107, PREFETCH),
                LineRequest(109, FULL_WRITE), LineRequest(112, DEMAND)]
    assert retire(112, 1208, requests).failed()


def test_fill_of_a_read():
    requests = [LineRequest(100, DEMAND), LineRequest(250, DEMAND), LineRequest(320, DEMAND)]
    fills = [208, 400]
    issues = [106, 300]
    # A read that entered after the first fill and before the second AR is the second's primary.
    found = retire(250, 420, requests, fills=fills, issues=issues)
    assert found.fill == 400 and found.issue == 300 and found.primary
    assert retire(320, 420, requests, fills=fills, issues=issues).primary is False
    # A read answered before any fill after its entry is a hit.
    assert retire(250, 260, requests, fills=fills, issues=issues) is None
