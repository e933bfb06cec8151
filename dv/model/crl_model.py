"""Transaction-level reference model of the Corrie-LLC slice."""

from dataclasses import dataclass, field

LINE_BYTES = 64
OFFSET_BITS = 6
ADDR_MASK = (1 << 48) - 1
WAYS = 16
PARTS = 16
RRPV_MAX = 3
RRPV_INSERT = 2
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
REG_PART_CONFIG = 0x200
REG_PART_COUNTERS = 0x400
REG_PART_STRIDE = 0x20

ID_VALUE = 0x4352_4C4C
VERSION_VALUE = 0x0001_0000
ERROR_WRITE = 1 << 0
ERROR_FILL = 1 << 1

COUNTER_NAMES = ("hits", "misses", "evictions", "writebacks")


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


@dataclass
class Outcome:
    kind: str
    data: bytes = None
    mem_reads: list = field(default_factory=list)
    mem_writes: list = field(default_factory=list)
    resp: str = "OKAY"
    way: int = None
    victim: int = None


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
class PartitionConfig:
    way_mask: int = (1 << WAYS) - 1
    min_lines: int = 0
    max_lines: int = 0
    mshr_reserve: int = 0
    weight: int = 1


class SliceModel:
    """Line addresses are line-aligned byte addresses (addr[5:0] = 0)."""

    def __init__(self, sets=2048, mshrs=48, predictor=True, join=True, feedback=True):
        if sets < 4 or sets & (sets - 1):
            raise ValueError("sets must be a power of two of at least 4")
        self.sets = sets
        self.set_bits = sets.bit_length() - 1
        self.mshrs = mshrs
        self.predictor = predictor
        self.join = join
        self.feedback = feedback
        self.memory = {}
        self.failing_fills = set()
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
        error = self._take_fill_error(line)

        if not candidates:
            if error:
                return Outcome("noalloc", data=ZERO_LINE, mem_reads=[line], resp="SLVERR")
            return Outcome("noalloc", data=self.image(line), mem_reads=[line])

        outcome = Outcome("miss", mem_reads=[line])
        way = self._allocate(set_index, candidates, line, owner, request, outcome)
        self.tags[set_index][way].prefetched = request.prefetch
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
            self._write_memory(line, masked(data, strb), strb, outcome)
            return outcome

        full = strb == FULL_STRB
        if not full and not self._may_take_mshr(owner):
            raise RuntimeError(f"partition {owner} can never take an MSHR, check MSHR_RESERVE")

        outcome = Outcome("miss", mem_reads=[] if full else [line])
        way = self._allocate(set_index, candidates, line, owner, request, outcome)
        self.tags[set_index][way].dirty = True
        self.apply_write(addr, data, strb, user)
        if not full and self._take_fill_error(line):
            self._invalidate(set_index, way)
            self._write_memory(line, masked(data, strb), strb, outcome)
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
                "reuse": entry.reuse, "prefetched": entry.prefetched}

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
        if offset in (REG_ID, REG_VERSION, REG_BUILD, REG_STATUS, REG_ERROR_ADDR_LO, REG_ERROR_ADDR_HI):
            raise RegisterError(f"write to read-only register 0x{offset:03x}")
        if offset == REG_COUNTER_CLEAR:
            for counts in self.count:
                counts.update(dict.fromkeys(COUNTER_NAMES, 0))
            return
        if offset == REG_ERROR_STATUS:
            if strb & 1:
                self.error_status &= ~value & 0x3
            return

        if offset in (REG_STASH_PART, REG_JOIN_CTRL, REG_IRQ_ENABLE):
            value = self._lanes(self.read_reg(offset), value, strb)
            if offset == REG_STASH_PART:
                self.stash_part = value & 0xF
            elif offset == REG_JOIN_CTRL:
                self.join_enable = self.join and bool(value & 1)
                self.join_part = (value >> 4) & 0xF
            else:
                self.irq_enable = value & 0x3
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
        return bool(self.error_status & self.irq_enable)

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
        entry.rrpv = 0
        entry.reuse = True
        entry.prefetched = False
        self.count[request.part]["hits"] += 1

    def _join_active(self):
        return self.join and self.join_enable

    def _joins(self, request):
        return request.join_build and self._join_active()

    def _allocation_part(self, request, write):
        if self._joins(request):
            return self.join_part
        if write and request.stash:
            return self.stash_part
        return request.part

    def _candidates(self, set_index, owner, join_build):
        config = self.parts[owner]
        join_ways = self.parts[self.join_part].way_mask if self._join_active() else 0
        at_max = self.occupancy[owner] >= config.max_lines
        result = []
        for index, way in enumerate(self.tags[set_index]):
            if not (config.way_mask >> index) & 1:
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
        way = self._choose_victim(set_index, candidates)
        entry = self.tags[set_index][way]

        if entry.valid:
            outcome.victim = entry.line
            self.count[entry.owner]["evictions"] += 1
            self.occupancy[entry.owner] -= 1
            if entry.dirty:
                self.count[entry.owner]["writebacks"] += 1
                self._write_memory(entry.line, self.image(entry.line), FULL_STRB, outcome)

        self.tags[set_index][way] = Way(valid=True, line=line, owner=owner, core=request.core,
                                        signature=request.signature, rrpv=RRPV_INSERT)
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

    def _write_memory(self, line, data, strb, outcome):
        outcome.mem_writes.append((line, data, strb))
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
