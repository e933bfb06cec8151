# Top-level environment for the slice: drivers, downstream memory, scoreboard and watchdog

import json
import logging
import os
import random
import sys
from collections import defaultdict, deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import (
    AxiARSink,
    AxiARSource,
    AxiARTransaction,
    AxiAWSink,
    AxiAWSource,
    AxiAWTransaction,
    AxiBSink,
    AxiBSource,
    AxiBTransaction,
    AxiRSink,
    AxiRSource,
    AxiRTransaction,
    AxiWSink,
    AxiWSource,
    AxiWTransaction,
)

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import crl_cov  # noqa: E402

LINE_BYTES = 64
FULL_STRB = (1 << LINE_BYTES) - 1
OKAY = 0
SLVERR = 2
PERIOD_NS = 2
WBB_ENTRIES = 16


CONTROL_OUTPUTS = (
    "s_axi_awready",
    "s_axi_wready",
    "s_axi_arready",
    "s_axi_bvalid",
    "s_axi_rvalid",
    "m_axi_awvalid",
    "m_axi_wvalid",
    "m_axi_arvalid",
    "m_axi_rready",
    "m_axi_bready",
    "apb_pready",
    "throttle_valid",
    "irq",
)


class CheckError(AssertionError):
    pass


# Clear these to model a release without the insertion predictor hooked up (every insertion at
# RRPV 2) or without the maintenance registers mapped.
PREDICTOR_IN_SLICE = True
MAINTENANCE_IN_SLICE = True


# Build under test
class Build:
    def __init__(self, dut):
        self.sets = int(os.environ.get("CRL_SETS", "2048"))
        self.mshrs = int(os.environ.get("CRL_MSHRS", "48"))
        self.predictor = os.environ.get("CRL_PREDICTOR", "1") == "1"
        self.join = os.environ.get("CRL_JOIN", "1") == "1"
        self.feedback = os.environ.get("CRL_FEEDBACK", "1") == "1"
        self.name = os.environ.get("CRL_BUILD", "default")
        self.seed = int(os.environ.get("CRL_SEED", "1"))
        self.results_dir = Path(os.environ.get("CRL_RESULTS_DIR", "."))

        # The top's parameters must agree with what the Makefile told us.
        for param, value in (("SETS", self.sets), ("MSHRS", self.mshrs)):
            handle = getattr(dut, param, None)
            if handle is not None:
                try:
                    seen = int(handle.value)
                except (TypeError, ValueError):
                    continue
                if seen != value:
                    raise CheckError(f"top parameter {param} is {seen}, environment says {value}")

        self.set_bits = self.sets.bit_length() - 1

        # The predictor clears its 16,384 counters eight a cycle, which outlasts the tag walk
        # below 2,048 sets.
        self.init_walk = max(self.sets, 2048) if self.predictor else self.sets

    def line_of(self, set_index, tag):
        return ((tag << self.set_bits) | set_index) << 6

    def set_of(self, addr):
        return (addr >> 6) & (self.sets - 1)

    def make_model(self, predictor_active=None, maintenance=MAINTENANCE_IN_SLICE):
        from crl_model import SliceModel

        if predictor_active is None:
            predictor_active = PREDICTOR_IN_SLICE
        return SliceModel(
            sets=self.sets,
            mshrs=self.mshrs,
            predictor=self.predictor,
            predictor_active=self.predictor and predictor_active,
            join=self.join,
            feedback=self.feedback,
            maintenance=maintenance,
        )


def user_bits(part=0, core=0, signature=0, prefetch=False, stash=False, join=False):
    return (
        (part & 0xF)
        | (core & 0xF) << 4
        | (signature & 0x3FFF) << 8
        | int(prefetch) << 22
        | int(stash) << 23
        | int(join) << 24
    )


def is_prefetch(user):
    return bool(user >> 22 & 1)


def to_int(data):
    return int.from_bytes(bytes(data), "little")


def to_bytes(value):
    return int(value).to_bytes(LINE_BYTES, "little")


def strb_bytes(data, strb):
    return bytes(b if strb >> i & 1 else 0 for i, b in enumerate(data))


def first_difference(expected, seen):
    for i, (a, b) in enumerate(zip(expected, seen)):
        if a != b:
            return f"byte {i}: expected {a:#04x}, seen {b:#04x}"
    return "no byte differs"


def pause_pattern(rng, probability):
    while True:
        yield rng.random() < probability


class Request:
    def __init__(self, kind, addr, ident, user, length, data=None, strb=0):
        self.kind = kind
        self.addr = addr
        self.ident = ident
        self.user = user
        self.length = length
        self.data = data
        self.strb = strb
        self.done = Event()
        self.accept_cycle = None
        self.enter_cycle = None
        self.done_cycle = None
        self.first_beat_cycle = None
        self.beats = []
        self.resp = None
        self.expect_data = None
        self.expect_resp = None
        self.error_line = False

    @property
    def line(self):
        return self.addr & ~0x3F

    @property
    def rdata(self):
        return self.beats[0][1] if self.beats else None

    def describe(self):
        text = f"{self.kind} addr={self.addr:#x} id={self.ident} user={self.user:#x}"
        if self.length:
            text += f" len={self.length}"
        if self.kind == "write":
            text += f" strb={self.strb:#018x}"
        if self.accept_cycle is not None:
            text += f" accepted@{self.accept_cycle}"
        return text


# Upstream master built on the AXI channel drivers
class Upstream:
    def __init__(self, dut, clock, reset):
        bus = AxiBus.from_prefix(dut, "s_axi")
        self.aw = AxiAWSource(bus.write.aw, clock, reset, False)
        self.w = AxiWSource(bus.write.w, clock, reset, False)
        self.b = AxiBSink(bus.write.b, clock, reset, False)
        self.ar = AxiARSource(bus.read.ar, clock, reset, False)
        self.r = AxiRSink(bus.read.r, clock, reset, False)
        self.sent_reads = deque()
        self.sent_writes = deque()

    def read(self, addr, ident=0, user=0, length=0):
        request = Request("read", addr, ident, user, length)
        self.sent_reads.append(request)
        self.ar.send_nowait(
            AxiARTransaction(
                arid=ident, araddr=addr, arlen=length, arsize=6, arburst=1, arcache=3, aruser=user
            )
        )
        return request

    def write(self, addr, data, strb=FULL_STRB, ident=0, user=0, length=0):
        data = bytes(data)
        request = Request("write", addr, ident, user, length, data, strb)
        self.sent_writes.append(request)
        self.aw.send_nowait(
            AxiAWTransaction(
                awid=ident, awaddr=addr, awlen=length, awsize=6, awburst=1, awcache=3, awuser=user
            )
        )
        for beat in range(length + 1):
            self.w.send_nowait(
                AxiWTransaction(wdata=to_int(data), wstrb=strb, wlast=int(beat == length))
            )
        return request

    def clear(self):
        for channel in (self.aw, self.w, self.ar, self.b, self.r):
            channel.clear()
        self.sent_reads.clear()
        self.sent_writes.clear()

    def set_backpressure(self, rng, probability):
        for channel in (self.b, self.r):
            if probability:
                channel.set_pause_generator(pause_pattern(rng, probability))
            else:
                channel.clear_pause_generator()
                channel.pause = False

    def set_gaps(self, rng, probability):
        for channel in (self.aw, self.w, self.ar):
            if probability:
                channel.set_pause_generator(pause_pattern(rng, probability))
            else:
                channel.clear_pause_generator()
                channel.pause = False


# Downstream memory on the AXI channel drivers
class Memory:
    def __init__(self, env, dut, clock, reset, latency=20, write_latency=6):
        bus = AxiBus.from_prefix(dut, "m_axi")
        self.env = env
        self.ar = AxiARSink(bus.read.ar, clock, reset, False)
        self.r = AxiRSource(bus.read.r, clock, reset, False)
        self.aw = AxiAWSink(bus.write.aw, clock, reset, False)
        self.w = AxiWSink(bus.write.w, clock, reset, False)
        self.b = AxiBSource(bus.write.b, clock, reset, False)
        self.latency = latency
        self.write_latency = write_latency
        self.lines = {}
        self.read_log = []
        self.fill_log = []
        self.write_log = []
        # AxUSER partition of each entry of read_log and write_log, None without the signals
        self.read_parts = []
        self.write_parts = []
        self.has_user = hasattr(bus.read.ar, "aruser") and hasattr(bus.write.aw, "awuser")
        self.read_error_lines = set()
        self.write_error_lines = set()
        self.write_errors = []
        self.holds = {}
        self.reads_in_flight = {}
        self.writes_in_flight = {}
        self.read_issue = {}
        self.tasks = set()
        self.loops = []
        self._start_loops()

    def _start_loops(self):
        for task in self.loops:
            task.cancel()
        self.loops = [cocotb.start_soon(self._reads()), cocotb.start_soon(self._writes())]

    def data(self, line):
        return self.lines.get(line, bytes(LINE_BYTES))

    def busy(self):
        return bool(self.reads_in_flight or self.writes_in_flight)

    def hold(self, line):
        self.holds[line] = Event()

    def release(self, line):
        self.holds.pop(line).set()

    def set_backpressure(self, rng, probability):
        for channel in (self.ar, self.aw, self.w, self.r, self.b):
            if probability:
                channel.set_pause_generator(pause_pattern(rng, probability))
            else:
                channel.clear_pause_generator()
                channel.pause = False

    def clear(self):
        self._start_loops()
        for task in list(self.tasks):
            task.cancel()
        self.tasks.clear()
        for channel in (self.ar, self.aw, self.w, self.r, self.b):
            channel.clear()
        self.reads_in_flight.clear()
        self.writes_in_flight.clear()
        self.holds.clear()

    def _fail(self, message):
        self.env.fail(f"downstream: {message}")

    def _start(self, coroutine):
        task = cocotb.start_soon(coroutine)
        self.tasks.add(task)
        return task

    async def _reads(self):
        while True:
            request = await self.ar.recv()
            cycle = self.env.cycle
            ident = int(request.arid)
            addr = int(request.araddr)
            line = addr & ~0x3F
            if addr & 0x3F or int(request.arlen) != 0 or int(request.arsize) != 6:
                self._fail(f"AR addr={addr:#x} len={int(request.arlen)} size={int(request.arsize)}")
            if ident >= self.env.build.mshrs:
                self._fail(f"ARID {ident} beyond the MSHR count")
            if ident in self.reads_in_flight:
                self._fail(f"ARID {ident} reused while its read is in flight")
            if line in self.writes_in_flight.values():
                self._fail(f"read of line {line:#x} while its write-back is in flight")
            self.reads_in_flight[ident] = line
            self.read_issue[ident] = cycle
            self.read_log.append((cycle, line, ident))
            part = int(request.aruser) if self.has_user else None
            self.read_parts.append(part)
            if self.env.partitions is not None:
                self.env.partitions.on_ar(cycle, line, ident, part)
            self.env.progress += 1
            error = line in self.read_error_lines
            self._start(self._respond(ident, line, self.data(line), error))

    async def _respond(self, ident, line, data, error):
        if line in self.holds:
            await self.holds[line].wait()
            await FallingEdge(self.env.clock)
        else:
            await Timer((self.latency - 1.5) * PERIOD_NS, "ns")
        self.r.send_nowait(
            AxiRTransaction(
                rid=ident, rdata=0 if error else to_int(data), rresp=SLVERR if error else OKAY, rlast=1
            )
        )

    def on_fill_beat(self, cycle, ident):
        line = self.reads_in_flight.pop(ident, None)
        if line is None:
            self._fail(f"R beat accepted for RID {ident} with no read in flight")
            return
        self.fill_log.append((cycle, line, ident, cycle - self.read_issue.pop(ident)))
        if self.env.partitions is not None:
            self.env.partitions.on_fill(cycle, ident)

    async def _writes(self):
        while True:
            address = await self.aw.recv()
            beat = await self.w.recv()
            cycle = self.env.cycle
            ident = int(address.awid)
            addr = int(address.awaddr)
            line = addr & ~0x3F
            if addr & 0x3F or int(address.awlen) != 0 or int(address.awsize) != 6:
                self._fail(f"AW addr={addr:#x} len={int(address.awlen)} size={int(address.awsize)}")
            if not int(beat.wlast):
                self._fail(f"W beat for line {line:#x} without WLAST")
            if ident >= WBB_ENTRIES:
                self._fail(f"AWID {ident} beyond the WBB size")
            if ident in self.writes_in_flight:
                self._fail(f"AWID {ident} reused while its write is in flight")
            if line in self.writes_in_flight.values():
                self._fail(f"two writes to line {line:#x} in flight")
            data = to_bytes(beat.wdata)
            strb = int(beat.wstrb)
            old = self.data(line)
            self.lines[line] = bytes(data[i] if strb >> i & 1 else old[i] for i in range(LINE_BYTES))
            self.write_log.append((cycle, line, data, strb))
            part = int(address.awuser) if self.has_user else None
            self.write_parts.append(part)
            if self.env.partitions is not None:
                self.env.partitions.on_aw(cycle, line, data, strb, part)
            self.writes_in_flight[ident] = line
            self.env.progress += 1
            self._start(self._write_response(ident, line))

    async def _write_response(self, ident, line):
        await Timer((self.write_latency - 0.5) * PERIOD_NS, "ns")
        error = line in self.write_error_lines
        if error:
            self.write_errors.append(line)
        self.b.send_nowait(AxiBTransaction(bid=ident, bresp=SLVERR if error else OKAY))

    def on_write_response(self, ident):
        if self.writes_in_flight.pop(ident, None) is None:
            self._fail(f"B accepted for AWID {ident} with no write in flight")


# Checks every upstream response against the model
class Scoreboard:
    def __init__(self, env):
        self.env = env
        self.model = None
        self.use_model = True
        self.reads = defaultdict(deque)
        self.writes = deque()
        self.accepted = 0
        self.read_count = 0
        self.write_count = 0

    def outstanding(self):
        parked = sum(1 for request in self.env.parked.values() if request is not None)
        return parked + len(self.writes) + sum(len(queue) for queue in self.reads.values())

    def clear(self):
        self.reads.clear()
        self.writes.clear()

    def on_read(self, request, cycle):
        request.accept_cycle = cycle
        self.accepted += 1
        self.read_count += 1
        if self.env.partitions is not None:
            self.env.partitions.enter(request)
        crl_cov.sample_read(request)
        if request.length:
            request.expect_resp = SLVERR
        elif request.expect_resp is None and self.use_model and self.model is not None:
            expected = self.model.expect_read(request.addr, request.user)
            if expected is None:
                request.expect_resp = SLVERR
                request.expect_data = bytes(LINE_BYTES)
            else:
                request.expect_resp = OKAY
                request.expect_data = bytes(expected)
        self.reads[request.ident].append(request)

    def on_write(self, request, cycle):
        request.accept_cycle = cycle
        self.accepted += 1
        self.write_count += 1
        if self.env.partitions is not None:
            self.env.partitions.enter(request)
        crl_cov.sample_write(request)
        if request.length:
            request.expect_resp = SLVERR
        else:
            if request.expect_resp is None:
                request.expect_resp = OKAY
            if self.use_model and self.model is not None:
                self.model.apply_write(request.addr, request.data, request.strb, request.user)
        self.writes.append(request)

    def on_r(self, beat, cycle):
        ident = int(beat.rid)
        queue = self.reads.get(ident)
        if not queue:
            self.env.fail(f"R beat for ID {ident} with no read outstanding")
            return
        request = queue[0]
        data = to_bytes(beat.rdata)
        resp = int(beat.rresp)
        if request.first_beat_cycle is None:
            request.first_beat_cycle = cycle
        request.beats.append((resp, data))
        last = len(request.beats) == request.length + 1
        if int(beat.rlast) != int(last):
            self.env.fail(f"{request.describe()}: RLAST {int(beat.rlast)} on beat {len(request.beats)}")
        if request.expect_resp is not None and resp != request.expect_resp:
            self.env.fail(f"{request.describe()}: RRESP expected {request.expect_resp}, seen {resp}")
        if request.expect_data is not None and resp == OKAY and data != request.expect_data:
            self.env.fail(
                f"{request.describe()}: read data differs from the model, "
                f"{first_difference(request.expect_data, data)}"
            )
        if resp == SLVERR and not request.length and data != bytes(LINE_BYTES):
            self.env.fail(f"{request.describe()}: SLVERR beat carries nonzero data")
        if last:
            queue.popleft()
            request.resp = resp
            request.done_cycle = cycle
            request.done.set()

    def on_b(self, beat, cycle):
        ident = int(beat.bid)
        if not self.writes:
            self.env.fail(f"B for ID {ident} with no write outstanding")
            return
        request = self.writes.popleft()
        if ident != request.ident:
            self.env.fail(f"B for ID {ident}, expected ID {request.ident} of {request.describe()} (acceptance order)")
        resp = int(beat.bresp)
        if resp != request.expect_resp:
            self.env.fail(f"{request.describe()}: BRESP expected {request.expect_resp}, seen {resp}")
        request.resp = resp
        request.done_cycle = cycle
        request.done.set()


class Env:
    def __init__(self, dut, latency=20, model=True, predictor_active=None, memory_class=Memory):
        self.dut = dut
        self.build = Build(dut)
        self.clock = dut.clk
        self.reset_signal = dut.rst_n
        self.rng = random.Random(self.build.seed)
        self.cycle = 0
        self.progress = 0
        self.errors = []
        self.init_done_cycle = None
        self.reset_release_cycle = None
        self.watchdog_limit = 4000
        self.measurements = {}
        self.partitions = None
        for name in ("cocotb.crl_tb_top", "cocotb.crl_tb_top.s_axi", "cocotb.crl_tb_top.m_axi"):
            logging.getLogger(name).setLevel(logging.WARNING)
        for name in list(logging.root.manager.loggerDict):
            if name.startswith("cocotb.crl_tb_top"):
                logging.getLogger(name).setLevel(logging.WARNING)

        dut.rst_n.value = 0
        self.up = Upstream(dut, self.clock, self.reset_signal)
        self.mem = memory_class(self, dut, self.clock, self.reset_signal, latency=latency)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), self.clock)
        self.apb.exception_enabled = False
        self.sb = Scoreboard(self)
        self.model = self.build.make_model(predictor_active) if model else None
        self.sb.model = self.model
        for name in list(logging.root.manager.loggerDict):
            if name.startswith("cocotb.crl_tb_top") or name.startswith("cocotb.apb"):
                logging.getLogger(name).setLevel(logging.WARNING)

        self._handles = {
            name: getattr(dut, name)
            for name in (
                "s_axi_arvalid",
                "s_axi_arready",
                "s_axi_awvalid",
                "s_axi_awready",
                "m_axi_rvalid",
                "m_axi_rready",
                "m_axi_rid",
                "m_axi_bvalid",
                "m_axi_bready",
                "m_axi_bid",
                "m_axi_arvalid",
                "m_axi_awvalid",
                "s_axi_wready",
            )
        }
        self.up_ar_log = []
        self.up_aw_log = []
        # Handshakes whose request has not been seen to enter the request table yet
        self.parked = {"ar": None, "aw": None}

    def check_partitions(self):
        """Check the AxUSER partition of every downstream AR and AW from now on."""
        from crl_part_check import PartitionCheck

        self.require_user()
        self.partitions = PartitionCheck(self)

    def require_user(self):
        if not self.mem.has_user:
            self.fail("m_axi_aruser or m_axi_awuser is missing from the top, so the partition of "
                      "downstream requests cannot be checked")

    # Failure reporting
    def fail(self, message):
        text = f"cycle {self.cycle}: {message}"
        self.errors.append(text)
        self.dut._log.error(text)
        crl_cov.export(self.build.results_dir)
        raise CheckError(text)

    def soft_fail(self, message):
        text = f"cycle {self.cycle}: {message}"
        if text.split(": ", 1)[1] not in (error.split(": ", 1)[1] for error in self.errors):
            self.errors.append(text)
            self.dut._log.error(text)

    # Start-up
    async def start(self, reset_cycles=8, wait_init=True, before_release=None):
        # The clock starts low, so that reset is already low at the first rising edge and no
        # assertion samples the random state that the slice has before its first reset
        cocotb.start_soon(Clock(self.clock, PERIOD_NS, unit="ns").start(start_high=False))
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._responses())
        cocotb.start_soon(self._write_responses())
        cocotb.start_soon(self._watchdog())
        await self.reset(reset_cycles, wait_init, before_release)

    async def reset(self, cycles=8, wait_init=True, before_release=None):
        self.reset_signal.value = 0
        # A beat sampled on the edge that asserted reset still belongs to the old traffic, so the
        # monitors get one edge to pass it on before the scoreboard is cleared.
        await ClockCycles(self.clock, 1)
        self.discard_traffic()
        await ClockCycles(self.clock, cycles - 2)
        if before_release is not None:
            before_release()
        await RisingEdge(self.clock)
        await FallingEdge(self.clock)
        await self.release_reset(wait_init)

    async def reset_one_cycle(self, wait_init=True):
        """Reset sampled low by exactly one rising edge, lowered and raised at falling edges."""
        await FallingEdge(self.clock)
        self.reset_signal.value = 0
        await RisingEdge(self.clock)
        self.discard_traffic()
        await FallingEdge(self.clock)
        await self.release_reset(wait_init)

    async def release_reset(self, wait_init):
        """Check the outputs in the last reset cycle, raise the reset at this falling edge and check
        them in the two cycles after."""
        self.check_outputs("in reset", must_be_low=True)
        self.reset_signal.value = 1
        self.reset_release_cycle = self.cycle + 1
        for _ in range(2):
            await FallingEdge(self.clock)
            self.check_outputs("after reset", must_be_low=False)
        if wait_init:
            await self.wait_init()

    def discard_traffic(self):
        """Forget every transaction in flight, as the reset does, and restart the model from memory."""
        self.up.clear()
        self.mem.clear()
        self.sb.clear()
        self.parked = {"ar": None, "aw": None}
        if self.model is not None:
            self.model.reset(memory=dict(self.mem.lines))
        if self.partitions is not None:
            self.partitions.clear()
        self.init_done_cycle = None

    def check_outputs(self, when, must_be_low):
        """Control outputs must be known after reset, and low while it is held."""
        unknown = []
        high = []
        for name in CONTROL_OUTPUTS:
            text = str(getattr(self.dut, name).value)
            if text not in ("0", "1"):
                unknown.append(f"{name}={text}")
            elif must_be_low and text == "1":
                high.append(name)
        # An output high in reset is recorded without stopping, so the rest of the test still runs.
        if unknown:
            self.fail(f"control outputs not known {when}: {', '.join(unknown)}")
        if high:
            self.soft_fail(f"outputs high while reset is held: {', '.join(high)}")

    async def wait_init(self, limit=None):
        limit = limit or self.build.init_walk + 200
        ready = self.dut.s_axi_arready
        for _ in range(limit):
            await RisingEdge(self.clock)
            if ready.value == 1:
                self.init_done_cycle = self.cycle
                return
        self.fail(f"ARREADY still low {limit} cycles after reset")

    def preload(self, line, data):
        self.mem.lines[line] = bytes(data)
        if self.model is not None:
            self.model.preload(line, data)

    # Per-cycle port monitor
    async def _monitor(self):
        h = self._handles
        edge = RisingEdge(self.clock)
        while True:
            await edge
            self.cycle += 1
            if self.partitions is not None:
                self.partitions.sample(self.cycle)
            if self.reset_signal.value != 1:
                continue
            ar_ready = h["s_axi_arready"].value == 1
            aw_ready = h["s_axi_awready"].value == 1
            ar = h["s_axi_arvalid"].value == 1 and ar_ready
            aw = h["s_axi_awvalid"].value == 1 and aw_ready
            if (ar or aw or h["s_axi_wready"].value == 1) and self.init_done_cycle is None:
                if ar or aw:
                    self.init_done_cycle = self.cycle
            # A request enters the request table in the cycle before its channel is ready again,
            # which is its handshake cycle unless it waited in the skid register. The line order
            # and the model follow the order of entry.
            entered = []
            for channel, ready in (("ar", ar_ready), ("aw", aw_ready)):
                if self.parked[channel] is not None and ready:
                    entered.append((channel, self.parked[channel]))
                    self.parked[channel] = None
            if len(entered) > 1:
                self.fail("an AR and an AW request entered the request table in one cycle")
            for channel, request in entered:
                request.enter_cycle = self.cycle - 1
                if channel == "ar":
                    self.sb.on_read(request, request.accept_cycle)
                else:
                    self.sb.on_write(request, request.accept_cycle)
            if ar:
                request = self.up.sent_reads.popleft()
                seen = int(self.dut.s_axi_araddr.value)
                if seen != request.addr:
                    self.fail(f"AR handshake with address {seen:#x}, driver sent {request.addr:#x}")
                request.accept_cycle = self.cycle
                self.parked["ar"] = request
                self.up_ar_log.append(self.cycle)
                self.progress += 1
            if aw:
                request = self.up.sent_writes.popleft()
                request.accept_cycle = self.cycle
                self.parked["aw"] = request
                self.up_aw_log.append(self.cycle)
                self.progress += 1
            if h["m_axi_rvalid"].value == 1 and h["m_axi_rready"].value == 1:
                self.progress += 1
                self.mem.on_fill_beat(self.cycle, int(h["m_axi_rid"].value))
            if h["m_axi_bvalid"].value == 1 and h["m_axi_bready"].value == 1:
                self.progress += 1
                self.mem.on_write_response(int(h["m_axi_bid"].value))

    async def _responses(self):
        while True:
            beat = await self.up.r.recv()
            self.progress += 1
            self.sb.on_r(beat, self.cycle)

    async def _write_responses(self):
        while True:
            beat = await self.up.b.recv()
            self.progress += 1
            self.sb.on_b(beat, self.cycle)

    async def _watchdog(self):
        step = 200
        last = None
        stalled = 0
        while True:
            await Timer(step * PERIOD_NS, "ns")
            busy = self.sb.outstanding() or self.mem.busy()
            if busy and self.progress == last and not self.mem.holds:
                stalled += step
            else:
                stalled = 0
            last = self.progress
            if stalled >= self.watchdog_limit:
                pending = [r.describe() for q in self.sb.reads.values() for r in q][:4]
                pending += [w.describe() for w in list(self.sb.writes)[:4]]
                self.fail(f"no progress for {stalled} cycles; outstanding: {'; '.join(pending)}")

    # Waiting helpers
    async def cycles(self, count):
        await ClockCycles(self.clock, count)

    async def wait_request(self, request, limit=3000):
        for _ in range(limit):
            if request.done.is_set():
                return request
            await RisingEdge(self.clock)
        self.fail(
            f"{request.describe()} not answered within {limit} cycles "
            f"(downstream: {len(self.mem.read_log)} reads, {len(self.mem.fill_log)} fills taken, "
            f"{len(self.mem.write_log)} writes)"
        )

    async def wait_memory_read(self, line, limit=2000):
        for _ in range(limit):
            if line in self.mem.reads_in_flight.values():
                return
            await RisingEdge(self.clock)
        self.fail(f"no memory read of {line:#x} within {limit} cycles")

    async def drain(self, limit=200000):
        start = self.cycle
        while self.sb.outstanding() or self.up.sent_reads or self.up.sent_writes:
            if self.cycle - start > limit:
                self.fail("traffic did not drain")
            await ClockCycles(self.clock, 16)

    async def quiesce(self, idle=24, limit=20000):
        # Write-backs follow the posted B, so wait for the downstream side to stay idle too.
        await self.drain(limit)
        quiet = 0
        start = self.cycle
        arvalid = self._handles["m_axi_arvalid"]
        awvalid = self._handles["m_axi_awvalid"]
        while quiet < idle:
            await RisingEdge(self.clock)
            if self.mem.busy() or arvalid.value == 1 or awvalid.value == 1:
                quiet = 0
            else:
                quiet += 1
            if self.cycle - start > limit:
                self.fail("downstream did not go idle")

    # Registers
    async def reg_read(self, addr, error=False):
        value = await self.apb.read(addr, error_expected=error)
        return int.from_bytes(value, "little")

    async def reg_write(self, addr, value, error=False):
        await self.apb.write(addr, value, error_expected=error)

    # Results
    def record(self, name, value, target=None, passed=None):
        self.measurements[name] = {"value": value, "target": target, "passed": passed}
        path = self.build.results_dir / "measurements.json"
        existing = {}
        if path.exists():
            existing = json.loads(path.read_text())
        existing.update({name: self.measurements[name]})
        path.write_text(json.dumps(existing, indent=1))

    def finish(self):
        crl_cov.export(self.build.results_dir)
        if self.partitions is not None and not self.errors:
            self.partitions.check()
            log = logging.getLogger("cocotb.partitions")
            log.setLevel(logging.INFO)
            log.info("partition checked on %d memory reads and %d memory writes, %d of them with more than one "
                     "partition allowed", self.partitions.checked_reads, self.partitions.checked_writes,
                     self.partitions.ambiguous)
        if self.errors:
            raise CheckError("; ".join(self.errors))


def random_line_data(rng):
    return bytes(rng.getrandbits(8) for _ in range(LINE_BYTES))


def random_strobe(rng):
    choice = rng.random()
    if choice < 0.3:
        return FULL_STRB
    if choice < 0.4:
        return 0
    if choice < 0.7:
        start = rng.randrange(LINE_BYTES)
        stop = rng.randrange(start, LINE_BYTES) + 1
        return ((1 << (stop - start)) - 1) << start
    return rng.getrandbits(LINE_BYTES)
