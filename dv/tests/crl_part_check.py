# Partition on every downstream AR and AW under concurrent traffic

import bisect
from collections import defaultdict
from functools import lru_cache

from crl_model import User, allocation_part, requester_part

FULL_STRB = (1 << 64) - 1

# Cycles added around a request's span when we look up the STASH_PART and JOIN_CTRL values it may
# have been decided with. The model takes a register write a cycle or two after its access phase.
REGISTER_MARGIN = 4


@lru_cache(maxsize=4096)
def strobe_mask(strb):
    return sum(0xFF << (8 * index) for index in range(64) if strb >> index & 1)


class Read:
    def __init__(self, cycle, line, ident, part):
        self.cycle = cycle
        self.line = line
        self.ident = ident
        self.part = part
        self.fill = None
        self.cut = -1
        self.first = -1
        self.owners = set()


class PartitionCheck:
    """Works out which requests may have caused each downstream transfer and checks its partition.

    Requests to a line take effect in table order, so the request that allocated the MSHR of an AR
    entered at or before the AR, after the allocator of the line's previous AR, and after every
    demand read of the line answered before the fill (such a read would have merged otherwise).
    A write-back carries the owner of its line, which is the partition of the last AR of the line
    or that of a full-line write since, no later than the last write whose bytes it holds. A
    noalloc write, or the write bytes of a failed fill, is known by its bytes and carries its
    writer's partition, or that of the failed fill's MSHR.
    """

    def __init__(self, env):
        self.env = env
        self.model = env.model
        self.clear()

    def clear(self):
        self.lines = defaultdict(list)
        self.reads = defaultdict(list)
        self.pending = {}
        self.writes = []
        self.change_cycles = [0]
        self.states = [self.model.register_state()]
        self.checked_reads = 0
        self.checked_writes = 0
        self.ambiguous = 0

    # Events
    def sample(self, cycle):
        state = self.model.register_state()
        if state != self.states[-1]:
            self.change_cycles.append(cycle)
            self.states.append(state)

    def enter(self, request):
        if not request.length:
            self.lines[request.line].append(request)

    def on_ar(self, cycle, line, ident, part):
        read = Read(cycle, line, ident, part)
        self.reads[line].append(read)
        self.pending[ident] = read

    def on_fill(self, cycle, ident):
        read = self.pending.pop(ident, None)
        if read is not None:
            read.fill = cycle

    def on_aw(self, cycle, line, data, strb, part):
        self.writes.append((cycle, line, data, strb, part))

    # Partitions a request may carry
    def _states(self, start, end):
        first = max(bisect.bisect_right(self.change_cycles, start) - 1, 0)
        last = bisect.bisect_right(self.change_cycles, end)
        return set(self.states[first:last])

    def _parts(self, request, end, rule):
        user = User.decode(request.user)
        write = request.kind == "write"
        start = request.enter_cycle - REGISTER_MARGIN
        return {rule(user, write, *state) for state in self._states(start, end + REGISTER_MARGIN)}

    @staticmethod
    def _demand_read(request):
        return request.kind == "read" and not request.user >> 22 & 1

    @staticmethod
    def _may_read_memory(request):
        return request.kind == "read" or (request.strb and request.strb != FULL_STRB)

    # Checks
    def check(self):
        for line, reads in self.reads.items():
            first = -1
            for read in reads:
                self._check_read(read, first)
                first = max(first, read.first)
        for cycle, line, data, strb, part in self.writes:
            self._check_write(cycle, line, data, strb, part)

    def _check_read(self, read, after):
        requests = self.lines.get(read.line, [])
        fill = read.fill if read.fill is not None else float("inf")
        for index, request in enumerate(requests):
            if request.enter_cycle > read.cycle:
                break
            if self._demand_read(request) and request.done_cycle is not None and request.done_cycle < fill:
                read.cut = index
        candidates = [index for index in range(max(read.cut, after) + 1, len(requests))
                      if requests[index].enter_cycle <= read.cycle and self._may_read_memory(requests[index])]
        expected = set()
        for index in candidates:
            parts = self._parts(requests[index], read.cycle, allocation_part)
            expected |= parts
            if read.part in parts and read.first < 0:
                read.first = index
        read.owners = {read.part} if read.part in expected else expected
        self.checked_reads += 1
        self.ambiguous += len(expected) > 1
        if read.part not in expected:
            self.env.fail(f"memory read of {read.line:#x} at {read.cycle} (ARID {read.ident}) carries partition "
                          f"{read.part}, expected {self._show(expected)} from the requests that may have missed")

    def _check_write(self, cycle, line, data, strb, part):
        requests = [request for request in self.lines.get(line, []) if request.enter_cycle <= cycle]
        expected = set()
        value = int.from_bytes(data, "little")
        if strb == FULL_STRB:
            earlier = [read for read in self.reads.get(line, []) if read.cycle < cycle]
            cut = -1
            if earlier:
                expected |= earlier[-1].owners
                cut = earlier[-1].cut
            # The line was allocated at or before the last write whose bytes it still holds.
            last = max((index for index, request in enumerate(requests)
                        if request.kind == "write" and request.strb and self._holds(value, request)), default=-1)
            for index, request in enumerate(requests):
                if request.kind != "write" or request.strb != FULL_STRB:
                    continue
                if cut < index <= last:
                    expected |= self._parts(request, cycle, allocation_part)
                if request.data == data:
                    expected |= self._parts(request, cycle, requester_part)
        else:
            # Bytes merged into a failed fill go out with the partition of its MSHR, which may be
            # that of a prefetch whose miss the write promoted.
            earlier = [read for read in self.reads.get(line, []) if read.cycle < cycle]
            failed = getattr(self.env.mem, "fill_errors", {}).get(line, ())
            if earlier and earlier[-1].fill in failed:
                expected |= earlier[-1].owners
            outside = ~strobe_mask(strb)
            for request in requests:
                if request.kind != "write" or not request.strb or strobe_mask(request.strb) & outside:
                    continue
                if self._holds(value, request):
                    expected |= self._parts(request, cycle, requester_part)
        self.checked_writes += 1
        self.ambiguous += len(expected) > 1
        if part not in expected:
            self.env.fail(f"memory write of {line:#x} at {cycle} with strobes {strb:#018x} carries partition "
                          f"{part}, expected {self._show(expected)}")

    @staticmethod
    def _holds(value, request):
        """Whether a line value holds every byte a write request wrote."""
        return not (value ^ int.from_bytes(request.data, "little")) & strobe_mask(request.strb)

    @staticmethod
    def _show(parts):
        return "one of " + ", ".join(map(str, sorted(parts))) if parts else "none (no request explains it)"
