"""Values each line may hold under mixed traffic racing maintenance commands, and the wait of
reads served by a fill."""

import bisect
from functools import lru_cache

try:
    from .crl_maint_model import OP_INVALIDATE, SCOPE_LINE, SCOPE_PARTITION
except ImportError:
    from crl_maint_model import OP_INVALIDATE, SCOPE_LINE, SCOPE_PARTITION

LINE_BYTES = 64


@lru_cache(maxsize=4096)
def strobe_mask(strb):
    """A 64-bit byte strobe widened to a 512-bit bit mask."""
    mask = 0
    for index in range(LINE_BYTES):
        if strb >> index & 1:
            mask |= 0xFF << (8 * index)
    return mask


def merge(old, data, mask):
    return (old & ~mask) | (data & mask)


class Line:
    """A line's possible values, and every value it took with the versions that give it.

    Version k is the line after the k-th write to it in table order, and version 0 is the value
    it started with. history maps each value to its versions, requests holds each write's data and
    mask, and entered the cycle in which each version came to be.
    """

    def __init__(self, value):
        self.values = {value}
        self.history = {value: {0}}
        self.owners = set()
        self.writes = 0
        self.generation = 0
        self.requests = [None]
        self.entered = [0]

    def record(self, aged):
        for value, versions in aged.items():
            self.history.setdefault(value, set()).update(versions)

    def versions_of(self, value):
        return set(self.history.get(value, ()))


class Window:
    """One maintenance command from its start to the DONE the testbench saw."""

    def __init__(self, serial, command, start, set_of):
        self.serial = serial
        self.command = command
        self.start = start
        self.set_of = set_of
        self.writes = {}
        self.since_start = {}

    @property
    def loses_data(self):
        return self.command.op == OP_INVALIDATE

    def may_cover(self, line, owners):
        command = self.command
        if command.scope == SCOPE_LINE:
            return self.set_of(line) == command.set_index
        if command.scope == SCOPE_PARTITION:
            return command.part in owners
        return True

    def surely_covers(self, owners):
        command = self.command
        if command.scope == SCOPE_LINE:
            return False
        if command.scope == SCOPE_PARTITION:
            return owners == {command.part}
        return True


class Token:
    """What a read saw of its line when it was accepted."""

    def __init__(self, line, state, window, serial, cycle):
        self.line = line
        self.values = frozenset(state.values)
        self.writes = state.writes
        self.generation = state.generation
        self.window = window
        self.window_writes = len(window.writes.get(line, ())) if window else 0
        self.serial = serial
        self.cycle = cycle


class SoakImage:
    """Sets of values a read of each line may return, in the line's acceptance order.

    Requests to one line take effect in acceptance order, so without maintenance a
    line has one value. Clean and flush never lose data. An invalidate racing a line
    makes its value depend on whether the visit of its set came before or after each
    request, and on what memory held when the line was read again. memory_since(line,
    cycle) gives every value downstream memory held for the line from that cycle on.
    A read that nothing raced narrows its line to the value it returned.
    """

    def __init__(self, memory_since, set_of):
        self.memory_since = memory_since
        self.set_of = set_of
        self.lines = {}
        self.window = None
        self.windows = {}
        self.serial = 0

    def add(self, line, value):
        if line not in self.lines:
            self.lines[line] = Line(value)
        return self.lines[line]

    def state(self, line):
        return self.lines[line]

    def add_owner(self, line, part):
        self.lines[line].owners.add(part)

    # Writes
    def write(self, line, data, strb, cycle=0):
        if not strb:
            return
        mask = strobe_mask(strb)
        state = self.lines[line]
        state.values = {merge(value, data, mask) for value in state.values}
        state.writes += 1
        version = state.writes
        state.requests.append((data, mask))
        state.entered.append(cycle)
        state.record({value: {version} for value in state.values})
        window = self.window
        if window is None:
            return
        if window.loses_data:
            window.writes.setdefault(line, []).append((data, mask, version))
        else:
            window.since_start.setdefault(line, set()).update(state.values)

    # Reads
    def accept_read(self, line, cycle):
        return Token(line, self.lines[line], self.window, self.serial, cycle)

    def _branch(self, window, line, writes):
        """Values if the visit of the line's set came before any suffix of the window's writes.

        The line was then read again from memory, at any time since the start, and took the
        writes after the visit. A suffix over a base is (base & ~covered) | written.
        """
        suffixes = [(0, 0)]
        covered = written = 0
        for data, mask, _ in reversed(writes):
            written |= data & mask & ~covered
            covered |= mask
            suffixes.append((covered, written))
        found = set()
        for base in self.memory_since(line, window.start):
            for covered, written in suffixes:
                found.add((base & ~covered) | written)
        return found

    def _branch_history(self, window, line, writes):
        """Every value the line passes through if the visit came before write k, with its versions.

        After the visit the line is read again from memory and takes writes k, k+1 and so on one
        at a time, so memory can see it after any of them, not only after the last. A value read
        back from memory keeps the versions it was written with.
        """
        state = self.lines[line]
        found = {}
        for base in self.memory_since(line, window.start):
            found.setdefault(base, set()).update(state.versions_of(base))
            for start in range(len(writes)):
                value = base
                for data, mask, version in writes[start:]:
                    value = merge(value, data, mask)
                    found.setdefault(value, set()).add(version)
        return found

    def memory_versions(self, line, value, strb, cycle):
        """Versions of a line that a memory write of value with strb at cycle may carry.

        A full-line write carries a whole value of the line. A partial one is a noalloc write or
        the bytes of a failed fill, so it carries the versions of the writes whose bytes it holds.
        Versions that came to be after the cycle are left out.
        """
        state = self.lines[line]
        if strb == (1 << LINE_BYTES) - 1:
            found = state.versions_of(value)
        else:
            outside = ~strobe_mask(strb)
            found = {version for version, request in enumerate(state.requests)
                     if request is not None and not request[1] & outside and not (value ^ request[0]) & request[1]}
        return {version for version in found if state.entered[version] <= cycle}

    def allowed(self, token):
        line = token.line
        state = self.lines[line]
        allowed = set(token.values)
        window = token.window
        if window is not None and window.loses_data and window.may_cover(line, state.owners):
            writes = window.writes.get(line, [])[: token.window_writes]
            allowed |= self._branch(window, line, writes)
        # Windows opened after the read was accepted: the read may come after their visit.
        for serial in range(token.serial + 1, self.serial + 1):
            later = self.windows.get(serial)
            if later is not None and later.loses_data and later.may_cover(line, state.owners):
                allowed |= self.memory_since(line, later.start)
        return allowed

    def seen(self, token, value):
        """Narrow the line to a read's value when nothing raced that read."""
        state = self.lines[token.line]
        quiet = (token.window is None and self.window is None and token.serial == self.serial
                 and state.writes == token.writes and state.generation == token.generation)
        if quiet and value in state.values:
            state.values = {value}

    # Maintenance
    def start(self, command, cycle):
        self.serial += 1
        self.window = Window(self.serial, command, cycle, self.set_of)
        self.windows[self.serial] = self.window
        if not self.window.loses_data:
            for line, state in self.lines.items():
                self.window.since_start[line] = set(state.values)
        return self.window

    def complete(self, memory_now):
        """Close the running command once DONE was seen. Returns the problems found."""
        window = self.window
        self.window = None
        problems = []
        for line, state in self.lines.items():
            if not window.may_cover(line, state.owners):
                continue
            if window.loses_data:
                writes = window.writes.get(line, [])
                branch = self._branch(window, line, writes)
                state.values = branch if window.surely_covers(state.owners) else state.values | branch
                state.record(self._branch_history(window, line, writes))
                state.generation += 1
            elif window.surely_covers(state.owners):
                # Memory holds the value the line had at the visit or a later one.
                held = memory_now(line)
                if held not in window.since_start.get(line, state.values):
                    problems.append(line)
        # Only reads still outstanding refer to old windows, and those are short.
        for serial in [serial for serial in self.windows if serial < window.serial - 4]:
            del self.windows[serial]
        return problems


# Retirement of reads served by a fill

# The specification gives no cycle figure from a fill beat to the upstream R beats it serves,
# so this bound is the soak's own.
RETIRE_BOUND = 256

# Kinds of request in a line's table order
DEMAND = "demand"
PREFETCH = "prefetch"
PARTIAL_WRITE = "partial write"
FULL_WRITE = "full write"
EMPTY_WRITE = "empty write"

MAY_ALLOCATE = (DEMAND, PREFETCH, PARTIAL_WRITE)
WAITING_WRITES = (PARTIAL_WRITE, FULL_WRITE)


class LineRequest:
    """A request of one line, in the order requests entered the table.

    answered is the cycle of a demand read's first R beat, once it has come.
    """

    __slots__ = ("enter", "kind", "answered")

    def __init__(self, enter, kind, answered=None):
        self.enter = enter
        self.kind = kind
        self.answered = answered


class Retirement:
    """How the fill that served a read was found, and how long the read waited after it."""

    def __init__(self, fill, issue, primary, held_by, start, waited):
        self.fill = fill
        self.issue = issue
        self.primary = primary
        self.held_by = held_by
        self.start = start
        self.waited = waited

    @property
    def checked(self):
        return self.held_by is None

    def failed(self, bound=RETIRE_BOUND):
        return self.checked and self.waited > bound


def served_fill(enter, first_beat, fills):
    """The last fill beat of the line before the read's first R beat, if the read entered before it.

    A read that entered after that beat was a hit, or found the line already being installed.
    """
    index = bisect.bisect_right(fills, first_beat) - 1
    if index < 0 or fills[index] <= enter:
        return None
    return fills[index]


def write_ahead(requests, enter, fill, issue):
    """Entry cycle of a write of the line that may have waited for the fill ahead of the read.

    The request that allocated the fill's MSHR entered before the AR, and after every demand
    read of the line answered before the fill beat, because such a read would otherwise have
    merged. A non-empty write that entered after a request that may have allocated, and before
    the read, may have found the fill pending. It then waits for the fill and perhaps for a WBB
    entry, and the read waits behind it. A partial write that allocated the MSHR itself holds
    nothing back.
    """
    position = bisect.bisect_left(requests, enter, key=lambda request: request.enter)
    later_write = None
    for request in reversed(requests[:position]):
        answered = request.answered
        if request.kind == DEMAND and answered is not None and answered < fill:
            break
        if request.kind in MAY_ALLOCATE and request.enter < issue and later_write is not None:
            return later_write
        if request.kind in WAITING_WRITES:
            later_write = request.enter
    return None


def retirement(enter, first_beat, ahead, fills, issues, requests, ready):
    """Retirement of one read, or None when no fill served it.

    enter and first_beat are the read's entry and first R beat cycles, ahead the cycle in which
    the read before it on its ID finished. fills and issues are the line's fill beat and AR
    cycles, requests its LineRequest list and ready[c] the count of RREADY-high cycles before
    cycle c. A read that entered before the fill's AR is its primary target, and one that entered
    after it merged. The wait counts RREADY-high cycles from the later of the fill beat and ahead.
    """
    fill = served_fill(enter, first_beat, fills)
    if fill is None:
        return None
    before = bisect.bisect_right(issues, fill) - 1
    if before < 0:
        raise ValueError(f"fill beat at {fill} with no AR of its line before it")
    issue = issues[before]
    held_by = write_ahead(requests, enter, fill, issue)
    start = max(fill, ahead)
    last = len(ready) - 1
    waited = ready[min(first_beat, last)] - ready[min(start, last)]
    return Retirement(fill, issue, enter < issue, held_by, start, waited)
