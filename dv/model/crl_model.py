"""Transaction-level reference model of the Corrie-LLC slice."""

from dataclasses import dataclass, field

try:
    from .crl_maint_model import IRQ_MAINT_DONE, MAINT_REGISTERS, REG_MAINT_VISITS, Maintenance
except ImportError:
    from crl_maint_model import IRQ_MAINT_DONE, MAINT_REGISTERS, REG_MAINT_VISITS, Maintenance

LINE_BYTES = 64
OFFSET_BITS = 6
ADDR_MASK = (1 << 48) - 1
WAYS = 16
PARTS = 16
RRPV_MAX = 3
RRPV_INSERT = 2
RRPV_DISTANT = 3
PREFETCH_MSHR_MAX = 12
FULL_STRB = (1 << LINE_BYTES) - 1
ZERO_LINE = bytes(LINE_BYTES)

REG_ID = 0x000
REG_VERSION = 0x004
REG_BUILD = 0x008
REG_STATUS = 0x00C
REG_STASH_PART = 0x010
REG_JOIN_CTRL = 0x014
REG_IRQ_ENABLE = 0x018
REG_COUNTER_CLEAR = 0x01C
REG_ERROR_STATUS = 0x020
REG_ERROR_ADDR_LO = 0x024
REG_ERROR_ADDR_HI = 0x028
REG_PIPE_REPLAYS = 0x02C
REG_PART_CONFIG = 0x200
REG_PART_COUNTERS = 0x400
REG_PART_STRIDE = 0x20
REG_FB_INTERVAL = 0x600
REG_FB_ACCURACY_LOW = 0x604
REG_FB_ACCURACY_HIGH = 0x608
REG_FB_LATE_HIGH = 0x60C
REG_FB_POLLUTION_HIGH = 0x610
REG_FB_MIN_LEVEL = 0x614
REG_FB_LEVEL = 0x640
REG_FB_COUNTS = 0x700
REG_FB_COUNT_STRIDE = 0x10

ID_VALUE = 0x4352_4C4C
VERSION_VALUE = 0x0001_0000
ERROR_WRITE = 1 << 0
ERROR_FILL = 1 << 1

COUNTER_NAMES = ("hits", "misses", "evictions", "writebacks")

CORES = 16
PREDICTOR_FOLD_BITS = 10
PREDICTOR_COUNTERS = PARTS << PREDICTOR_FOLD_BITS
PREDICTOR_MAX = 7
LEVEL_MAX = 7
FEEDBACK_COUNT_MAX = 0xFFFF
FEEDBACK_EVALUATION_CYCLES = 20
FEEDBACK_STROBE_DELAY = 21
FEEDBACK_NAMES = ("fills", "used", "late", "pollution")

# Feedback settings: offset, name, width and reset value
FEEDBACK_SETTINGS = (
    (REG_FB_INTERVAL, "interval", 32, 0),
    (REG_FB_ACCURACY_LOW, "accuracy_low", 7, 25),
    (REG_FB_ACCURACY_HIGH, "accuracy_high", 7, 75),
    (REG_FB_LATE_HIGH, "late_high", 7, 10),
    (REG_FB_POLLUTION_HIGH, "pollution_high", 7, 10),
    (REG_FB_MIN_LEVEL, "min_level", 3, 0),
)


class RegisterError(Exception):
    """An APB access that the slice answers with PSLVERR."""


@dataclass(frozen=True)
class User:
    part: int = 0
    core: int = 0
    signature: int = 0
    prefetch: bool = False
    stash: bool = False
    join_build: bool = False

    @classmethod
    def decode(cls, value):
        return cls(
            part=value & 0xF,
            core=(value >> 4) & 0xF,
            signature=(value >> 8) & 0x3FFF,
            prefetch=bool((value >> 22) & 1),
            stash=bool((value >> 23) & 1),
            join_build=bool((value >> 24) & 1),
        )

    def encode(self):
        return (
            (self.part & 0xF)
            | (self.core & 0xF) << 4
            | (self.signature & 0x3FFF) << 8
            | int(self.prefetch) << 22
            | int(self.stash) << 23
            | int(self.join_build) << 24
        )


def make_user(part=0, core=0, signature=0, prefetch=False, stash=False, join_build=False):
    return User(part, core, signature, prefetch, stash, join_build).encode()


def line_of(addr):
    return addr & ADDR_MASK & ~(LINE_BYTES - 1)


def merge(old, data, strb):
    return bytes(data[i] if (strb >> i) & 1 else old[i] for i in range(LINE_BYTES))


def masked(data, strb):
    return merge(ZERO_LINE, data, strb)


def allocation_part(user, write, stash_part, join_part, join_active):
    """The partition that will own a line allocated by a request, and that holds its MSHR."""
    if user.join_build and join_active:
        return join_part
    if write and user.stash:
        return stash_part
    return user.part


def requester_part(user, write, stash_part, join_part, join_active):
    """The partition a noalloc write or the write bytes of a failed fill carry downstream.

    We take it to be the partition the write would have allocated in, as for a miss, so a stash
    or join write that cannot allocate still carries the stash or join partition.
    """
    return allocation_part(user, write, stash_part, join_part, join_active)


def predictor_index(part, signature):
    fold = (signature & 0x3FF) ^ ((signature >> PREDICTOR_FOLD_BITS) & 0xF)
    return (part & 0xF) << PREDICTOR_FOLD_BITS | fold


def filter_hashes(line_addr):
    """Bloom filter bits A and B of a line-aligned byte address."""
    line = (line_addr & ADDR_MASK) >> OFFSET_BITS
    first = 0
    for low in range(0, 42, 8):
        first ^= (line >> low) & 0xFF
    wide = 0
    for low in range(0, 42, 9):
        wide ^= (line >> low) & 0x1FF
    return first, (wide & 0xFF) ^ (wide >> 8)


@dataclass
class Outcome:
    kind: str
    data: bytes = None
    mem_reads: list = field(default_factory=list)
    mem_writes: list = field(default_factory=list)
    resp: str = "OKAY"
    way: int = None
    victim: int = None
    # Partition carried downstream (AxUSER) by each of mem_reads and mem_writes
    read_parts: list = field(default_factory=list)
    write_parts: list = field(default_factory=list)


@dataclass
class Way:
    valid: bool = False
    line: int = 0
    owner: int = 0
    core: int = 0
    signature: int = 0
    prefetched: bool = False
    rrpv: int = 0
    dirty: bool = False
    reuse: bool = False


@dataclass
class Mshr:
    line: int
    set_index: int
    way: int
    core: int
    prefetch: bool
    read_target: bool
    part: int = 0


@dataclass
class PartitionConfig:
    way_mask: int = (1 << WAYS) - 1
    min_lines: int = 0
    max_lines: int = 0
    mshr_reserve: int = 0
    weight: int = 1


class Feedback:
    """Per-core prefetch counts, Bloom filters and levels.

    The model has no clock, so the test calls end_interval() for every interval
    end it sees on the sideband and keeps its traffic clear of the boundaries.
    """

    def __init__(self, enabled):
        self.enabled = enabled
        self.reset()

    def reset(self):
        self.settings = {name: value for _, name, _, value in FEEDBACK_SETTINGS}
        self.working = [dict.fromkeys(FEEDBACK_NAMES, 0) for _ in range(CORES)]
        self.copied = [dict.fromkeys(FEEDBACK_NAMES, 0) for _ in range(CORES)]
        self.filters = [0] * CORES
        self.levels = [LEVEL_MAX] * CORES
        self.rules = [None] * CORES
        self.evaluations = 0

    @property
    def running(self):
        return self.enabled and self.settings["interval"] != 0

    def count(self, name, core):
        if self.running:
            counts = self.working[core]
            counts[name] = min(counts[name] + 1, FEEDBACK_COUNT_MAX)

    def record_eviction(self, core, line):
        if self.running:
            for bit in filter_hashes(line):
                self.filters[core] |= 1 << bit

    def polluted(self, core, line):
        if not self.running:
            return False
        return all((self.filters[core] >> bit) & 1 for bit in filter_hashes(line))

    def end_interval(self):
        """Copy the counts, clear the working state and return the new levels."""
        if not self.running:
            raise RuntimeError("no interval runs while feedback is off or FB_INTERVAL is zero")
        self.copied = self.working
        self.working = [dict.fromkeys(FEEDBACK_NAMES, 0) for _ in range(CORES)]
        self.filters = [0] * CORES
        decisions = [self.decide(core) for core in range(CORES)]
        self.rules = [rule for rule, _ in decisions]
        self.levels = [level for _, level in decisions]
        self.evaluations += 1
        return list(self.levels)

    def decide(self, core):
        """The rule that applies to a core's copied counts, and its new level."""
        counts = self.copied[core]
        fills, used, late, pollution = (counts[name] for name in FEEDBACK_NAMES)
        level = self.levels[core]
        settings = self.settings
        floor = settings["min_level"]
        if fills == 0:
            return "no fills", level
        if used * 100 < fills * settings["accuracy_low"]:
            return "low accuracy", floor
        if used * 100 >= fills * settings["accuracy_high"] and late * 100 >= used * settings["late_high"]:
            return "step up", min(level + 1, LEVEL_MAX)
        if pollution * 100 >= fills * settings["pollution_high"]:
            return "step down", level - 1 if level > floor else level
        return "hold", level

    def level_bits(self):
        levels = self.levels if self.enabled else [LEVEL_MAX] * CORES
        return sum(level << (3 * core) for core, level in enumerate(levels))

    def read_reg(self, offset):
        for setting_offset, name, _, _ in FEEDBACK_SETTINGS:
            if offset == setting_offset:
                return self.settings[name]
        if REG_FB_LEVEL <= offset < REG_FB_LEVEL + 4 * CORES:
            return self.levels[(offset - REG_FB_LEVEL) // 4] if self.enabled else LEVEL_MAX
        if REG_FB_COUNTS <= offset < REG_FB_COUNTS + REG_FB_COUNT_STRIDE * CORES:
            core, field_offset = divmod(offset - REG_FB_COUNTS, REG_FB_COUNT_STRIDE)
            return self.copied[core][FEEDBACK_NAMES[field_offset // 4]] if self.enabled else 0
        raise RegisterError(f"reserved register 0x{offset:03x}")

    def write_reg(self, offset, value):
        for setting_offset, name, width, _ in FEEDBACK_SETTINGS:
            if offset == setting_offset:
                self.settings[name] = value & ((1 << width) - 1)
                # Stopping discards the interval in progress, and a later start begins a new one.
                if name == "interval" and not self.settings[name]:
                    self.working = [dict.fromkeys(FEEDBACK_NAMES, 0) for _ in range(CORES)]
                    self.filters = [0] * CORES
                return
        self.read_reg(offset)
        raise RegisterError(f"write to read-only register 0x{offset:03x}")


class SliceModel:
    """Line addresses are line-aligned byte addresses (addr[5:0] = 0)."""

    def __init__(self, sets=2048, mshrs=48, predictor=True, join=True, feedback=True,
                 predictor_active=None, maintenance=True):
        if sets < 4 or sets & (sets - 1):
            raise ValueError("sets must be a power of two of at least 4")
        self.sets = sets
        self.set_bits = sets.bit_length() - 1
        self.mshrs = mshrs
        self.predictor = predictor
        # The build parameter shows in BUILD, and a release may still insert at RRPV 2
        self.predictor_active = predictor if predictor_active is None else predictor_active
        self.join = join
        self.feedback = feedback
        self.memory = {}
        self.failing_fills = set()
        self.feedback_unit = Feedback(feedback)
        # Without the engine its registers stay unmapped, as in a release that lacks it
        self.maintenance = maintenance
        self.maint = Maintenance(self)
        self.reset()

    # reset and memory

    def reset(self, memory=None):
        """Reset the slice. Cached lines are lost, dirty ones included.

        After traffic that was not serialized, pass the downstream memory's
        contents so that the data view starts again from them.
        """
        if memory is not None:
            self.memory = {line_of(addr): bytes(data) for addr, data in memory.items()}
        self.lines = {}
        self.tags = [[Way() for _ in range(WAYS)] for _ in range(self.sets)]
        self.parts = [PartitionConfig(max_lines=self.sets * WAYS) for _ in range(PARTS)]
        self.count = [dict.fromkeys(COUNTER_NAMES, 0) for _ in range(PARTS)]
        self.occupancy = [0] * PARTS
        self.stash_part = 0
        self.join_enable = False
        self.join_part = 0
        self.irq_enable = 0
        self.error_status = 0
        self.error_addr = 0
        # Replays depend on timing, so the model holds the serialized figure of zero
        self.pipe_replays = 0
        self.predictor_counters = [0] * PREDICTOR_COUNTERS
        self.held = set()
        self.in_flight = {}
        self.feedback_unit.reset()
        self.maint.reset()

    def preload(self, addr, data):
        self.memory[line_of(addr)] = bytes(data)

    def image(self, line_addr):
        line = line_of(line_addr)
        if line in self.lines:
            return self.lines[line]
        return self.memory.get(line, ZERO_LINE)

    def fill_error(self, line_addr):
        self.failing_fills.add(line_of(line_addr))

    def write_error(self, line_addr):
        self._record_error(ERROR_WRITE, line_of(line_addr))

    # fills held by the test

    def hold_fill(self, line_addr):
        """Keep the next miss of this line in its MSHR until release_fill().

        Requests made meanwhile merge into it, as they do in the slice while the
        memory read is outstanding.
        """
        self.held.add(line_of(line_addr))

    def release_fill(self, line_addr):
        line = line_of(line_addr)
        self.held.discard(line)
        self.in_flight.pop(line, None)

    def _track_miss(self, line, set_index, way, request, read_target, part):
        if line in self.held:
            self.in_flight[line] = Mshr(line, set_index, way, request.core, request.prefetch, read_target, part)

    def mshr_part(self, line_addr):
        """Partition of the held MSHR of a line. A merge, even one that promotes a prefetch, keeps it."""
        return self.in_flight[line_of(line_addr)].part

    def _merge(self, mshr, request, write):
        if mshr.read_target and write:
            raise RuntimeError(f"a write to {mshr.line:#x} waits for the fill of its read, decide it after release_fill")
        self.count[request.part]["misses"] += 1
        if mshr.prefetch:
            mshr.prefetch = False
            self.feedback_unit.count("late", mshr.core)
        if write and mshr.way is not None:
            self.tags[mshr.set_index][mshr.way].dirty = True
        mshr.read_target = mshr.read_target or not write

    # data view

    def apply_write(self, addr, data, strb, user, length=0):
        if length or not strb:
            return
        line = line_of(addr)
        self.lines[line] = merge(self.image(line), data, strb)

    def expect_read(self, addr, user, length=0):
        """Bytes of an OKAY read. Error fills are only predicted by the exact view."""
        if length or User.decode(user).prefetch:
            return ZERO_LINE
        return self.image(addr)

    # exact view for serialized traffic

    def serial_read(self, addr, user, length=0):
        request = User.decode(user)
        line = line_of(addr)
        if length:
            return Outcome("error", data=ZERO_LINE, resp="SLVERR")

        mshr = self.in_flight.get(line)
        if mshr is not None:
            if request.prefetch:
                return Outcome("dropped", data=ZERO_LINE)
            self._merge(mshr, request, write=False)
            return Outcome("miss", data=self.image(line), way=mshr.way)

        set_index, way = self._lookup(line)
        if way is not None:
            if request.prefetch:
                return Outcome("prefetch_hit", data=ZERO_LINE, way=way)
            self._demand_hit(set_index, way, request)
            return Outcome("hit", data=self.image(line), way=way)

        owner = self._allocation_part(request, write=False)
        candidates = self._candidates(set_index, owner, self._joins(request))
        if request.prefetch:
            if not candidates or not self._may_take_mshr(owner):
                return Outcome("dropped", data=ZERO_LINE)
        elif not self._may_take_mshr(owner):
            raise RuntimeError(f"partition {owner} can never take an MSHR, check MSHR_RESERVE")

        if not request.prefetch:
            self.count[request.part]["misses"] += 1
            if self.feedback_unit.polluted(request.core, line):
                self.feedback_unit.count("pollution", request.core)
        error = self._take_fill_error(line)

        if not candidates:
            self._track_miss(line, set_index, None, request, True, owner)
            if error:
                return Outcome("noalloc", data=ZERO_LINE, mem_reads=[line], resp="SLVERR", read_parts=[owner])
            return Outcome("noalloc", data=self.image(line), mem_reads=[line], read_parts=[owner])

        outcome = Outcome("miss", mem_reads=[line], read_parts=[owner])
        way = self._allocate(set_index, candidates, line, owner, request, outcome)
        self.tags[set_index][way].prefetched = request.prefetch
        if request.prefetch:
            self.feedback_unit.count("fills", request.core)
            if outcome.victim is not None:
                self.feedback_unit.record_eviction(request.core, outcome.victim)
        self._track_miss(line, set_index, way, request, not request.prefetch, owner)
        if error:
            self._invalidate(set_index, way)
        if request.prefetch:
            outcome.data = ZERO_LINE
        elif error:
            outcome.data = ZERO_LINE
            outcome.resp = "SLVERR"
        else:
            outcome.data = self.image(line)
        return outcome

    def serial_write(self, addr, data, strb, user, length=0):
        request = User.decode(user)
        line = line_of(addr)
        data = bytes(data)
        if length:
            return Outcome("error", resp="SLVERR")
        if not strb:
            return Outcome("ignored")

        mshr = self.in_flight.get(line)
        if mshr is not None:
            self._merge(mshr, request, write=True)
            self.apply_write(addr, data, strb, user)
            return Outcome("miss", way=mshr.way)

        set_index, way = self._lookup(line)
        if way is not None:
            self._demand_hit(set_index, way, request)
            self.tags[set_index][way].dirty = True
            self.apply_write(addr, data, strb, user)
            return Outcome("hit", way=way)

        self.count[request.part]["misses"] += 1
        owner = self._allocation_part(request, write=True)
        candidates = self._candidates(set_index, owner, self._joins(request))
        if not candidates:
            self.apply_write(addr, data, strb, user)
            outcome = Outcome("noalloc")
            self._write_memory(line, masked(data, strb), strb, outcome, self._requester_part(request))
            return outcome

        full = strb == FULL_STRB
        if not full and not self._may_take_mshr(owner):
            raise RuntimeError(f"partition {owner} can never take an MSHR, check MSHR_RESERVE")

        if not full and self.feedback_unit.polluted(request.core, line):
            self.feedback_unit.count("pollution", request.core)
        outcome = Outcome("miss", mem_reads=[] if full else [line], read_parts=[] if full else [owner])
        way = self._allocate(set_index, candidates, line, owner, request, outcome)
        self.tags[set_index][way].dirty = True
        self.apply_write(addr, data, strb, user)
        if not full:
            self._track_miss(line, set_index, way, request, False, owner)
        if not full and self._take_fill_error(line):
            self._invalidate(set_index, way)
            self._write_memory(line, masked(data, strb), strb, outcome, self._requester_part(request))
        return outcome

    def counters(self, part):
        result = dict(self.count[part])
        result["occupancy"] = self.occupancy[part]
        return result

    def line_state(self, addr):
        """Way, RRPV, dirty and owner of a cached line, or None."""
        set_index, way = self._lookup(line_of(addr))
        if way is None:
            return None
        entry = self.tags[set_index][way]
        return {"way": way, "rrpv": entry.rrpv, "dirty": entry.dirty, "owner": entry.owner,
                "reuse": entry.reuse, "prefetched": entry.prefetched, "core": entry.core,
                "signature": entry.signature}

    def predictor_counter(self, part, signature):
        return self.predictor_counters[predictor_index(part, signature)]

    def end_interval(self):
        """Apply a feedback interval end and return every core's new level."""
        return self.feedback_unit.end_interval()

    def feedback_counts(self, core):
        """Counts of the last complete interval, as the core's registers show them."""
        return {name: self.feedback_unit.read_reg(REG_FB_COUNTS + REG_FB_COUNT_STRIDE * core + 4 * index)
                for index, name in enumerate(FEEDBACK_NAMES)}

    @property
    def throttle_levels(self):
        """Levels as driven on the sideband, three bits per core."""
        return self.feedback_unit.level_bits()

    def set_rrpvs(self, addr):
        """RRPV of every valid way of the set of addr, None for invalid ways."""
        set_index = self._set_of(line_of(addr))
        return [way.rrpv if way.valid else None for way in self.tags[set_index]]

    # registers

    def read_reg(self, offset):
        offset &= 0xFFC
        if offset == REG_ID:
            return ID_VALUE
        if offset == REG_VERSION:
            return VERSION_VALUE
        if offset == REG_BUILD:
            return (self.set_bits | self.mshrs << 8 | int(self.predictor) << 16
                    | int(self.join) << 17 | int(self.feedback) << 18)
        if offset == REG_STATUS:
            # The model has no init walk, so INIT_DONE always reads as set.
            return 1
        if offset == REG_STASH_PART:
            return self.stash_part
        if offset == REG_JOIN_CTRL:
            return int(self.join_enable) | self.join_part << 4
        if offset == REG_IRQ_ENABLE:
            return self.irq_enable
        if offset == REG_COUNTER_CLEAR:
            return 0
        if offset == REG_ERROR_STATUS:
            return self.error_status
        if offset == REG_ERROR_ADDR_LO:
            return self.error_addr & 0xFFFF_FFFF
        if offset == REG_ERROR_ADDR_HI:
            return self.error_addr >> 32
        if offset == REG_PIPE_REPLAYS:
            return self.pipe_replays

        if REG_FB_INTERVAL <= offset < REG_FB_COUNTS + REG_FB_COUNT_STRIDE * CORES:
            return self.feedback_unit.read_reg(offset)
        if self.maintenance and offset in MAINT_REGISTERS:
            return self.maint.read_reg(offset)

        part, field_offset, block = self._partition_register(offset)
        if block == REG_PART_CONFIG:
            config = self.parts[part]
            return (config.way_mask, config.min_lines, config.max_lines,
                    config.mshr_reserve, config.weight)[field_offset // 4]
        if field_offset == 0x10:
            return self.occupancy[part]
        return self.count[part][COUNTER_NAMES[field_offset // 4]] & 0xFFFF_FFFF

    def write_reg(self, offset, value, strb=0xF):
        offset &= 0xFFC
        if offset in (REG_ID, REG_VERSION, REG_BUILD, REG_STATUS, REG_ERROR_ADDR_LO, REG_ERROR_ADDR_HI,
                      REG_PIPE_REPLAYS):
            raise RegisterError(f"write to read-only register 0x{offset:03x}")
        if offset == REG_COUNTER_CLEAR:
            for counts in self.count:
                counts.update(dict.fromkeys(COUNTER_NAMES, 0))
            self.pipe_replays = 0
            return
        if offset == REG_ERROR_STATUS:
            if strb & 1:
                self.error_status &= ~value & 0x3
            return
        if self.maintenance and offset == REG_MAINT_VISITS:
            raise RegisterError(f"write to read-only register 0x{offset:03x}")
        if self.maintenance and offset in MAINT_REGISTERS:
            return self.maint.write_reg(offset, value, strb)

        if offset in (REG_STASH_PART, REG_JOIN_CTRL, REG_IRQ_ENABLE):
            value = self._lanes(self.read_reg(offset), value, strb)
            if offset == REG_STASH_PART:
                self.stash_part = value & 0xF
            elif offset == REG_JOIN_CTRL:
                self.join_enable = self.join and bool(value & 1)
                self.join_part = (value >> 4) & 0xF
            else:
                self.irq_enable = value & (0x7 if self.maintenance else 0x3)
            return

        if REG_FB_INTERVAL <= offset < REG_FB_COUNTS + REG_FB_COUNT_STRIDE * CORES:
            value = self._lanes(self.feedback_unit.read_reg(offset), value, strb)
            self.feedback_unit.write_reg(offset, value)
            return

        part, field_offset, block = self._partition_register(offset)
        if block != REG_PART_CONFIG:
            raise RegisterError(f"write to read-only counter 0x{offset:03x}")
        value = self._lanes(self.read_reg(offset), value, strb)
        config = self.parts[part]
        name, width = (("way_mask", 16), ("min_lines", 16), ("max_lines", 16),
                       ("mshr_reserve", 6), ("weight", 4))[field_offset // 4]
        setattr(config, name, value & ((1 << width) - 1))

    @property
    def irq(self):
        maint_done = self.maintenance and self.maint.done and self.irq_enable & IRQ_MAINT_DONE
        return bool(self.error_status & self.irq_enable) or bool(maint_done)

    # internals

    def _set_of(self, line):
        return (line >> OFFSET_BITS) & (self.sets - 1)

    def _lookup(self, line):
        set_index = self._set_of(line)
        for index, way in enumerate(self.tags[set_index]):
            if way.valid and way.line == line:
                return set_index, index
        return set_index, None

    def _demand_hit(self, set_index, way, request):
        entry = self.tags[set_index][way]
        if not entry.reuse:
            self._train(entry, increment=True)
        if entry.prefetched:
            self.feedback_unit.count("used", entry.core)
        entry.rrpv = 0
        entry.reuse = True
        entry.prefetched = False
        self.count[request.part]["hits"] += 1

    def _train(self, entry, increment):
        if not self.predictor_active:
            return
        index = predictor_index(entry.owner, entry.signature)
        step = 1 if increment else -1
        self.predictor_counters[index] = min(max(self.predictor_counters[index] + step, 0), PREDICTOR_MAX)

    def _insertion_rrpv(self, owner, signature):
        if self.predictor_active and self.predictor_counters[predictor_index(owner, signature)] == 0:
            return RRPV_DISTANT
        return RRPV_INSERT

    def _join_active(self):
        return self.join and self.join_enable

    def _joins(self, request):
        return request.join_build and self._join_active()

    def _allocation_part(self, request, write):
        return allocation_part(request, write, self.stash_part, self.join_part, self._join_active())

    def _requester_part(self, request):
        return requester_part(request, True, self.stash_part, self.join_part, self._join_active())

    def register_state(self):
        """STASH_PART, the join partition and whether join is active, for allocation_part()."""
        return self.stash_part, self.join_part, self._join_active()

    def _candidates(self, set_index, owner, join_build):
        config = self.parts[owner]
        join_ways = self.parts[self.join_part].way_mask if self._join_active() else 0
        at_max = self.occupancy[owner] >= config.max_lines
        result = []
        pending = {mshr.way for mshr in self.in_flight.values()
                   if mshr.set_index == set_index and mshr.way is not None}
        for index, way in enumerate(self.tags[set_index]):
            if not (config.way_mask >> index) & 1 or index in pending:
                continue
            if not join_build and (join_ways >> index) & 1:
                continue
            if way.valid:
                if self._join_active() and way.owner == self.join_part:
                    continue
                protected = self.occupancy[way.owner] <= self.parts[way.owner].min_lines
                if way.owner != owner and protected:
                    continue
            if at_max and not (way.valid and way.owner == owner):
                continue
            result.append(index)
        return result

    def _may_take_mshr(self, part):
        # With every MSHR free, a partition may allocate if it has a
        # reservation or the free MSHRs outnumber the others' reservations.
        others = sum(config.mshr_reserve for index, config in enumerate(self.parts) if index != part)
        return self.parts[part].mshr_reserve > 0 or self.mshrs > others

    def _choose_victim(self, set_index, candidates):
        ways = self.tags[set_index]
        for index in candidates:
            if not ways[index].valid:
                return index

        oldest = max(ways[index].rrpv for index in candidates)
        if oldest < RRPV_MAX:
            for index in candidates:
                ways[index].rrpv += RRPV_MAX - oldest
        return next(index for index in candidates if ways[index].rrpv == RRPV_MAX)

    def _allocate(self, set_index, candidates, line, owner, request, outcome):
        # The slice reads the counter at T0 and trains at T3, so the victim's own
        # decrement is not seen by this insertion.
        rrpv = self._insertion_rrpv(owner, request.signature)
        way = self._choose_victim(set_index, candidates)
        entry = self.tags[set_index][way]

        if entry.valid:
            if not entry.reuse:
                self._train(entry, increment=False)
            outcome.victim = entry.line
            self.count[entry.owner]["evictions"] += 1
            self.occupancy[entry.owner] -= 1
            if entry.dirty:
                self.count[entry.owner]["writebacks"] += 1
                self._write_memory(entry.line, self.image(entry.line), FULL_STRB, outcome, entry.owner)

        self.tags[set_index][way] = Way(valid=True, line=line, owner=owner, core=request.core,
                                        signature=request.signature, rrpv=rrpv)
        self.occupancy[owner] += 1
        outcome.way = way
        return way

    def _invalidate(self, set_index, way):
        entry = self.tags[set_index][way]
        self.occupancy[entry.owner] -= 1
        self.tags[set_index][way] = Way(rrpv=entry.rrpv)

    def _take_fill_error(self, line):
        if line not in self.failing_fills:
            return False
        self.failing_fills.discard(line)
        self._record_error(ERROR_FILL, line)
        return True

    def _record_error(self, bit, line):
        if not self.error_status:
            self.error_addr = line
        self.error_status |= bit

    def _write_memory(self, line, data, strb, outcome, part):
        outcome.mem_writes.append((line, data, strb))
        outcome.write_parts.append(part)
        self.memory[line] = merge(self.memory.get(line, ZERO_LINE), data, strb)

    def _partition_register(self, offset):
        for block in (REG_PART_CONFIG, REG_PART_COUNTERS):
            if block <= offset < block + PARTS * REG_PART_STRIDE:
                part, field_offset = divmod(offset - block, REG_PART_STRIDE)
                if field_offset <= 0x10:
                    return part, field_offset, block
        raise RegisterError(f"unmapped register 0x{offset:03x}")

    @staticmethod
    def _lanes(old, value, strb):
        mask = sum(0xFF << (8 * lane) for lane in range(4) if (strb >> lane) & 1)
        return (old & ~mask) | (value & mask)
