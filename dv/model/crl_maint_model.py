"""Maintenance engine of the reference model: its registers, the walk and the data seen by racing requests."""

from dataclasses import dataclass, field

REG_MAINT_CMD = 0x100
REG_MAINT_TARGET = 0x104
REG_MAINT_STATUS = 0x108
REG_MAINT_VISITS = 0x10C
MAINT_REGISTERS = (REG_MAINT_CMD, REG_MAINT_TARGET, REG_MAINT_STATUS, REG_MAINT_VISITS)

OP_CLEAN = 1
OP_INVALIDATE = 2
OP_FLUSH = 3
SCOPE_LINE = 0
SCOPE_PARTITION = 1
SCOPE_SLICE = 2
SCOPE_RESERVED = 3

STATUS_BUSY = 1 << 0
STATUS_DONE = 1 << 1
STATUS_REFUSED = 1 << 2
IRQ_MAINT_DONE = 1 << 2

COMMAND_MASK = 0x33
TARGET_MASK = 0x0F0F_07FF
WAY_COUNT = 16
FULL_LINE = (1 << 64) - 1


def command_value(op, scope):
    return (op & 0x3) | (scope & 0x3) << 4


def target_value(set_index=0, way=0, part=0):
    return (set_index & 0x7FF) | (way & 0xF) << 16 | (part & 0xF) << 24


def _merge(old, data, strb):
    return bytes(data[i] if (strb >> i) & 1 else old[i] for i in range(len(old)))


@dataclass(frozen=True)
class Command:
    op: int
    scope: int
    set_index: int = 0
    way: int = 0
    part: int = 0

    @classmethod
    def decode(cls, command, target, sets):
        return cls(op=command & 0x3, scope=(command >> 4) & 0x3, set_index=target & 0x7FF & (sets - 1),
                   way=(target >> 16) & 0xF, part=(target >> 24) & 0xF)

    @property
    def writes_back(self):
        return self.op in (OP_CLEAN, OP_FLUSH)

    @property
    def invalidates(self):
        return self.op in (OP_INVALIDATE, OP_FLUSH)

    def set_range(self, sets):
        if self.scope == SCOPE_LINE:
            return [self.set_index]
        return range(sets)

    def covers(self, set_index, way, owner):
        if self.scope == SCOPE_LINE:
            return (set_index, way) == (self.set_index, self.way)
        if self.scope == SCOPE_PARTITION:
            return owner == self.part
        return True


@dataclass
class MaintenanceOutcome:
    command: Command
    mem_writes: list = field(default_factory=list)
    cleaned: list = field(default_factory=list)
    invalidated: list = field(default_factory=list)
    write_parts: list = field(default_factory=list)
    # A walk reads no memory, but it reports like a request's outcome
    mem_reads: list = field(default_factory=list)
    read_parts: list = field(default_factory=list)


class Maintenance:
    """MAINT_CMD, MAINT_TARGET and MAINT_STATUS, and the effect of a walk on the model.

    The model has no clock. A command takes effect on the tags when it starts and
    stays busy until the test calls complete(). With exact cleared the tags are left
    alone, for traffic that the model follows only through its data view. MAINT_VISITS
    reads 0 until the first start, and None after it, because the number of visits
    depends on timing. Tests check it against the bound in the interface specification.
    """

    def __init__(self, model):
        self.model = model
        self.exact = True
        self.reset()

    def reset(self):
        self.command = 0
        self.target = 0
        self.busy = False
        self.done = False
        self.refused = False
        self.init_walk = False
        self.running = None
        self.outcome = None
        self.visits = 0

    @property
    def status(self):
        return int(self.busy) * STATUS_BUSY | int(self.done) * STATUS_DONE | int(self.refused) * STATUS_REFUSED

    def read_reg(self, offset):
        return {REG_MAINT_CMD: self.command, REG_MAINT_TARGET: self.target, REG_MAINT_STATUS: self.status,
                REG_MAINT_VISITS: self.visits}[offset]

    def write_reg(self, offset, value, strb=0xF):
        """Apply an APB write. Returns the outcome of a command that it started."""
        if offset == REG_MAINT_TARGET:
            mask = sum(0xFF << (8 * lane) for lane in range(4) if (strb >> lane) & 1) & TARGET_MASK
            self.target = (self.target & ~mask) | (value & mask)
            return None
        if offset == REG_MAINT_STATUS:
            if strb & 1:
                self.done = self.done and not value & STATUS_DONE
                self.refused = self.refused and not value & STATUS_REFUSED
            return None
        if not strb & 1 or not value & 0x3:
            return None
        return self.start(value & COMMAND_MASK)

    def start(self, command):
        if self.init_walk or self.busy or (command >> 4) & 0x3 == SCOPE_RESERVED:
            self.refused = True
            return None
        self.command = command
        self.visits = None
        self.running = Command.decode(command, self.target, self.model.sets)
        self.busy = True
        self.done = False
        self.outcome = self.walk(self.running) if self.exact else MaintenanceOutcome(self.running)
        return self.outcome

    def complete(self):
        if not self.busy:
            raise RuntimeError("no maintenance command is running")
        self.busy = False
        self.done = True
        self.running = None

    def walk(self, command):
        model = self.model
        outcome = MaintenanceOutcome(command)
        for set_index in command.set_range(model.sets):
            for way, entry in enumerate(model.tags[set_index]):
                if not entry.valid or not command.covers(set_index, way, entry.owner):
                    continue
                if entry.line in model.in_flight:
                    raise RuntimeError(f"line {entry.line:#x} waits for a held fill, release it before the command")
                if command.writes_back and entry.dirty:
                    model.count[entry.owner]["writebacks"] += 1
                    model._write_memory(entry.line, model.image(entry.line), FULL_LINE, outcome, entry.owner)
                    entry.dirty = False
                    outcome.cleaned.append(entry.line)
                if command.invalidates:
                    # Dirty data left in the way is lost, so the line reads from memory again.
                    model.lines.pop(entry.line, None)
                    model._invalidate(set_index, way)
                    outcome.invalidated.append(entry.line)
        return outcome

    def lines_in_scope(self, command):
        """Lines the model holds that a command covers, in walk order."""
        found = []
        for set_index in command.set_range(self.model.sets):
            for way, entry in enumerate(self.model.tags[set_index]):
                if entry.valid and command.covers(set_index, way, entry.owner):
                    found.append(entry.line)
        return found


class RacingImage:
    """Values that a read may return while requests race a maintenance walk.

    Clean and flush never lose data, so a line keeps one value. While an invalidate
    runs, a line in its scope has two sets of values, one for a visit still to come
    and one for a visit already made, after which the line read as any value memory
    may hold. Once the command has completed only the second set remains. Every value
    a line takes may reach memory through an eviction, unless the test keeps its sets
    from filling and clears write_backs.
    """

    def __init__(self, image, memory, lines, write_backs=True):
        self.values = {line: {image(line)} for line in lines}
        self.stored = {line: {memory(line)} for line in lines}
        self.visited = {}
        self.since_start = {}
        self.image = image
        self.memory = memory
        self.write_backs = write_backs
        self.command = None
        self.in_scope = None

    def _entry(self, line):
        if line not in self.values:
            self.values[line] = {self.image(line)}
            self.stored[line] = {self.memory(line)}
        return self.values[line]

    def start(self, command, in_scope):
        """in_scope(line) tells whether the command covers a line wherever it is cached."""
        self.command = command
        self.in_scope = in_scope
        self.since_start = {line: set(values) for line, values in self.values.items()}
        for line in self.values:
            self._visit(line)

    def _visit(self, line):
        if self.command is None or not self.in_scope(line):
            return
        if self.command.writes_back:
            self.stored[line] |= self.values[line]
        else:
            self.visited.setdefault(line, set()).update(self.stored[line])

    def complete(self):
        # Every set has been visited by now.
        for line, values in self.visited.items():
            self.values[line] = values
        self.visited = {}
        self.command = None
        self.in_scope = None

    def write(self, line, data, strb):
        values = {_merge(value, data, strb) for value in self._entry(line)}
        self.values[line] = values
        if self.write_backs:
            self.stored[line] |= values
        self.since_start.setdefault(line, set()).update(values)
        if line in self.visited:
            self.visited[line] = {_merge(value, data, strb) for value in self.visited[line]}
        self._visit(line)

    def read(self, line):
        return frozenset(self._entry(line) | self.visited.get(line, set()))

    def unvisited(self, line):
        """Values a read may return if the visit of its line is still to come."""
        return frozenset(self._entry(line))

    def visit_seen(self, line):
        """A read returned a value that only a visit made before it explains."""
        if line in self.visited:
            self.values[line] = set(self.visited[line])

    def memory_after(self, line):
        """Values memory may hold for a line in scope of a clean or flush once it has completed.

        That is the value the line had when its set was visited or a later one.
        """
        if self.command is not None:
            raise RuntimeError("the command has not completed")
        return frozenset(self.since_start.get(line) or self._entry(line))

    def settle(self, line, value):
        """Narrow a line to the value a read returned once nothing races it any more."""
        if value not in self._entry(line):
            raise ValueError(f"line {line:#x} read a value it may not hold")
        self.values[line] = {value}
