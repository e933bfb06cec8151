# Reference model of the regulator: budgets, classes, arbitration, counters and registers

from collections import deque

FRAC_W = 12
BEAT = 1 << FRAC_W
LEVEL_FLOOR = -2 * BEAT
PORT_BURST = 4 * BEAT
RATE_MASK = (1 << 14) - 1
BURST_MASK = (1 << 12) - 1
WORD_MASK = (1 << 32) - 1
PENDING_MAX = (1 << 8) - 1

CLASS_0 = 0
CLASS_1 = 1
CLASS_2 = 2
CLASS_NONE = 3
CLASS_NAMES = {CLASS_0: "0", CLASS_1: "1", CLASS_2: "2", CLASS_NONE: "NONE"}

MBR_ID = 0x4D42_5247
MBR_VERSION = 0x0001_0000

# Register map
REG_ID = 0x000
REG_VERSION = 0x004
REG_CTRL = 0x008
REG_PORT_RATE = 0x00C
REG_DEPTHS = 0x010
REG_PORT_LEVEL = 0x014
REG_ERR_STATUS = 0x020
REG_ERR_ADDR_LO = 0x024
REG_ERR_ADDR_HI = 0x028
REG_ERR_ID = 0x02C
REG_ERR_COUNT = 0x030
REG_IRQ_ENABLE = 0x034

PART_BASE = 0x100
PART_STRIDE = 0x40
MIN_RATE = 0x00
MAX_RATE = 0x04
BURST = 0x08
LIMIT = 0x0C
READ_BEATS = 0x10
WRITE_BEATS = 0x14
THROTTLED = 0x18
MIN_LEVEL = 0x1C
MAX_LEVEL = 0x20

MIN_RATE_RESET = 0
MAX_RATE_RESET = 0x2000
PORT_RATE_RESET = 0x2000
BURST_RESET = 64

PART_COUNTERS = {READ_BEATS: "read_beats", WRITE_BEATS: "write_beats", THROTTLED: "throttled"}


def part_reg(part, offset):
    return PART_BASE + PART_STRIDE * part + offset


def id_hash(ident):
    folded = 0
    while ident:
        folded ^= ident & 0xF
        ident >>= 4
    return folded


def rate_code(beats_per_cycle):
    """2.12 code of a rate given in beats per cycle, rounded down."""
    return min(RATE_MASK, int(beats_per_cycle * BEAT))


def bucket_next(level, rate, cap, charged):
    return min(cap, max(LEVEL_FLOOR, level + rate - charged * BEAT))


def level_word(level):
    return level & WORD_MASK


def merge_strobes(old, new, strb):
    value = 0
    for lane in range(4):
        source = new if strb >> lane & 1 else old
        value |= source & (0xFF << 8 * lane)
    return value


def one_hot_index(vector):
    if vector == 0:
        return None
    if vector & (vector - 1):
        return -1
    return vector.bit_length() - 1


class Partition:
    def __init__(self):
        self.min_rate = MIN_RATE_RESET
        self.max_rate = MAX_RATE_RESET
        self.burst = BURST_RESET
        self.hard_limit = 0
        self.minb = BURST_RESET * BEAT
        self.maxb = BURST_RESET * BEAT
        self.read_beats = 0
        self.write_beats = 0
        self.throttled = 0
        # Cycles that THROTTLED may or may not have counted, when the testbench could not tell
        # whether the cross-channel hold applied
        self.throttled_slack = 0


class MbrModel:
    """Budgets and registers of the regulator, stepped once a cycle from the observed grants.

    Per cycle, call step() with the eligible and grant vectors of that cycle, the stalled class 0
    candidates of each channel and the bursts granted in it, then taken() for each controller
    address handshake of that cycle and write() for an APB write whose access phase completed in
    it. read() gives the value a read returns when its setup phase is the current cycle, so call
    it before step() of that cycle; read_slack() gives how far above it THROTTLED may be, and
    settle() takes the value read back.
    """

    def __init__(self, parts=16, read_depth=4, write_depth=4, id_w=10):
        self.parts = parts
        self.read_depth = read_depth
        self.write_depth = write_depth
        self.id_w = id_w
        self.reset()

    def reset(self):
        self.partitions = [Partition() for _ in range(self.parts)]
        self.enable = 1
        self.port_rate = PORT_RATE_RESET
        self.portb = PORT_BURST
        self.err_error = 0
        self.err_write = 0
        self.err_addr = 0
        self.err_id = 0
        self.err_count = 0
        self.irq_enable = 0
        # Eligible heads of each channel that the cross-channel hold kept back in the last step,
        # or may have kept back where the stall was not known
        self.cross_held = {"ar": 0, "aw": 0}
        self.cross_open = {"ar": 0, "aw": 0}
        self.stalls = {"ar": False, "aw": False}
        # Requests in the AR and AW output queues, oldest first, as whether each was granted in
        # class 0
        self.output = {"ar": deque(), "aw": deque()}
        self.queue_hold = {"ar": False, "aw": False}
        self.hold_reason = {"ar": "", "aw": ""}
        # The round-robin pointer after reset is not specified, so the first pick of a
        # channel may be any partition of the winning class.
        self.pointer = {"ar": None, "aw": None}

    # Classes
    def class_of(self, part):
        if not self.enable:
            return CLASS_1
        state = self.partitions[part]
        if state.hard_limit and state.maxb < 0:
            return CLASS_NONE
        if state.minb >= 0:
            return CLASS_0
        if state.maxb >= 0:
            return CLASS_1
        return CLASS_2

    def may_issue(self, cls, hold=False):
        if cls == CLASS_NONE:
            return False
        if cls == CLASS_0 or not self.enable:
            return True
        return self.portb >= 0 and not hold

    def held_back(self, part, hold=False):
        """The class of the partition keeps an eligible head from issuing."""
        return not self.may_issue(self.class_of(part), hold)

    # Cross-channel hold
    def stall_of(self, stalled):
        """Whether a class 0 head of a channel is stalled in this cycle.

        stalled is (sure, maybe), the vectors of partitions whose head surely or possibly meets
        every eligibility condition but room downstream while that room is surely or possibly
        missing; a plain vector stands for both. True when a class 0 head is surely stalled,
        None when one may be, else False.
        """
        sure, maybe = stalled if isinstance(stalled, tuple) else (stalled, stalled)
        maybe |= sure
        class_0 = [p for p in range(self.parts) if maybe >> p & 1 and self.class_of(p) == CLASS_0]
        if any(sure >> p & 1 for p in class_0):
            return True
        return None if class_0 else False

    def taken(self, channel):
        """The controller took the oldest request of a channel's output queue."""
        if self.output[channel]:
            self.output[channel].popleft()

    def queued_class_0(self, channel):
        return any(self.output[channel])

    # Arbitration
    def expected_grants(self, channel, eligible, hold=False):
        candidates = [p for p in range(self.parts) if eligible >> p & 1 and not self.held_back(p, hold)]
        if not candidates:
            return set()
        best = min(self.class_of(p) for p in candidates)
        winners = [p for p in candidates if self.class_of(p) == best]
        pointer = self.pointer[channel]
        if pointer is None:
            return set(winners)
        return {min(winners, key=lambda p: (p - pointer) % self.parts)}

    def _grant_errors(self, channel, eligible, index, hold):
        errors = []
        if index is not None and not eligible >> index & 1:
            errors.append(f"{channel} grant to partition {index} without an eligible head")
        expected = self.expected_grants(channel, eligible, hold)
        held = f", classes 1 and 2 held by {self.hold_reason[channel]}" if hold else ""
        if index is None and expected:
            errors.append(
                f"{channel} no grant while partition {min(expected)} may issue "
                f"(class {CLASS_NAMES[self.class_of(min(expected))]}, {self.describe(eligible)}{held})"
            )
        elif index is not None and index not in expected:
            if expected:
                wanted = f"expected partition {sorted(expected)}"
            else:
                wanted = "no partition may issue"
            errors.append(
                f"{channel} grant to partition {index} of class {CLASS_NAMES[self.class_of(index)]}, "
                f"{wanted} ({self.describe(eligible)}{held})"
            )
        return errors

    def check_arbitration(self, channel, eligible, grant, hold=False):
        """Errors of a channel's grant. An unknown hold (None) accepts a grant that is right
        under either value."""
        index = one_hot_index(grant)
        if index == -1:
            return [f"{channel} grant {grant:#06x} is not one-hot"]
        if hold is None:
            free = self._grant_errors(channel, eligible, index, False)
            held = self._grant_errors(channel, eligible, index, True)
            errors = [] if not free or not held else free + held
        else:
            errors = self._grant_errors(channel, eligible, index, hold)
        if index is not None:
            self.pointer[channel] = (index + 1) % self.parts
        return errors

    def settle_hold(self, channel, eligible, grant, hold):
        """An unknown hold as the grant shows it: a class 1 or 2 grant rules it out, and a
        missing grant that only the hold explains confirms it."""
        if hold is not None:
            return hold
        index = one_hot_index(grant)
        if index is not None and index >= 0 and self.class_of(index) in (CLASS_1, CLASS_2):
            return False
        if index is None and self.expected_grants(channel, eligible, False):
            return True
        return None

    def describe(self, eligible):
        heads = [f"{p}:{CLASS_NAMES[self.class_of(p)]}" for p in range(self.parts) if eligible >> p & 1]
        pointer = self.pointer
        return f"eligible {' '.join(heads)}, PORTB {self.portb / BEAT:.3f}, pointer {pointer}"

    # One cycle
    def step(self, rd_eligible, wr_eligible, rd_grant, wr_grant, errors_entered=(), rd_stalled=0, wr_stalled=0):
        """Check this cycle's grants and update the state at the closing edge.

        errors_entered lists the bursts granted in this cycle as (write, addr, ident), the read first.
        rd_stalled and wr_stalled are the stalled candidates of each channel, as for stall_of().
        """
        # The hold is registered, so a stall holds the other channel in the next cycle. A class 0
        # request in the other output queue at the start of the cycle holds it as well.
        stalls = {"ar": self.stall_of(rd_stalled), "aw": self.stall_of(wr_stalled)}
        holds = {"ar": False, "aw": False}
        self.queue_hold = {"ar": False, "aw": False}
        for channel, other in (("ar", "aw"), ("aw", "ar")):
            if not self.enable:
                continue
            queued = self.queued_class_0(other)
            stalled = self.stalls[other]
            self.queue_hold[channel] = queued
            if queued:
                holds[channel] = True
                self.hold_reason[channel] = f"a class 0 request in the {other.upper()} output queue"
            else:
                holds[channel] = stalled
                self.hold_reason[channel] = f"a class 0 head stalled on {other.upper()}"
        self.stalls = stalls
        holds = {
            "ar": self.settle_hold("ar", rd_eligible, rd_grant, holds["ar"]),
            "aw": self.settle_hold("aw", wr_eligible, wr_grant, holds["aw"]),
        }
        problems = self.check_arbitration("ar", rd_eligible, rd_grant, holds["ar"])
        problems += self.check_arbitration("aw", wr_eligible, wr_grant, holds["aw"])

        self.cross_held = {"ar": 0, "aw": 0}
        self.cross_open = {"ar": 0, "aw": 0}
        for part, state in enumerate(self.partitions):
            surely = possibly = False
            for channel, eligible in (("ar", rd_eligible), ("aw", wr_eligible)):
                if not eligible >> part & 1:
                    continue
                hold = holds[channel]
                surely |= self.held_back(part, bool(hold))
                possibly |= hold is None and self.held_back(part, True)
                if hold is not False and self.held_back(part, True) and not self.held_back(part):
                    target = self.cross_held if hold else self.cross_open
                    target[channel] |= 1 << part
            if surely:
                state.throttled = (state.throttled + 1) & WORD_MASK
            elif possibly:
                state.throttled_slack += 1

        read_part = one_hot_index(rd_grant)
        write_part = one_hot_index(wr_grant)

        # Bursts go to the error slot, every other grant to the output queue
        bursts = {"aw" if write else "ar" for write, _, _ in errors_entered}
        for channel, part in (("ar", read_part), ("aw", write_part)):
            if part is not None and part >= 0 and channel not in bursts:
                self.output[channel].append(self.class_of(part) == CLASS_0)

        charged = [0] * self.parts
        for part in (read_part, write_part):
            if part is not None and part >= 0:
                charged[part] += 1
        for part, state in enumerate(self.partitions):
            cap = state.burst * BEAT
            state.minb = bucket_next(state.minb, state.min_rate, cap, charged[part])
            state.maxb = bucket_next(state.maxb, state.max_rate, cap, charged[part])
        self.portb = bucket_next(self.portb, self.port_rate, PORT_BURST, sum(charged))
        if read_part is not None and read_part >= 0:
            state = self.partitions[read_part]
            state.read_beats = (state.read_beats + 1) & WORD_MASK
        if write_part is not None and write_part >= 0:
            state = self.partitions[write_part]
            state.write_beats = (state.write_beats + 1) & WORD_MASK

        for write, addr, ident in errors_entered:
            self.err_count = (self.err_count + 1) & WORD_MASK
            if not self.err_error:
                self.err_error = 1
                self.err_write = int(write)
                self.err_addr = addr
                self.err_id = ident
        return problems

    @property
    def irq(self):
        return int(bool(self.err_error and self.irq_enable))

    # Registers
    def _decode(self, addr):
        addr &= 0xFFC
        if addr >= PART_BASE:
            part, offset = divmod(addr - PART_BASE, PART_STRIDE)
            if part < self.parts and offset <= MAX_LEVEL:
                return part, offset
            return None, None
        return None, addr

    def read(self, addr):
        """Value and PSLVERR of a read whose setup phase is this cycle."""
        part, offset = self._decode(addr)
        if part is not None:
            state = self.partitions[part]
            values = {
                MIN_RATE: state.min_rate,
                MAX_RATE: state.max_rate,
                BURST: state.burst,
                LIMIT: state.hard_limit,
                READ_BEATS: state.read_beats,
                WRITE_BEATS: state.write_beats,
                THROTTLED: state.throttled,
                MIN_LEVEL: level_word(state.minb),
                MAX_LEVEL: level_word(state.maxb),
            }
            return values[offset], 0
        values = {
            REG_ID: MBR_ID,
            REG_VERSION: MBR_VERSION,
            REG_CTRL: self.enable,
            REG_PORT_RATE: self.port_rate,
            REG_DEPTHS: self.read_depth | self.write_depth << 8 | self.parts << 16,
            REG_PORT_LEVEL: level_word(self.portb),
            REG_ERR_STATUS: self.err_error | self.err_write << 1,
            REG_ERR_ADDR_LO: self.err_addr & WORD_MASK,
            REG_ERR_ADDR_HI: self.err_addr >> 32 & 0xFFFF,
            REG_ERR_ID: self.err_id & ((1 << self.id_w) - 1),
            REG_ERR_COUNT: self.err_count,
            REG_IRQ_ENABLE: self.irq_enable,
        }
        if offset is None or offset not in values:
            return 0, 1
        return values[offset], 0

    def read_slack(self, addr):
        """How far above read() a value read in this cycle may be."""
        part, offset = self._decode(addr)
        if part is None or offset != THROTTLED:
            return 0
        return self.partitions[part].throttled_slack

    def accepts(self, addr, value, expected, slack):
        return (value - expected) & WORD_MASK <= slack

    def settle(self, addr, value, expected, slack):
        """Take the THROTTLED value read back, read() and read_slack() as they were at its setup."""
        part, offset = self._decode(addr)
        if part is None or offset != THROTTLED:
            return
        state = self.partitions[part]
        state.throttled = (state.throttled + value - expected) & WORD_MASK
        state.throttled_slack = max(0, state.throttled_slack - slack)

    def write(self, addr, data, strb=0xF):
        """Apply a write at the end of its access phase; returns PSLVERR."""
        part, offset = self._decode(addr)
        if part is not None:
            state = self.partitions[part]
            if offset in PART_COUNTERS:
                setattr(state, PART_COUNTERS[offset], 0)
                if offset == THROTTLED:
                    state.throttled_slack = 0
            elif offset == MIN_RATE:
                state.min_rate = merge_strobes(state.min_rate, data, strb) & RATE_MASK
            elif offset == MAX_RATE:
                state.max_rate = merge_strobes(state.max_rate, data, strb) & RATE_MASK
            elif offset == BURST:
                state.burst = merge_strobes(state.burst, data, strb) & BURST_MASK or 1
            elif offset == LIMIT:
                state.hard_limit = merge_strobes(state.hard_limit, data, strb) & 1
            else:
                return 1
            return 0
        if offset == REG_CTRL:
            self.enable = merge_strobes(self.enable, data, strb) & 1
        elif offset == REG_PORT_RATE:
            self.port_rate = merge_strobes(self.port_rate, data, strb) & RATE_MASK
        elif offset == REG_ERR_STATUS:
            if strb & 1 and data & 1:
                self.err_error = 0
                self.err_write = 0
        elif offset == REG_ERR_COUNT:
            self.err_count = 0
        elif offset == REG_IRQ_ENABLE:
            self.irq_enable = merge_strobes(self.irq_enable, data, strb) & 1
        else:
            return 1
        return 0
