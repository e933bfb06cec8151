"""Top-level environment of the regulator: upstream master, controller model, scoreboard and checks.

Typical use in a test::

    env = MbrEnv(dut)                                # seed from MBR_SEED unless given
    env.ctrl.latency = (4, 20)                       # controller behaviour, see Controller
    await env.start()                                # clock, engine, first reset
    await env.configure(3, max_rate=0.25, burst=8, hard_limit=True)
    await env.set_port_rate(0.94)
    value = await env.reg_read(0x014)                # checked against the model by the engine
    request = env.read(3, ident=5)                   # one request, returns a Request
    env.write(4, strb=0xFF, length=2)                # a burst, answered with SLVERR
    flow = env.stream(3, "ar", own_ids=True)         # keeps partition 3 fed with reads
    await env.cycles(2000)
    flow.stop()
    await env.drain()
    rate = len(env.issued(start, end, part=3)) / (end - start)
    env.check_target("name", rate, ">= 0.25", rate >= 0.25)   # measurements.json
    env.finish()                                     # raises on any recorded failure

Credits: env.up.credit_mode (default on) and env.up.credit_delay, env.set_credit_mode(False)
for a master that ignores credits. env.up.credits[channel][part] holds the master's count.
Measurements: a Request keeps the cycles of its handshakes, grant and issue, and
env.issue_log[channel] lists (cycle, request) for every downstream address handshake.
Resets: await env.reset(cycles, before_release=...), env.reset_release_cycle is the first
cycle after it, env.reset_hook drives signals at exact cycles around it, and
env.reset_entry_hook drives the peers in the first reset cycle, after they have been idled.

Every cycle the engine samples the ports and the arbiter observation vectors, steps the
reference model (crl_mbr_model.MbrModel) and checks grants, credits, registers read over APB,
the interrupt, and every request and response at both AXI ports. A failed check raises
CheckError from the engine, which ends the test.

Grants are checked with the cross-channel hold, which keeps classes 1 and 2 of one channel back
while the other channel's output queue holds a request granted in class 0, or in the cycle
after a class 0 head of the other channel waited only for room downstream. The model keeps the
class 0 flag of every output queue entry from its grant to the controller's handshake, which
the testbench sees exactly. For the stall the engine finds the heads that wait only for room
and passes them to the model. Where the testbench cannot be sure of such a stall (see
_stalled_heads), the model accepts a grant that is right with or without the hold, and a
THROTTLED read may be higher by the cycles it left open.
"""

import json
import os
import random
import sys
from collections import defaultdict, deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, RisingEdge
from cocotb_coverage.coverage import CoverPoint, coverage_db
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi.axi_channels import AxiReadBus, AxiWriteBus

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from crl_mbr_model import (  # noqa: E402
    BURST,
    CLASS_0,
    CLASS_NAMES,
    CLASS_NONE,
    LIMIT,
    MAX_RATE,
    MIN_RATE,
    PENDING_MAX,
    REG_CTRL,
    REG_PORT_RATE,
    MbrModel,
    id_hash,
    part_reg,
    rate_code,
)

DATA_BYTES = 64
FULL_STRB = (1 << DATA_BYTES) - 1
OKAY = 0
EXOKAY = 1
SLVERR = 2
DECERR = 3
PERIOD_NS = 2
CHANNELS = ("ar", "aw")


class CheckError(AssertionError):
    pass


# Cover points of the test plan
@CoverPoint("mbr.issue", xf=lambda channel, cls: f"{channel} class {cls}",
            bins=[f"{c} class {k}" for c in CHANNELS for k in (0, 1, 2)])
def cover_issue(channel, cls):
    pass


@CoverPoint("mbr.port_bucket_hold", xf=lambda channel: channel, bins=list(CHANNELS))
def cover_port_hold(channel):
    pass


@CoverPoint("mbr.cross_channel_hold", xf=lambda channel: channel, bins=list(CHANNELS))
def cover_cross_channel_hold(channel):
    pass


@CoverPoint("mbr.hard_limit_hold", xf=lambda channel: channel, bins=list(CHANNELS))
def cover_hard_limit_hold(channel):
    pass


@CoverPoint("mbr.credits_exhausted", xf=lambda channel: channel, bins=list(CHANNELS))
def cover_credits_exhausted(channel):
    pass


@CoverPoint("mbr.error_slot_second_burst", xf=lambda channel: channel, bins=list(CHANNELS))
def cover_second_burst(channel):
    pass


@CoverPoint("mbr.budget_write_at_issue", xf=lambda field: field, bins=["min_rate", "max_rate", "burst"])
def cover_budget_write(field):
    pass


BUDGET_FIELDS = {MIN_RATE: "min_rate", MAX_RATE: "max_rate", BURST: "burst"}


def export_coverage(directory):
    directory.mkdir(parents=True, exist_ok=True)
    coverage_db.export_to_yaml(str(directory / "coverage.yml"))


def value_of(handle):
    try:
        return int(handle.value)
    except ValueError:
        raise CheckError(f"{handle._name} is not known: {handle.value}") from None


class Config:
    """Top parameters and run settings, from the environment the Makefile sets."""

    def __init__(self):
        self.parts = int(os.environ.get("MBR_PARTS", "16"))
        self.read_depth = int(os.environ.get("MBR_READ_DEPTH", "4"))
        self.write_depth = int(os.environ.get("MBR_WRITE_DEPTH", "4"))
        self.id_w = int(os.environ.get("MBR_ID_W", "10"))
        self.seed = int(os.environ.get("MBR_SEED", "1"))
        self.results_dir = Path(os.environ.get("MBR_RESULTS_DIR", "."))

    def depth(self, channel):
        return self.read_depth if channel == "ar" else self.write_depth


class Request:
    """One upstream request and what the testbench saw of it.

    Cycles: accept (upstream handshake), queue (written into its queue, later than accept for
    a request that parked), beats_done (last W beat taken), w_ready (first cycle in which a
    write's beats allow it to be eligible), grant (arbiter),
    issue (first cycle at the head of the downstream port), downstream (controller handshake),
    response (last upstream response beat).
    """

    _sequence = 0

    def __init__(self, kind, part, ident, addr, length=0, size=6, burst=1, lock=0, cache=3, prot=0, qos=0,
                 data=0, strb=FULL_STRB, aw_delay=0, w_delay=0):
        Request._sequence += 1
        self.sequence = Request._sequence
        self.kind = kind
        self.channel = "ar" if kind == "read" else "aw"
        self.part = part
        self.ident = ident
        self.hash = id_hash(ident)
        self.addr = addr
        self.length = length
        self.size = size
        self.burst = burst
        self.lock = lock
        self.cache = cache
        self.prot = prot
        self.qos = qos
        self.data = data
        self.strb = strb
        self.aw_delay = aw_delay
        self.w_delay = w_delay
        self.beats_taken = 0
        self.beats_sent = 0
        self.accept_cycle = None
        self.beats_done_cycle = None
        self.queue_cycle = None
        self.w_ready_cycle = None
        self.grant_cycle = None
        self.grant_class = None
        self.issue_cycle = None
        self.downstream_cycle = None
        self.response_cycle = None
        self.controller_data = None
        self.controller_resp = None
        self.landed = 0
        self.responses = 0
        self.dropped = False
        self.parked_until = None
        self.done = Event()

    @property
    def is_burst(self):
        return self.length != 0

    def fields(self):
        return (self.ident, self.addr, self.length, self.size, self.burst, self.lock, self.cache, self.prot,
                self.qos, self.part)

    def describe(self):
        text = f"{self.kind} p{self.part} id={self.ident:#x} addr={self.addr:#x}"
        if self.length:
            text += f" len={self.length}"
        if self.accept_cycle is not None:
            text += f" accepted@{self.accept_cycle}"
        if self.grant_cycle is not None:
            text += f" granted@{self.grant_cycle}"
            if self.grant_class is not None:
                text += f" in class {CLASS_NAMES[self.grant_class]}"
        return text


class Stream:
    """Background demand of one partition on one channel, started by MbrEnv.stream()."""

    def __init__(self, env, part, channel, count, make, backlog):
        self.env = env
        self.part = part
        self.channel = channel
        self.count = count
        self.make = make
        self.backlog = backlog
        self.sent = 0
        self.requests = []

    def stop(self):
        if self in self.env.streams:
            self.env.streams.remove(self)

    def feed(self):
        pending = self.env.up.pending[self.channel][self.part]
        while len(pending) < self.backlog and (self.count is None or self.sent < self.count):
            self.requests.append(self.make(self))
            self.sent += 1
        if self.count is not None and self.sent >= self.count:
            self.stop()


class Upstream:
    """AXI master on the s_axi ports, driven by the engine once a cycle.

    Requests wait per channel and partition. In credit mode (credit_mode True, the default) a
    request is presented only while its partition holds a credit; a credit pulse seen in cycle
    c lets a request be presented from cycle c + credit_delay. With credit_mode False requests
    go in creation order whatever the credits. gap is the chance that no new request is
    presented in a cycle, and r_stall/b_stall the chance that RREADY/BREADY are low. A write
    made with aw_delay N presents its W beats N cycles before its AW, and one made with
    w_delay N presents them N cycles after its AW handshake. With w_lead N the master picks
    up to N writes beyond the one on AW and sends their beats as soon as it can, so W runs
    ahead of AW.
    """

    def __init__(self, env, dut):
        self.env = env
        self.read_bus = AxiReadBus.from_prefix(dut, "s_axi")
        self.write_bus = AxiWriteBus.from_prefix(dut, "s_axi")
        self.credit_mode = True
        self.credit_delay = 2
        self.w_lead = 0
        self.gap = 0.0
        self.r_stall = 0.0
        self.b_stall = 0.0
        self.reset_state()
        self.idle_bus()

    def reset_state(self):
        parts = self.env.config.parts
        self.pending = {channel: [deque() for _ in range(parts)] for channel in CHANNELS}
        self.credits = {channel: [self.env.config.depth(channel)] * parts for channel in CHANNELS}
        self.credit_returns = {channel: deque() for channel in CHANNELS}
        self.current = {"ar": None, "aw": None}
        self.aw_wait = 0
        self.aw_picked = deque()
        self.w_order = deque()
        self.w_current = None
        self.valid = {"ar": 0, "aw": 0, "w": 0}
        self.rready = 0
        self.bready = 0

    def idle_bus(self):
        self.read_bus.ar.arvalid.value = 0
        self.write_bus.aw.awvalid.value = 0
        self.write_bus.w.wvalid.value = 0
        self.read_bus.r.rready.value = 0
        self.write_bus.b.bready.value = 0

    def drop_all(self):
        for channel in CHANNELS:
            for queue in self.pending[channel]:
                for request in queue:
                    request.dropped = True
                    request.done.set()
        self.reset_state()

    def add(self, request):
        self.pending[request.channel][request.part].append(request)

    def pending_count(self):
        return sum(len(q) for channel in CHANNELS for q in self.pending[channel])

    def on_credit(self, channel, vector, cycle):
        part = 0
        while vector:
            if vector & 1:
                self.credit_returns[channel].append((cycle + self.credit_delay, part))
            vector >>= 1
            part += 1

    def _select(self, channel, cycle):
        """Oldest waiting request that may be presented in cycle + 1."""
        returns = self.credit_returns[channel]
        while returns and returns[0][0] <= cycle + 1:
            _, part = returns.popleft()
            self.credits[channel][part] += 1
            if self.credits[channel][part] > self.env.config.depth(channel):
                self.env.fail(f"{channel} credit of partition {part} above the queue depth after a pulse")
        best = None
        for part, queue in enumerate(self.pending[channel]):
            if not queue:
                continue
            if self.credit_mode and self.credits[channel][part] == 0:
                cover_credits_exhausted(channel)
                continue
            if best is None or queue[0].sequence < best.sequence:
                best = queue[0]
        if best is None:
            return None
        self.pending[channel][best.part].popleft()
        self.credits[channel][best.part] -= 1
        return best

    def drive(self, cycle, rng, ar_taken, aw_taken, w_taken):
        ar = self.read_bus.ar
        aw = self.write_bus.aw
        w = self.write_bus.w

        # Address channels
        if ar_taken:
            self.current["ar"] = None
        if self.current["ar"] is None and not (self.gap and rng.random() < self.gap):
            request = self._select("ar", cycle)
            if request is not None:
                self.current["ar"] = request
                ar.arid.value = request.ident
                ar.araddr.value = request.addr
                ar.arlen.value = request.length
                ar.arsize.value = request.size
                ar.arburst.value = request.burst
                ar.arlock.value = request.lock
                ar.arcache.value = request.cache
                ar.arprot.value = request.prot
                ar.arqos.value = request.qos
                ar.aruser.value = request.part
        valid = int(self.current["ar"] is not None)
        if valid != self.valid["ar"]:
            ar.arvalid.value = valid
            self.valid["ar"] = valid

        if aw_taken:
            self.current["aw"] = None
            self.aw_picked.popleft()
        if len(self.aw_picked) <= self.w_lead and not (self.gap and rng.random() < self.gap):
            while len(self.aw_picked) <= self.w_lead:
                request = self._select("aw", cycle)
                if request is None:
                    break
                self.aw_picked.append(request)
                self.w_order.append(request)
        if self.current["aw"] is not None and self.aw_wait:
            self.aw_wait -= 1
        elif self.current["aw"] is None and self.aw_picked:
            request = self.aw_picked[0]
            self.current["aw"] = request
            self.aw_wait = request.aw_delay
            aw.awid.value = request.ident
            aw.awaddr.value = request.addr
            aw.awlen.value = request.length
            aw.awsize.value = request.size
            aw.awburst.value = request.burst
            aw.awlock.value = request.lock
            aw.awcache.value = request.cache
            aw.awprot.value = request.prot
            aw.awqos.value = request.qos
            aw.awuser.value = request.part
        valid = int(self.current["aw"] is not None and self.aw_wait == 0)
        if valid != self.valid["aw"]:
            aw.awvalid.value = valid
            self.valid["aw"] = valid

        # Write data in AW order
        if w_taken:
            self.w_current.beats_sent += 1
            if self.w_current.beats_sent == self.w_current.length + 1:
                self.w_order.popleft()
            self.w_current = None
        if self.w_current is None and self.w_order and not (self.gap and rng.random() < self.gap):
            request = self.w_order[0]
            held = request.w_delay and (request.accept_cycle is None or cycle < request.accept_cycle + request.w_delay)
            aw_waiting = request in self.aw_picked and not (request is self.current["aw"] and self.valid["aw"])
            if not held and (not aw_waiting or request.aw_delay or self.w_lead):
                self.w_current = request
                w.wdata.value = request.data
                w.wstrb.value = request.strb
                w.wlast.value = int(request.beats_sent == request.length)
        valid = int(self.w_current is not None)
        if valid != self.valid["w"]:
            w.wvalid.value = valid
            self.valid["w"] = valid

        # Response readies
        ready = int(not (self.r_stall and rng.random() < self.r_stall))
        if ready != self.rready:
            self.read_bus.r.rready.value = ready
            self.rready = ready
        ready = int(not (self.b_stall and rng.random() < self.b_stall))
        if ready != self.bready:
            self.write_bus.b.bready.value = ready
            self.bready = ready


class Controller:
    """Memory controller model on the m_axi ports, driven by the engine once a cycle.

    Settings: latency (min, max) cycles from the address handshake to the response, stall the
    chance that each ready is low in a cycle, response_stall the chance that no response is
    offered, error_rate the chance of a SLVERR or DECERR response, and beat_rate, when set, the
    beats per cycle taken over AR and AW together (0.94 for the mixed-traffic requirement).
    hold(ident) keeps the responses of an ID back until release(ident), and a channel name
    ("ar", "aw" or "w") put in closed keeps that ready low.
    Memory is kept per 64-byte line; a line never written reads as a pattern of its address.
    """

    def __init__(self, env, dut):
        self.env = env
        self.read_bus = AxiReadBus.from_prefix(dut, "m_axi")
        self.write_bus = AxiWriteBus.from_prefix(dut, "m_axi")
        self.latency = (1, 1)
        self.stall = 0.0
        self.response_stall = 0.0
        self.error_rate = 0.0
        self.beat_rate = None
        self.held = set()
        self.closed = set()
        self.lines = {}
        self.reset_state()
        self.idle_bus()

    def reset_state(self):
        self.reads = []
        self.writes = []
        self.aw_waiting = deque()
        self.w_waiting = deque()
        self.r_current = None
        self.b_current = None
        self.tokens = 2.0
        self.prefer_write = False
        self.ready = {"ar": 0, "aw": 0, "w": 0}
        self.valid = {"r": 0, "b": 0}

    def idle_bus(self):
        self.read_bus.ar.arready.value = 0
        self.write_bus.aw.awready.value = 0
        self.write_bus.w.wready.value = 0
        self.read_bus.r.rvalid.value = 0
        self.write_bus.b.bvalid.value = 0

    def hold(self, ident):
        self.held.add(ident)

    def release(self, ident):
        self.held.discard(ident)

    def busy(self):
        return bool(self.reads or self.writes or self.aw_waiting or self.w_waiting or self.r_current
                    or self.b_current)

    def line(self, addr):
        line = addr & ~(DATA_BYTES - 1)
        if line not in self.lines:
            self.lines[line] = random.Random(line).getrandbits(8 * DATA_BYTES)
        return self.lines[line]

    def _resp(self, rng):
        if self.error_rate and rng.random() < self.error_rate:
            return rng.choice((SLVERR, DECERR))
        return OKAY

    # Handshakes seen by the engine
    def on_ar(self, request, cycle, rng):
        due = cycle + rng.randint(*self.latency)
        self.reads.append((due, request))
        if self.beat_rate is not None:
            self.tokens -= 1

    def on_aw(self, request, cycle, rng):
        self.aw_waiting.append(request)
        if self.beat_rate is not None:
            self.tokens -= 1
        self._pair(cycle, rng)

    def on_w(self, data, strb, cycle, rng):
        self.w_waiting.append((data, strb))
        self._pair(cycle, rng)

    def _pair(self, cycle, rng):
        while self.aw_waiting and self.w_waiting:
            request = self.aw_waiting.popleft()
            data, strb = self.w_waiting.popleft()
            old = self.line(request.addr)
            mask = 0
            for byte in range(DATA_BYTES):
                if strb >> byte & 1:
                    mask |= 0xFF << 8 * byte
            self.lines[request.addr & ~(DATA_BYTES - 1)] = (old & ~mask) | (data & mask)
            request.landed += 1
            self.writes.append((cycle + rng.randint(*self.latency), request))

    def _pick(self, entries, cycle):
        seen = set()
        for index, (due, request) in enumerate(entries):
            if request.ident in seen:
                continue
            seen.add(request.ident)
            if due <= cycle and request.ident not in self.held:
                return entries.pop(index)[1]
        return None

    def drive(self, cycle, rng, r_taken, b_taken):
        ar = self.read_bus.ar
        aw = self.write_bus.aw
        r = self.read_bus.r
        b = self.write_bus.b

        # Address and data readies
        ready = {channel: int(channel not in self.closed and not (self.stall and rng.random() < self.stall))
                 for channel in ("ar", "aw", "w")}
        if self.beat_rate is not None:
            self.tokens = min(2.0, self.tokens + self.beat_rate)
            if self.tokens < 1:
                ready["ar"] = ready["aw"] = 0
            elif self.tokens < 2:
                ready["ar" if self.prefer_write else "aw"] = 0
                self.prefer_write = not self.prefer_write
        for channel, port in (("ar", ar.arready), ("aw", aw.awready), ("w", self.write_bus.w.wready)):
            if ready[channel] != self.ready[channel]:
                port.value = ready[channel]
                self.ready[channel] = ready[channel]

        # Read data, one beat per request, in order per ID
        if r_taken:
            self.r_current = None
        if self.r_current is None and not (self.response_stall and rng.random() < self.response_stall):
            request = self._pick(self.reads, cycle)
            if request is not None:
                request.controller_data = self.line(request.addr)
                request.controller_resp = self._resp(rng)
                self.r_current = request
                r.rid.value = request.ident
                r.rdata.value = request.controller_data
                r.rresp.value = request.controller_resp
                r.rlast.value = 1
        valid = int(self.r_current is not None)
        if valid != self.valid["r"]:
            r.rvalid.value = valid
            self.valid["r"] = valid

        # Write responses
        if b_taken:
            self.b_current = None
        if self.b_current is None and not (self.response_stall and rng.random() < self.response_stall):
            request = self._pick(self.writes, cycle)
            if request is not None:
                request.controller_resp = self._resp(rng)
                self.b_current = request
                b.bid.value = request.ident
                b.bresp.value = request.controller_resp
        valid = int(self.b_current is not None)
        if valid != self.valid["b"]:
            b.bvalid.value = valid
            self.valid["b"] = valid


class Skid:
    """A request accepted into a full queue, and the cycle an entry of that queue freed."""

    def __init__(self, request, cycle):
        self.request = request
        self.cycle = cycle
        self.freed = None


class ErrorSlot:
    def __init__(self, request, cycle):
        self.request = request
        self.cycle = cycle
        self.drained = False


class MbrEnv:
    """Regulator testbench. See the module docstring for a walk through a test."""

    def __init__(self, dut, seed=None):
        self.dut = dut
        self.config = Config()
        self.rng = random.Random(self.config.seed if seed is None else seed)
        self.traffic_rng = random.Random(self.rng.getrandbits(32))
        self.cycle = 0
        self.errors = []
        self.measurements = {}
        self.streams = []
        self.watchdog_limit = 3000
        self.model = MbrModel(self.config.parts, self.config.read_depth, self.config.write_depth,
                              self.config.id_w)
        self.clock = dut.clk
        self.reset_signal = dut.rst_n
        self.reset_signal.value = 0
        self.rst_n = 0
        self.reset_left = 0
        self.reset_count = 0
        self.reset_release_cycle = None
        self.in_reset = False
        self.up = Upstream(self, dut)
        self.ctrl = Controller(self, dut)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), self.clock)
        self.h = {name: getattr(dut, name) for name in (
            "s_axi_arready", "s_axi_awready", "s_axi_wready", "s_axi_rvalid", "s_axi_bvalid",
            "m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "m_axi_rready", "m_axi_bready",
            "rd_credit", "wr_credit", "rd_grant", "wr_grant", "rd_eligible", "wr_eligible",
            "apb_psel", "apb_penable", "apb_pready", "irq")}
        # Scratch model for the PSLVERR of a write, which depends on the address only
        self.probe = MbrModel(self.config.parts, self.config.read_depth, self.config.write_depth, self.config.id_w)
        self.strict_ready = True
        self.before_release = None
        # Called in every cycle with the reset cycles still to come, -1 out of reset, to drive
        # signals at an exact cycle around a reset
        self.reset_hook = None
        # Called as reset is applied, after the peers are idled, to drive them in the first
        # reset cycle
        self.reset_entry_hook = None
        self.open = set()
        self.stats = defaultdict(int)
        self.apb_log = []
        self._clear_tracking()

    # Tracking state, cleared by reset
    def _clear_tracking(self):
        parts = self.config.parts
        self.queues = {channel: [deque() for _ in range(parts)] for channel in CHANNELS}
        self.held_by_id = {channel: defaultdict(deque) for channel in CHANNELS}
        self.w_waiting = deque()
        self.w_early = None
        self.w_hold_cycle = None
        self.issue_order = {"ar": deque(), "aw": deque(), "w": deque()}
        self.head_seen = {"ar": None, "aw": None, "w": None}
        self.outstanding = {channel: [0] * 16 for channel in CHANNELS}
        self.responses = {channel: defaultdict(deque) for channel in CHANNELS}
        self.slots = {"ar": None, "aw": None}
        self.skid = {"ar": None, "aw": None}
        self.response_wait = {"r": None, "b": None}
        self.error_read = None
        self.apb_expected = None
        self.budget_writes = []
        self.grant_history = defaultdict(deque)
        self.accepted = []
        self.issue_log = {"ar": [], "aw": []}
        self.progress_cycle = self.cycle

    def fail(self, message):
        text = f"cycle {self.cycle}: {message}"
        self.errors.append(text)
        self.dut._log.error(text)
        export_coverage(self.config.results_dir)
        raise CheckError(text)

    # Start-up and reset
    async def start(self, reset_cycles=8):
        """Start the clock and the engine and apply the first reset."""
        cocotb.start_soon(Clock(self.clock, PERIOD_NS, unit="ns").start(start_high=False))
        self.engine = cocotb.start_soon(self._engine())
        await self.reset(reset_cycles)

    async def reset(self, cycles=8, before_release=None):
        """Hold reset for the given cycles, with the AXI peers, from the next cycle on.

        before_release is called in the last reset cycle, so that what it queues (requests,
        APB accesses) is presented in the first cycle after reset. Returns after the release.
        """
        self.reset_left = cycles
        self.before_release = before_release
        count = self.reset_count
        while self.reset_count == count:
            await RisingEdge(self.clock)

    def set_credit_mode(self, enabled):
        """Credit-respecting master on or off. Off, a request can park, so the check that
        ARREADY and AWREADY stay high is dropped until the next reset."""
        self.up.credit_mode = enabled
        if not enabled:
            self.strict_ready = False

    # Traffic
    def random_addr(self):
        return self.traffic_rng.getrandbits(42) << 6

    def read(self, part, ident=None, addr=None, length=0, **fields):
        """Queue a read of a partition; fields override size, burst, lock, cache, prot, qos."""
        ident = self.traffic_rng.getrandbits(self.config.id_w) if ident is None else ident
        addr = self.random_addr() if addr is None else addr
        request = Request("read", part, ident, addr, length, **fields)
        self.up.add(request)
        return request

    def write(self, part, ident=None, addr=None, length=0, data=None, strb=FULL_STRB, aw_delay=0, w_delay=0,
              **fields):
        """Queue a write; length N sends N + 1 W beats, aw_delay and w_delay move W against AW."""
        ident = self.traffic_rng.getrandbits(self.config.id_w) if ident is None else ident
        addr = self.random_addr() if addr is None else addr
        data = self.traffic_rng.getrandbits(8 * DATA_BYTES) if data is None else data
        request = Request("write", part, ident, addr, length, data=data, strb=strb, aw_delay=aw_delay,
                          w_delay=w_delay, **fields)
        self.up.add(request)
        return request

    def stream(self, part, channel, count=None, ids=None, own_ids=False, burst_chance=0.0, max_length=3, backlog=2,
               random_fields=False, partial_chance=0.0):
        """Keep a partition fed on one channel ("ar" or "aw") with `backlog` waiting requests.

        ids is a list to draw IDs from (default any ID). With own_ids the low four ID bits are
        the partition, so that no same-ID link ties it to another partition, as a bandwidth
        guarantee needs. burst_chance is the share of bursts of up to max_length + 1 beats.
        Stop it with the returned Stream's stop().
        """
        rng = self.traffic_rng

        def make(_):
            if ids:
                ident = rng.choice(ids)
            elif own_ids:
                ident = rng.getrandbits(self.config.id_w - 4) << 4 | part
            else:
                ident = rng.getrandbits(self.config.id_w)
            length = rng.randint(1, max_length) if burst_chance and rng.random() < burst_chance else 0
            fields = {}
            if random_fields:
                fields = dict(size=rng.randint(0, 6), burst=rng.randint(0, 2), lock=rng.randint(0, 1),
                              cache=rng.getrandbits(4), prot=rng.getrandbits(3), qos=rng.getrandbits(4))
            if channel == "ar":
                return self.read(part, ident=ident, length=length, **fields)
            strb = FULL_STRB
            if partial_chance and rng.random() < partial_chance:
                strb = rng.getrandbits(DATA_BYTES)
            delay = rng.randint(1, 3) if random_fields and rng.random() < 0.1 else 0
            return self.write(part, ident=ident, length=length, strb=strb, aw_delay=delay, **fields)

        flow = Stream(self, part, channel, count, make, backlog)
        self.streams.append(flow)
        return flow

    # Registers
    async def reg_read(self, addr):
        """APB read; the engine checks the data and PSLVERR against the model."""
        error = bool(self.model.read(addr)[1])
        value = await self.apb.read(addr, error_expected=error)
        return int.from_bytes(value, "little") if isinstance(value, bytes) else int(value)

    async def reg_write(self, addr, value, strb=0xF):
        """APB write; the model takes it when the engine sees the access phase complete."""
        error = bool(self.probe.write(addr, 0, 0))
        await self.apb.write(addr, value, strb=strb, error_expected=error)

    async def configure(self, part, min_rate=None, max_rate=None, burst=None, hard_limit=None):
        """Write a partition's budget registers; rates in beats per cycle."""
        if min_rate is not None:
            await self.reg_write(part_reg(part, MIN_RATE), rate_code(min_rate))
        if max_rate is not None:
            await self.reg_write(part_reg(part, MAX_RATE), rate_code(max_rate))
        if burst is not None:
            await self.reg_write(part_reg(part, BURST), burst)
        if hard_limit is not None:
            await self.reg_write(part_reg(part, LIMIT), int(hard_limit))

    async def set_port_rate(self, rate):
        await self.reg_write(REG_PORT_RATE, rate_code(rate))

    async def set_enable(self, enable):
        await self.reg_write(REG_CTRL, int(enable))

    # Waiting helpers
    async def cycles(self, count):
        await ClockCycles(self.clock, count)

    async def wait_request(self, request, limit=5000):
        for _ in range(limit):
            if request.done.is_set():
                return request
            await RisingEdge(self.clock)
        self.fail(f"{request.describe()} not answered within {limit} cycles")

    def outstanding_requests(self):
        return sorted(self.open, key=lambda r: r.sequence)

    async def drain(self, limit=20000):
        """Wait until every queued and accepted request has been answered."""
        start = self.cycle
        while self.streams or self.up.pending_count() or self.up.current["ar"] or self.up.current["aw"] \
                or self.open:
            if self.cycle - start > limit:
                left = "; ".join(r.describe() for r in self.outstanding_requests()[:4])
                self.fail(f"traffic did not drain within {limit} cycles: {left}")
            await ClockCycles(self.clock, 8)

    # Results
    def record(self, name, value, target=None, passed=None):
        """Add a measurement to measurements.json in the run folder."""
        self.measurements[name] = {"value": value, "target": target, "passed": passed}
        path = self.config.results_dir / "measurements.json"
        existing = json.loads(path.read_text()) if path.exists() else {}
        existing[name] = self.measurements[name]
        path.parent.mkdir(parents=True, exist_ok=True)
        path.write_text(json.dumps(existing, indent=1))

    def issued(self, start, end, part=None, channels=CHANNELS):
        """Downstream handshakes in cycles [start, end), of one partition or all."""
        return [cycle for channel in channels for cycle, request in self.issue_log[channel]
                if start <= cycle < end and (part is None or request.part == part)]

    def check_target(self, name, value, target, met):
        """Record a measurement against its requirement; a miss fails the test at finish()."""
        self.record(name, value, target, bool(met))
        if not met:
            self.errors.append(f"{name} is {value}, requirement {target}")
            self.dut._log.error("%s is %s, requirement %s", name, value, target)

    def finish(self):
        """Final checks: nothing lost, every write landed once; raises on any failure."""
        export_coverage(self.config.results_dir)
        self.dut._log.info("checked: %s", ", ".join(f"{key} {value}" for key, value in sorted(self.stats.items())))
        for request in self.accepted:
            if request.dropped:
                continue
            if not request.done.is_set():
                self.errors.append(f"end: {request.describe()} never answered")
            elif request.kind == "write" and not request.is_burst and request.landed != 1:
                self.errors.append(f"end: {request.describe()} landed {request.landed} times")
        if self.errors:
            raise CheckError("; ".join(self.errors[:5]))

    # Per-cycle engine
    async def _engine(self):
        edge = RisingEdge(self.clock)
        h = self.h
        up = self.up
        ctrl = self.ctrl
        rng = self.rng
        prev_grant = {"ar": 0, "aw": 0}
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle

            if self.rst_n == 0:
                self._reset_cycle(cycle)
                prev_grant = {"ar": 0, "aw": 0}
                continue

            # Port sample
            s_arready = value_of(h["s_axi_arready"])
            s_awready = value_of(h["s_axi_awready"])
            s_wready = value_of(h["s_axi_wready"])
            s_rvalid = value_of(h["s_axi_rvalid"])
            s_bvalid = value_of(h["s_axi_bvalid"])
            m_arvalid = value_of(h["m_axi_arvalid"])
            m_awvalid = value_of(h["m_axi_awvalid"])
            m_wvalid = value_of(h["m_axi_wvalid"])
            m_rready = value_of(h["m_axi_rready"])
            m_bready = value_of(h["m_axi_bready"])
            grant = {"ar": value_of(h["rd_grant"]), "aw": value_of(h["wr_grant"])}
            eligible = {"ar": value_of(h["rd_eligible"]), "aw": value_of(h["wr_eligible"])}
            credit = {"ar": value_of(h["rd_credit"]), "aw": value_of(h["wr_credit"])}
            ar_taken = up.valid["ar"] and s_arready
            aw_taken = up.valid["aw"] and s_awready
            w_taken = up.valid["w"] and s_wready
            r_up = s_rvalid and up.rready
            b_up = s_bvalid and up.bready
            m_ar = m_arvalid and ctrl.ready["ar"]
            m_aw = m_awvalid and ctrl.ready["aw"]
            m_w = m_wvalid and ctrl.ready["w"]
            m_r = ctrl.valid["r"] and m_rready
            m_b = ctrl.valid["b"] and m_bready
            if ar_taken or aw_taken or w_taken or r_up or b_up or m_ar or m_aw or m_w or m_r or m_b:
                self.progress_cycle = cycle

            if self.strict_ready and up.credit_mode and self.reset_release_cycle is not None:
                if not s_arready or not s_awready:
                    self.fail("ARREADY or AWREADY low although the master respects its credits")

            self._check_ready("ar", s_arready, cycle)
            self._check_ready("aw", s_awready, cycle)
            expected_wready = self._expected_wready(cycle)
            if s_wready != expected_wready:
                self.fail(f"WREADY {s_wready}, expected {expected_wready} ({self._describe_w()})")
            self._check_response_hold("r", s_rvalid, up.rready, up.read_bus.r.rid, cycle)
            self._check_response_hold("b", s_bvalid, up.bready, up.write_bus.b.bid, cycle)

            # Upstream requests. The write entering its queue is found before this cycle's AW
            # is booked, from the queue as it was at the start of the cycle.
            entering, late = self._write_entering(aw_taken, grant["aw"])
            if ar_taken:
                self._accept(up.current["ar"], cycle)
            if aw_taken:
                self._accept(up.current["aw"], cycle)
            self._w_cycle(cycle, w_taken, entering, late)

            # Credits follow the grants of the previous cycle
            for channel in CHANNELS:
                if credit[channel] != prev_grant[channel]:
                    self.fail(f"{channel} credits {credit[channel]:#06x} after grants {prev_grant[channel]:#06x}")
                if credit[channel]:
                    up.on_credit(channel, credit[channel], cycle)
            prev_grant = grant

            # Registers and interrupt as held at the start of the cycle
            apb_write = self._apb_cycle(cycle)
            if value_of(h["irq"]) != self.model.irq:
                self.fail(f"o_irq is {value_of(h['irq'])}, expected {self.model.irq}")

            # Arbiter and budgets, then the register write of this cycle
            self._arbiter_cycle(cycle, eligible, grant)
            if apb_write is not None:
                self._apb_write(cycle, *apb_write)

            # Downstream
            self._downstream_address("ar", m_arvalid, m_ar, cycle)
            self._downstream_address("aw", m_awvalid, m_aw, cycle)
            self._downstream_w(m_wvalid, m_w, cycle)
            if m_r:
                self._controller_response("ar", ctrl.r_current, cycle)
            if m_b:
                self._controller_response("aw", ctrl.b_current, cycle)

            # Upstream responses
            if r_up:
                self._upstream_r(cycle)
            if b_up:
                self._upstream_b(cycle)

            if self.accepted and cycle - self.progress_cycle > self.watchdog_limit and not ctrl.held:
                left = "; ".join(r.describe() for r in self.outstanding_requests()[:4])
                if left:
                    self.fail(f"no handshake for {self.watchdog_limit} cycles, outstanding: {left}")

            # Next cycle
            if self.reset_hook is not None:
                self.reset_hook(-1)
            if self.reset_left:
                self._enter_reset()
                continue
            for flow in list(self.streams):
                flow.feed()
            up.drive(cycle, rng, ar_taken, aw_taken, w_taken)
            ctrl.drive(cycle, rng, m_r, m_b)

    def _enter_reset(self):
        self.rst_n = 0
        self.reset_signal.value = 0
        self.up.idle_bus()
        self.ctrl.idle_bus()
        if self.reset_entry_hook is not None:
            self.reset_entry_hook()

    def _reset_cycle(self, cycle):
        h = self.h
        low = ("s_axi_arready", "s_axi_awready", "s_axi_wready", "s_axi_rvalid", "s_axi_bvalid",
               "m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "apb_pready")
        high = [name for name in low if str(h[name].value) != "0"]
        if high:
            self.fail(f"not low in reset: {', '.join(high)}")

        # First cycle of a reset: the peers drop what they held
        if self.reset_release_cycle is not None or self.reset_count == 0 and not self.in_reset:
            for request in self.open:
                request.dropped = True
                request.done.set()
            self.open = set()
            self.up.drop_all()
            self.ctrl.reset_state()
            self.ctrl.idle_bus()
            self.up.idle_bus()
            self.streams.clear()
            self._clear_tracking()
            self.accepted = []
            self.reset_release_cycle = None
            self.strict_ready = True
        self.in_reset = True
        self.model.reset()
        self._apb_cycle(cycle, in_reset=True)

        self.reset_left = max(0, self.reset_left - 1)
        if self.reset_hook is not None:
            self.reset_hook(self.reset_left)
        if self.reset_left == 0:
            if self.before_release is not None:
                self.before_release()
                self.before_release = None
            self.rst_n = 1
            self.in_reset = False
            self.reset_signal.value = 1
            self.reset_count += 1
            self.reset_release_cycle = cycle + 1
            for flow in list(self.streams):
                flow.feed()
            self.up.drive(cycle, self.rng, False, False, False)
            self.ctrl.drive(cycle, self.rng, False, False)

    # Upstream handshakes
    def _accept(self, request, cycle):
        request.accept_cycle = cycle
        self.accepted.append(request)
        self.open.add(request)
        self.queues[request.channel][request.part].append(request)
        self.held_by_id[request.channel][request.ident].append(request)
        self.responses[request.channel][request.ident].append(request)
        if len(self.queues[request.channel][request.part]) <= self.config.depth(request.channel):
            request.queue_cycle = cycle
        if len(self.queues[request.channel][request.part]) > self.config.depth(request.channel):
            self.skid[request.channel] = Skid(request, cycle)
        if self.up.credit_mode and len(self.queues[request.channel][request.part]) > self.config.depth(request.channel):
            self.fail(f"{request.describe()} accepted above the queue depth in credit mode")

    def _check_ready(self, channel, ready, cycle):
        """ARREADY and AWREADY are low exactly while a request waits in the skid register.

        A request parks when its queue is full; it enters in the cycle an entry of that queue
        frees, and the ready is high from the next cycle. Where the handshake and the free fall
        in one cycle the text allows either, so one low cycle is accepted then.
        """
        skid = self.skid[channel]
        if ready:
            if skid is not None and skid.freed is None:
                self.fail(f"{channel.upper()}READY high while {skid.request.describe()} is parked")
            if skid is not None:
                self.stats[f"{channel} parked"] += 1
            self.skid[channel] = None
            return
        if cycle == self.reset_release_cycle:
            self.fail(f"{channel.upper()}READY low in the first cycle after reset")
        if skid is None:
            self.fail(f"{channel.upper()}READY low with no request parked")
        if skid.freed is not None and not (skid.freed == skid.cycle and cycle == skid.cycle + 1):
            self.fail(f"{channel.upper()}READY still low although an entry freed in cycle {skid.freed} "
                      f"for {skid.request.describe()}")

    def _check_response_hold(self, channel, valid, ready, ident_handle, cycle):
        waiting = self.response_wait[channel]
        if waiting is not None:
            if not valid or value_of(ident_handle) != waiting:
                self.fail(f"upstream {channel.upper()} of ID {waiting:#x} withdrawn before its handshake")
        self.response_wait[channel] = value_of(ident_handle) if valid and not ready else None

    # Write data
    def _expected_wready(self, cycle):
        if self.w_hold_cycle == cycle:
            return 0
        return int(bool(self.w_waiting) or self.w_early is None)

    def _describe_w(self):
        waiting = self.w_waiting[0].describe() if self.w_waiting else "no write waiting"
        early = "early beat held" if self.w_early is not None else "early register empty"
        return f"{waiting}, {early}"

    def _write_entering(self, aw_taken, aw_grant):
        """The write written into its queue in this cycle, and whether it enters a full queue
        in the issue cycle of that queue's head (its beat then reaches the RAM a cycle late).

        A handshake into a full queue whose head issues in the same cycle may enter directly
        or park for a cycle; the W port sees the same either way, so it is booked as direct.
        """
        if aw_taken:
            request = self.up.current["aw"]
            if len(self.queues["aw"][request.part]) < self.config.write_depth:
                return request, False
            if aw_grant >> request.part & 1:
                return request, True
            return None, False
        skid = self.skid["aw"]
        if skid is not None and skid.freed is None and aw_grant >> skid.request.part & 1:
            return skid.request, True
        return None, False

    def _w_cycle(self, cycle, w_taken, entering, late):
        """Book this cycle's W beat and the write entering its queue.

        A beat goes to the oldest write in its queue still waiting for beats, else to the write
        entering its queue in this cycle, else it is held as the early beat of the next write to
        enter. A write entering takes the early beat as its first.
        """
        beat = None
        if w_taken:
            sent_for = self.up.w_current
            if self.w_waiting:
                owner = self.w_waiting[0]
                if owner is not sent_for:
                    self.fail(f"W beat of {sent_for.describe()} taken for {owner.describe()}")
                self._give_beat(owner, cycle, cycle, False)
            elif entering is not None:
                beat = (sent_for, cycle)
            else:
                self.w_early = (sent_for, cycle)
                self.stats["early W beats"] += 1
        if entering is None:
            return
        if entering.queue_cycle is None:
            entering.queue_cycle = cycle
        if self.w_early is not None:
            beat = self.w_early
            self.w_early = None
        if beat is None:
            self.w_waiting.append(entering)
            return
        sent_for, beat_cycle = beat
        if sent_for is not entering:
            self.fail(f"W beat of {sent_for.describe()} taken for {entering.describe()}")
        self.w_waiting.append(entering)
        late = late and not entering.is_burst
        if late:
            self.w_hold_cycle = cycle + 1
            self.stats["W beats written late"] += 1
        self._give_beat(entering, beat_cycle, cycle, late)

    def _give_beat(self, request, beat_cycle, cycle, late):
        request.beats_taken += 1
        if request.beats_taken == request.length + 1:
            request.beats_done_cycle = beat_cycle
            request.w_ready_cycle = cycle + (2 if late else 1)
            self.w_waiting.remove(request)

    # Registers
    def _apb_cycle(self, cycle, in_reset=False):
        h = self.h
        psel = value_of(h["apb_psel"])
        if not psel or in_reset:
            # A setup phase in a reset cycle is not a transfer: the APB master is reset too
            self.apb_expected = None
            return None
        bus = self.apb.bus
        penable = value_of(h["apb_penable"])
        addr = value_of(bus.paddr)
        if not penable:
            self.apb_expected = (addr, self.model.read(addr), self.model.read_slack(addr))
            return None
        if in_reset or not value_of(h["apb_pready"]):
            return None
        write = value_of(bus.pwrite)
        slverr = value_of(bus.pslverr)
        self.apb_log.append((cycle, addr, write))
        if write:
            return addr, value_of(bus.pwdata), value_of(bus.pstrb), slverr
        if self.apb_expected is None or self.apb_expected[0] != addr:
            self.fail(f"APB access phase at {addr:#05x} without its setup phase")
        value, expected_err = self.apb_expected[1]
        slack = self.apb_expected[2]
        self.apb_expected = None
        prdata = value_of(bus.prdata)
        if slverr != expected_err:
            self.fail(f"APB read {addr:#05x}: PSLVERR {slverr}, expected {expected_err}")
        if not self.model.accepts(addr, prdata, value, slack):
            if slack:
                self.fail(f"APB read {addr:#05x}: {prdata:#010x}, model {value:#010x} to {value + slack:#010x}")
            self.fail(f"APB read {addr:#05x}: {prdata:#010x}, model {value:#010x}")
        self.model.settle(addr, prdata, value, slack)
        self.stats["register reads"] += 1
        return None

    def _apb_write(self, cycle, addr, data, strb, slverr):
        expected = self.model.write(addr, data, strb)
        if slverr != expected:
            self.fail(f"APB write {addr:#05x}: PSLVERR {slverr}, expected {expected}")
        if addr & 0xFFC >= 0x100:
            part = ((addr & 0xFFC) - 0x100) // 0x40
            field = BUDGET_FIELDS.get(addr & 0x3C)
            if field is not None and part < self.config.parts:
                self.budget_writes.append((cycle, part, field))

    # Arbiter
    def _arbiter_cycle(self, cycle, eligible, grant):
        model = self.model
        for channel in CHANNELS:
            self._check_eligible(channel, eligible[channel], cycle)
        stalled = {channel: self._stalled_heads(channel, cycle) for channel in CHANNELS}
        entered = []
        granted = {}
        for channel in CHANNELS:
            vector = grant[channel]
            if not vector:
                continue
            part = vector.bit_length() - 1
            if vector & (vector - 1):
                self.fail(f"{channel} grant {vector:#06x} is not one-hot")
            queue = self.queues[channel][part]
            if not queue:
                self.fail(f"{channel} grant to partition {part} with an empty queue")
            request = queue.popleft()
            held = self.held_by_id[channel][request.ident]
            if held[0] is not request:
                self.fail(f"{request.describe()} granted ahead of {held[0].describe()} of the same ID")
            held.popleft()
            request.grant_cycle = cycle
            self.stats[f"{channel} grants"] += 1
            skid = self.skid[channel]
            if skid is not None and skid.request.part == part and skid.freed is None:
                skid.freed = cycle
                skid.request.parked_until = cycle + 2
                if skid.request.queue_cycle is None:
                    skid.request.queue_cycle = cycle
            cls = model.class_of(part)
            request.grant_class = cls
            if cls != CLASS_NONE:
                cover_issue(channel, cls)
            self.grant_history[part].append(cycle)
            granted[channel] = request
            if request.is_burst:
                entered.append((request.kind == "write", request.addr, request.ident))
                self.slots[channel] = ErrorSlot(request, cycle)
            else:
                self.issue_order[channel].append(request)
                self.outstanding[channel][request.hash] += 1
                if channel == "aw":
                    self.issue_order["w"].append(request)

        # Coverage of holds before the model moves on
        for channel in CHANNELS:
            vector = eligible[channel]
            part = 0
            while vector:
                if vector & 1:
                    cls = model.class_of(part)
                    if cls == CLASS_NONE:
                        cover_hard_limit_hold(channel)
                    elif cls != 0 and model.enable and model.portb < 0:
                        cover_port_hold(channel)
                vector >>= 1
                part += 1
        for write_cycle, part, field in self.budget_writes:
            if any(abs(write_cycle - c) <= 1 for c in self.grant_history[part]):
                cover_budget_write(field)
        self.budget_writes = [entry for entry in self.budget_writes if cycle - entry[0] < 2]
        for part in list(self.grant_history):
            history = self.grant_history[part]
            while history and cycle - history[0] > 2:
                history.popleft()

        problems = model.step(eligible["ar"], eligible["aw"], grant["ar"], grant["aw"], entered,
                              stalled["ar"], stalled["aw"])
        if problems:
            self.fail("; ".join(problems))
        for channel in CHANNELS:
            flags = [request.grant_class == CLASS_0 for request in self.issue_order[channel]]
            if list(model.output[channel]) != flags:
                self.fail(f"model output queue {list(model.output[channel])} differs from the "
                          f"{channel.upper()} output queue {flags}")
            if model.cross_held[channel]:
                cover_cross_channel_hold(channel)
                self.stats[f"{channel} cross-channel holds"] += 1
                if model.queue_hold[channel]:
                    self.stats[f"{channel} cross-channel holds by a queued class 0"] += 1
            if model.cross_open[channel]:
                self.stats[f"{channel} cross-channel holds left open"] += 1

    def _check_eligible(self, channel, vector, cycle):
        # The slot surely holds its burst in the cycle after the pick and until the burst's
        # hash has drained downstream. Later it may have freed before the error response shows
        # upstream, and the hash may issue again.
        slot = self.slots[channel]
        eligible_vector = vector
        busy = False
        if slot is not None and not slot.drained:
            if cycle == slot.cycle + 1 or self.outstanding[channel][slot.request.hash] > 0:
                busy = True
            else:
                slot.drained = True
        part = 0
        while vector:
            if vector & 1:
                queue = self.queues[channel][part]
                if not queue:
                    self.fail(f"{channel} partition {part} eligible with an empty queue")
                head = queue[0]
                if head.kind == "read" and head.accept_cycle >= cycle:
                    self.fail(f"{head.describe()} eligible in its acceptance cycle")
                if head.kind == "write" and (head.w_ready_cycle is None or head.w_ready_cycle > cycle):
                    self.fail(f"{head.describe()} eligible before its W beats allow it")
                older = self.held_by_id[channel][head.ident]
                if older and older[0] is not head:
                    self.fail(f"{head.describe()} eligible behind held {older[0].describe()} of the same ID")
                if self.outstanding[channel][head.hash] >= PENDING_MAX:
                    self.fail(f"{head.describe()} eligible with {PENDING_MAX} of its hash outstanding")
                if busy and head.is_burst:
                    self.fail(f"burst {head.describe()} eligible while the error slot holds "
                              f"{slot.request.describe()}")
                if busy and head.hash == slot.request.hash:
                    self.fail(f"{head.describe()} eligible while the error slot holds "
                              f"{slot.request.describe()} of its hash, "
                              f"{self.outstanding[channel][head.hash]} outstanding")
            vector >>= 1
            part += 1
        if eligible_vector and len(self.issue_order[channel]) >= 2:
            self.fail(f"{channel} heads {eligible_vector:#06x} eligible with the {channel.upper()} output queue full")
        self._check_missed_heads(channel, eligible_vector, cycle)
        if slot is not None:
            for part in range(self.config.parts):
                queue = self.queues[channel][part]
                if queue and queue[0].is_burst:
                    cover_second_burst(channel)
                    break

    def _stalled_heads(self, channel, cycle):
        """Heads that meet every eligibility condition but room downstream while the channel has
        no room, as vectors (sure, maybe) for the cross-channel hold.

        The AR or AW output queue is full when two granted requests have not yet been taken by
        the controller, which the testbench sees exactly. A full W queue with room in the AW
        queue counts only as a possible stall, because the rule names the output queue alone.
        A head counts as surely meeting the other conditions under the same terms as in
        _check_missed_heads, except that an error slot in use only leaves a burst head or a head
        of the slot's hash open, and as possibly meeting them unless _check_eligible would
        refuse it.
        """
        full = len(self.issue_order[channel]) >= 2
        w_full = channel == "aw" and len(self.issue_order["w"]) >= 3
        if not full and not w_full:
            return 0, 0
        slot = self.slots[channel]
        busy = slot is not None and not slot.drained
        skid = self.skid[channel]
        sure = maybe = 0
        for part in range(self.config.parts):
            queue = self.queues[channel][part]
            if not queue:
                continue
            head = queue[0]
            if head.accept_cycle >= cycle:
                continue
            if head.kind == "write" and (head.w_ready_cycle is None or head.w_ready_cycle > cycle):
                continue
            if self.held_by_id[channel][head.ident][0] is not head:
                continue
            if self.outstanding[channel][head.hash] >= PENDING_MAX:
                continue
            if busy and (head.is_burst or head.hash == slot.request.hash):
                continue
            maybe |= 1 << part
            if slot is not None and (head.is_burst or head.hash == slot.request.hash):
                continue
            if skid is not None and skid.request is head and (skid.freed is None or cycle < skid.freed + 2):
                continue
            if head.parked_until is not None and cycle < head.parked_until:
                continue
            sure |= 1 << part
        return (sure if full else 0), maybe

    def _check_missed_heads(self, channel, vector, cycle):
        """A head that is surely eligible must be marked eligible.

        Surely eligible: in its queue since before this cycle (two cycles after the free for a
        request that parked), its W beats all taken before this cycle, no older held request of
        its ID, its hash below the outstanding maximum, no error slot in use on the channel,
        and room downstream (AR or AW output queue below two entries, W queue below three beats).
        """
        if self.slots[channel] is not None:
            return
        if len(self.issue_order[channel]) >= 2:
            return
        if channel == "aw" and len(self.issue_order["w"]) >= 3:
            return
        skid = self.skid[channel]
        for part in range(self.config.parts):
            if vector >> part & 1:
                continue
            queue = self.queues[channel][part]
            if not queue:
                continue
            head = queue[0]
            if head.accept_cycle >= cycle:
                continue
            if head.kind == "write" and (head.w_ready_cycle is None or head.w_ready_cycle > cycle):
                continue
            if skid is not None and skid.request is head and (skid.freed is None or cycle < skid.freed + 2):
                continue
            if head.parked_until is not None and cycle < head.parked_until:
                continue
            if self.held_by_id[channel][head.ident][0] is not head:
                continue
            if self.outstanding[channel][head.hash] >= PENDING_MAX:
                continue
            self.fail(f"{head.describe()} not eligible although nothing holds it back "
                      f"({len(self.issue_order[channel])} in the {channel.upper()} output queue)")

    # Downstream
    def _downstream_address(self, channel, valid, taken, cycle):
        order = self.issue_order[channel]
        head = self.head_seen[channel]
        if valid and head is None:
            if not order:
                self.fail(f"m_axi_{channel}valid with no granted request")
            head = order[0]
            self.head_seen[channel] = head
            head.issue_cycle = cycle
            if cycle <= head.grant_cycle:
                self.fail(f"{head.describe()} at the downstream port in its grant cycle")
        elif not valid and head is not None:
            self.fail(f"m_axi_{channel}valid dropped before the handshake of {head.describe()}")
        if not taken:
            return
        bus = self.ctrl.read_bus.ar if channel == "ar" else self.ctrl.write_bus.aw
        prefix = channel
        seen = tuple(value_of(getattr(bus, prefix + name)) for name in
                     ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos", "user"))
        if seen != head.fields():
            self.fail(f"downstream {channel.upper()} {seen} differs from {head.describe()} {head.fields()}")
        order.popleft()
        self.model.taken(channel)
        self.head_seen[channel] = None
        self.stats[f"downstream {channel}"] += 1
        head.downstream_cycle = cycle
        self.issue_log[channel].append((cycle, head))
        if channel == "ar":
            self.ctrl.on_ar(head, cycle, self.rng)
        else:
            self.ctrl.on_aw(head, cycle, self.rng)

    def _downstream_w(self, valid, taken, cycle):
        if not valid:
            if self.head_seen["w"] is not None:
                self.fail("m_axi_wvalid dropped before its handshake")
            return
        order = self.issue_order["w"]
        if not order:
            self.fail("m_axi_wvalid with no granted write")
        head = order[0]
        if self.head_seen["w"] is None:
            self.head_seen["w"] = head
            if cycle < head.grant_cycle + 2:
                self.fail(f"W beat of {head.describe()} at the downstream port too early")
        if not taken:
            return
        w = self.ctrl.write_bus.w
        data = value_of(w.wdata)
        strb = value_of(w.wstrb)
        last = value_of(w.wlast)
        if strb != head.strb or last != 1:
            self.fail(f"downstream W of {head.describe()}: strobes {strb:#x} last {last}, expected {head.strb:#x} 1")
        if data & self._byte_mask(strb) != head.data & self._byte_mask(strb):
            self.fail(f"downstream W data of {head.describe()} differs")
        order.popleft()
        self.head_seen["w"] = None
        self.stats["downstream w"] += 1
        self.ctrl.on_w(data, strb, cycle, self.rng)

    @staticmethod
    def _byte_mask(strb):
        mask = 0
        for byte in range(DATA_BYTES):
            if strb >> byte & 1:
                mask |= 0xFF << 8 * byte
        return mask

    def _controller_response(self, channel, request, cycle):
        self.outstanding[channel][request.hash] -= 1
        request.controller_done_cycle = cycle

    # Upstream responses
    def _upstream_r(self, cycle):
        r = self.up.read_bus.r
        ident = value_of(r.rid)
        resp = value_of(r.rresp)
        last = value_of(r.rlast)
        queue = self.responses["ar"][ident]
        if self.error_read is not None and self.error_read.ident != ident:
            self.fail(f"R beat of ID {ident:#x} inside the error response of {self.error_read.describe()}")
        if not queue:
            self.fail(f"R beat with ID {ident:#x} and no read of that ID waiting")
        request = queue[0]
        data = value_of(r.rdata)
        if request.is_burst:
            if request.grant_cycle is None:
                self.fail(f"error response of {request.describe()} before its grant")
            if request.responses == 0:
                self._check_error_order("ar", request)
            request.responses += 1
            final = request.responses == request.length + 1
            if resp != SLVERR or data != 0 or last != int(final):
                self.fail(f"error beat {request.responses} of {request.describe()}: resp {resp} last {last}"
                          f" data {'zero' if data == 0 else 'not zero'}")
            self.error_read = None if final else request
            if not final:
                return
            if self.slots["ar"] is not None and self.slots["ar"].request is request:
                self.slots["ar"] = None
        else:
            if request.controller_resp is None:
                self.fail(f"R beat for {request.describe()} before the controller answered it")
            if data != request.controller_data or resp != request.controller_resp or last != 1:
                self.fail(f"R beat of {request.describe()}: resp {resp} last {last}, data "
                          f"{'matches' if data == request.controller_data else 'differs'}, "
                          f"expected resp {request.controller_resp}")
        queue.popleft()
        request.response_cycle = cycle
        request.done.set()
        self.open.discard(request)
        self.stats["responses"] += 1

    def _upstream_b(self, cycle):
        b = self.up.write_bus.b
        ident = value_of(b.bid)
        resp = value_of(b.bresp)
        queue = self.responses["aw"][ident]
        if not queue:
            self.fail(f"B with ID {ident:#x} and no write of that ID waiting")
        request = queue[0]
        if request.is_burst:
            if request.grant_cycle is None:
                self.fail(f"error response of {request.describe()} before its grant")
            self._check_error_order("aw", request)
            if resp != SLVERR:
                self.fail(f"B of {request.describe()}: resp {resp}, expected SLVERR")
            if self.slots["aw"] is not None and self.slots["aw"].request is request:
                self.slots["aw"] = None
        else:
            if request.controller_resp is None or request.landed != 1:
                self.fail(f"B for {request.describe()} before the controller answered it")
            if resp != request.controller_resp:
                self.fail(f"B of {request.describe()}: resp {resp}, expected {request.controller_resp}")
        queue.popleft()
        request.response_cycle = cycle
        request.done.set()
        self.open.discard(request)
        self.stats["responses"] += 1

    def _check_error_order(self, channel, burst):
        for queue in self.responses[channel].values():
            for request in queue:
                if (request.hash == burst.hash and not request.is_burst and request.grant_cycle is not None
                        and request.grant_cycle < burst.grant_cycle):
                    self.fail(f"error response of {burst.describe()} ahead of {request.describe()} of its hash")
