# Mixed random soak: every request kind, register changes and maintenance at once

import bisect
import logging
import os
import random
from collections import defaultdict
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, Timer

import crl_cov
from cocotbext.axi.axi_channels import AxiBTransaction, AxiRTransaction
from crl_env import (FULL_STRB, LINE_BYTES, OKAY, PERIOD_NS, SLVERR, Build, Env, Memory, Scoreboard,
                     first_difference, random_line_data, random_strobe, to_bytes, to_int, user_bits)
from crl_maint_model import (OP_CLEAN, OP_FLUSH, OP_INVALIDATE, REG_MAINT_CMD, REG_MAINT_STATUS, REG_MAINT_TARGET,
                             SCOPE_LINE, SCOPE_PARTITION, SCOPE_SLICE, STATUS_BUSY, STATUS_DONE, STATUS_REFUSED,
                             command_value, target_value)
from crl_soak_model import (DEMAND, EMPTY_WRITE, FULL_WRITE, PARTIAL_WRITE, PREFETCH, RETIRE_BOUND, LineRequest,
                             SoakImage, retirement)

REG_STASH_PART = 0x010
REG_JOIN_CTRL = 0x014
REG_IRQ_ENABLE = 0x018
REG_ERROR_STATUS = 0x020
REG_ERROR_ADDR_LO = 0x024
REG_ERROR_ADDR_HI = 0x028
PART_CONFIG = 0x200
PART_COUNTERS = 0x400
PART_STRIDE = 0x20
FIELDS = {"way_mask": 0x00, "min_lines": 0x04, "max_lines": 0x08, "mshr_reserve": 0x0C, "weight": 0x10}

OP_NAMES = {OP_CLEAN: "clean", OP_INVALIDATE: "invalidate", OP_FLUSH: "flush"}
SCOPE_NAMES = {SCOPE_LINE: "line", SCOPE_PARTITION: "partition", SCOPE_SLICE: "slice"}
ZERO = bytes(LINE_BYTES)

PARTS = (0, 1, 2, 3, 4, 5)
JOIN_PART = 7
JOIN_WAYS = 0xF000
HOT_SETS = 6
JOIN_SETS = 3

# No walk rate is specified, so this only catches a command that never completes.
WALK_CYCLES_PER_SET = 16
WALK_MARGIN = 20000

# Cycles added on either side of a set's stretch of a walk when requests meet it
MEET_MARGIN = 16

# Each build draws its own traffic from a seed
BUILD_STREAMS = {"default": 0, "lean": 1, "small": 2}

# Knobs a case file may set, with their defaults
KNOBS = {
    "seed": None,
    "requests": 14000,
    "commands": 1000,
    "fill_error_rate": 0.25,
    "write_error_rate": 0.02,
    "phase_cycles": 2500,
    "apb_gap_min": 20,
    "apb_gap_max": 200,
    "setting_share": 0.3,
    "start_share": 0.6,
    "refuse_share": 0.63,
    "scope3_share": 0.65,
}


def read_knobs(build):
    knobs = dict(KNOBS)
    knobs["seed"] = build.seed
    case = os.environ.get("CRL_SOAK_CASE")
    if case:
        for line in Path(case).read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                name, value = line.split(None, 1)
                if name not in knobs:
                    raise ValueError(f"{case}: unknown knob {name}")
                knobs[name] = (float if isinstance(KNOBS[name], float) else int)(value)
    for name in ("seed", "requests"):
        value = os.environ.get(f"CRL_SOAK_{name.upper()}")
        if value:
            knobs[name] = int(value)
    return knobs


class History(dict):
    """Downstream memory lines, with every value each line took and when."""

    def __init__(self, env):
        super().__init__()
        self.env = env
        self.log = defaultdict(list)

    def __setitem__(self, line, value):
        super().__setitem__(line, value)
        self.log[line].append((self.env.cycle, to_int(value)))

    def since(self, line, cycle):
        entries = self.log.get(line, [])
        cycles = [entry[0] for entry in entries]
        first = bisect.bisect_left(cycles, cycle)
        found = {value for _, value in entries[first:]}
        found.add(entries[first - 1][1] if first else 0)
        return found


class SoakMemory(Memory):
    """Memory with a random latency per read and per write, error fills and write errors."""

    def __init__(self, env, dut, clock, reset, latency=20, write_latency=6):
        super().__init__(env, dut, clock, reset, latency, write_latency)
        self.lines = History(env)
        self.rng = random.Random(1)
        self.latency_range = (10, 40)
        self.write_latency_range = (2, 20)
        self.fill_error_rate = 0.0
        self.write_error_rate = 0.0
        self.error_candidates = set()
        self.read_error_ids = {}
        self.write_error_ids = {}
        self.fill_errors = defaultdict(list)
        self.error_events = []
        self.fills = defaultdict(list)
        self.ar_cycles = defaultdict(list)
        self.on_ar = None

    async def _respond(self, ident, line, data, error):
        if list(self.reads_in_flight.values()).count(line) > 1:
            self._fail(f"two reads of line {line:#x} in flight")
        self.ar_cycles[line].append(self.env.cycle)
        if self.on_ar is not None:
            self.on_ar(line)
        error = line in self.error_candidates and self.rng.random() < self.fill_error_rate
        self.read_error_ids[ident] = error
        await Timer((self.rng.randint(*self.latency_range) - 1.5) * PERIOD_NS, "ns")
        self.r.send_nowait(AxiRTransaction(rid=ident, rdata=0 if error else to_int(data),
                                           rresp=SLVERR if error else OKAY, rlast=1))

    def on_fill_beat(self, cycle, ident):
        line = self.reads_in_flight.get(ident)
        super().on_fill_beat(cycle, ident)
        if line is None:
            return
        self.fills[line].append(cycle)
        if self.read_error_ids.pop(ident, False):
            self.fill_errors[line].append(cycle)
            self.error_events.append((cycle, 1, line))

    async def _write_response(self, ident, line):
        if line in self.reads_in_flight.values():
            self._fail(f"write of line {line:#x} while its read is in flight")
        await Timer((self.rng.randint(*self.write_latency_range) - 0.5) * PERIOD_NS, "ns")
        error = self.rng.random() < self.write_error_rate
        self.write_error_ids[ident] = (line, error)
        self.b.send_nowait(AxiBTransaction(bid=ident, bresp=SLVERR if error else OKAY))

    def on_write_response(self, ident):
        super().on_write_response(ident)
        line, error = self.write_error_ids.pop(ident, (None, False))
        if error:
            self.write_errors.append(line)
            # A write error in the cycle of a fill error names the address, so it sorts first.
            self.error_events.append((self.env.cycle, 0, line))


def request_kind(request):
    user = request.user
    if user >> 24 & 1:
        return "join"
    if request.kind == "read":
        return "prefetch" if user >> 22 & 1 else "demand"
    if user >> 23 & 1:
        return "stash"
    return "full" if request.strb == FULL_STRB else "partial"


def retire_kind(request):
    if request.kind == "read":
        return PREFETCH if request.user >> 22 & 1 else DEMAND
    if not request.strb:
        return EMPTY_WRITE
    return FULL_WRITE if request.strb == FULL_STRB else PARTIAL_WRITE


class SoakScoreboard(Scoreboard):
    """Checks reads against the values the soak image allows, and the retire bound."""

    def __init__(self, env, soak):
        super().__init__(env)
        self.soak = soak
        self.use_model = False
        self.checked = 0
        self.last_done = {}
        self.worst_retire = 0
        self.retired = {True: 0, False: 0}
        self.held = 0

    def on_read(self, request, cycle):
        super().on_read(request, cycle)
        soak = self.soak
        if request.length:
            request.expect_data = ZERO
            crl_cov.sample_soak("read length error")
            return
        if request.user >> 22 & 1:
            request.expect_resp = OKAY
            request.expect_data = ZERO
        else:
            request.expect_resp = None
            request.token = soak.image.accept_read(request.line, cycle)
        soak.accepted(request, cycle)

    def on_write(self, request, cycle):
        super().on_write(request, cycle)
        if request.length:
            crl_cov.sample_soak("write length error")
            return
        self.soak.accepted(request, cycle)
        if request.strb:
            self.soak.image.write(request.line, to_int(request.data), request.strb, cycle)

    def on_r(self, beat, cycle):
        queue = self.reads.get(int(beat.rid))
        request = queue[0] if queue else None
        super().on_r(beat, cycle)
        if request is None or not request.done.is_set():
            return
        ahead = self.last_done.get(request.ident, 0)
        self.last_done[request.ident] = request.done_cycle
        if request.length:
            if any(data != ZERO for _, data in request.beats):
                self.env.fail(f"{request.describe()}: an error burst beat carries data")
            return
        self._retire(request, ahead)
        token = getattr(request, "token", None)
        if token is None:
            return
        resp, data = request.beats[0]
        if resp == SLVERR:
            fails = self.soak.mem.fill_errors.get(request.line, [])
            if not any(request.accept_cycle < failed <= cycle for failed in fails):
                self.env.fail(f"{request.describe()}: SLVERR with no error fill of its line since it was accepted")
            return
        if resp != OKAY:
            self.env.fail(f"{request.describe()}: RRESP {resp}")
        value = to_int(data)
        allowed = self.soak.image.allowed(token)
        self.checked += 1
        if value not in allowed:
            closest = min(allowed, key=lambda item: bin(item ^ value).count("1"))
            self.env.fail(f"{request.describe()}: read data is none of the {len(allowed)} values allowed, "
                          f"nearest {first_difference(to_bytes(closest), data)}")
        self.soak.image.seen(token, value)

    def _retire(self, request, ahead):
        record = request.line_record
        if record.kind == DEMAND:
            record.answered = request.first_beat_cycle
        soak = self.soak
        line = request.line
        found = retirement(request.enter_cycle, request.first_beat_cycle, ahead, soak.mem.fills.get(line, []),
                           soak.mem.ar_cycles.get(line, []), soak.line_requests[line], soak.ready_cycles)
        if found is None:
            return
        if not found.checked:
            self.held += 1
            return
        self.retired[found.primary] += 1
        self.worst_retire = max(self.worst_retire, found.waited)
        if found.failed():
            target = "primary" if found.primary else "merged"
            self.env.fail(f"{request.describe()}: {target} read of the fill with AR at {found.issue}, first R beat "
                          f"{found.waited} ready cycles after its fill beat at {found.fill} and the read ahead on "
                          f"its ID at {ahead}, bound {RETIRE_BOUND}")


class Soak:
    def __init__(self, dut, knobs):
        self.knobs = knobs
        self.env = Env(dut, latency=30, memory_class=SoakMemory)
        env = self.env
        self.dut = dut
        self.build = env.build
        # One stream per activity, so that a change to one leaves the others' choices alone
        seed = knobs["seed"] * 16 + BUILD_STREAMS.get(self.build.name, 15)
        self.rng = random.Random(seed * 7919 + 17)
        self.traffic_rng = random.Random(seed * 7919 + 29)
        self.phase_rng = random.Random(seed * 7919 + 43)
        self.register_rng = random.Random(seed * 7919 + 61)
        self.mem = env.mem
        self.mem.rng = random.Random(seed * 104729 + 3)
        self.mem.fill_error_rate = knobs["fill_error_rate"]
        self.mem.write_error_rate = knobs["write_error_rate"]
        self.mem.on_ar = self._on_ar
        self.model = env.model
        self.model.maint.exact = False
        self.join = self.build.join
        self.image = SoakImage(self.mem.lines.since, self.build.set_of)
        env.sb = SoakScoreboard(env, self)
        env.check_partitions()
        self.ready_cycles = [0]
        self.line_requests = defaultdict(list)
        self.requests = []
        self.accept_cycles = []
        self.last_kind = {}
        self.ar_kind = {}
        self.demand_since_ar = set()
        self.stash_parts = {0}
        self.join_writes = 0
        self.stop = False
        self.running = None
        self.commands = []
        self.join_enabled = False
        self.join_serial = 0
        self.occupancy_polls = 0
        self.ceiling = {}
        self.lowered = {}
        self.join_last = None
        self.ordered_writes = 0
        self.irq_enable = 0
        self.trace_file = None
        if os.environ.get("CRL_SOAK_TRACE"):
            self.trace_file = open(self.build.results_dir / "soak_trace.txt", "w")

    # Lines
    def build_pools(self):
        build = self.build
        rng = self.rng
        sets = rng.sample(range(build.sets), HOT_SETS)
        self.hot_sets = sets
        self.pools = {}
        for part in PARTS:
            pool = []
            for index, set_index in enumerate(sets):
                for slot in range(4):
                    pool.append(build.line_of(set_index, 0x100 * (part + 1) + 8 * index + slot))
            for slot in range(6):
                pool.append(build.line_of(rng.randrange(build.sets), 0x4000 + 0x100 * part + slot))
            self.pools[part] = pool
        self.join_pool = [build.line_of(set_index, 0x2000 + slot) for set_index in sets[:JOIN_SETS]
                          for slot in range(6)] if self.join else []
        every = [line for pool in self.pools.values() for line in pool] + self.join_pool
        for line in every:
            data = random_line_data(rng)
            self.env.preload(line, data)
            self.image.add(line, to_int(data))
        ordinary = [line for pool in self.pools.values() for line in pool]
        # Join lines never fail a fill, so nothing but maintenance takes them out.
        self.mem.error_candidates = set(rng.sample(ordinary, len(ordinary) // 8))
        self.every = every

    # Bookkeeping of accepted requests
    def trace(self, text):
        if self.trace_file is not None:
            self.trace_file.write(f"{self.env.cycle} {text}\n")

    def accepted(self, request, cycle):
        request.soak_kind = request_kind(request)
        self.trace(request.describe())
        self.requests.append(request)
        self.accept_cycles.append(cycle)
        line = request.line
        part = request.user & 0xF
        kind = request.soak_kind
        image = self.image
        if kind == "join":
            image.add_owner(line, JOIN_PART)
            image.add_owner(line, part)
            if request.kind == "write":
                self.join_writes += 1
        elif kind == "stash":
            for stash in self.stash_parts:
                image.add_owner(line, stash)
        else:
            image.add_owner(line, part)
        request.line_record = LineRequest(request.enter_cycle, retire_kind(request))
        self.line_requests[line].append(request.line_record)
        if kind == "demand":
            prefetch_ahead = self.ar_kind.get(line) == "prefetch" and line not in self.demand_since_ar
            if prefetch_ahead and line in self.mem.reads_in_flight.values():
                crl_cov.sample_soak("demand hit on in-flight prefetch")
        if kind not in ("prefetch",):
            self.demand_since_ar.add(line)
        self.last_kind[line] = kind
        if line in self.mem.writes_in_flight.values():
            crl_cov.sample_soak("secondary miss in WBB")

    def _on_ar(self, line):
        self.ar_kind[line] = self.last_kind.get(line)
        self.demand_since_ar.discard(line)

    async def count_ready(self):
        ready = self.dut.s_axi_rready
        edge = RisingEdge(self.env.clock)
        count = 0
        while True:
            await edge
            while len(self.ready_cycles) <= self.env.cycle:
                self.ready_cycles.append(count)
            if ready.value == 1:
                count += 1

    # Traffic
    async def traffic(self):
        env = self.env
        rng = self.traffic_rng
        issued = 0
        while issued < self.knobs["requests"]:
            while env.sb.outstanding() + len(env.up.sent_reads) + len(env.up.sent_writes) >= self.outstanding:
                await ClockCycles(env.clock, 1)
            part = rng.choice(PARTS)
            if rng.random() < 0.1:
                pool = self.pools[rng.choice(PARTS)]
            else:
                pool = self.pools[part]
            line = rng.choice(pool)
            ident = rng.randrange(16)
            user = user_bits(part=part, core=rng.randrange(16), signature=rng.randrange(1 << 14))
            choice = rng.random()
            if choice < 0.03:
                env.up.read(line, ident, user, length=rng.randint(1, 3))
            elif choice < 0.05:
                env.up.write(line, random_line_data(rng), FULL_STRB, ident, user, length=rng.randint(1, 3))
            elif choice < 0.14 and self.join:
                line = rng.choice(self.join_pool)
                user |= user_bits(join=True)
                if rng.random() < 0.4:
                    env.up.read(line, ident, user)
                else:
                    env.up.write(line, random_line_data(rng), random_strobe(rng), ident, user)
            elif choice < 0.44:
                env.up.read(line + rng.randrange(64), ident, user)
            elif choice < 0.54:
                env.up.read(line, ident, user | user_bits(prefetch=True))
            elif choice < 0.62:
                env.up.write(line, random_line_data(rng), random_strobe(rng), ident, user | user_bits(stash=True))
            elif choice < 0.78:
                env.up.write(line + rng.randrange(64), random_line_data(rng), FULL_STRB, ident, user)
            else:
                env.up.write(line, random_line_data(rng), random_strobe(rng), ident, user)
            issued += 1
            if rng.random() < 0.15:
                await ClockCycles(env.clock, rng.randrange(1, 8))
        self.stop = True

    async def phases(self):
        env = self.env
        rng = self.phase_rng
        while not self.stop:
            self.outstanding = rng.choice((4, 12, 24, 40))
            up = rng.choice((0.0, 0.1, 0.3, 0.6))
            env.up.set_backpressure(rng, up)
            env.up.set_gaps(rng, rng.choice((0.0, 0.2, 0.5)))
            env.mem.set_backpressure(rng, rng.choice((0.0, 0.1, 0.3, 0.5)))
            env.mem.latency_range = rng.choice(((8, 20), (10, 60), (40, 160), (5, 300)))
            env.mem.write_latency_range = rng.choice(((2, 8), (2, 40), (20, 120)))
            await ClockCycles(env.clock, self.knobs["phase_cycles"])

    # Registers
    async def write_reg(self, offset, value):
        self.trace(f"apb write {offset:#05x} {value:#x}")
        await self.env.reg_write(offset, value)
        return self.model.write_reg(offset, value)

    async def read_reg(self, offset):
        return await self.env.reg_read(offset)

    def misses_in_flight(self, part):
        busy = set(self.mem.reads_in_flight.values())
        return any(request.user & 0xF == part and request.line in busy
                   for queue in self.env.sb.reads.values() for request in queue) or any(
            request.user & 0xF == part and request.line in busy for request in self.env.sb.writes)

    async def change_setting(self):
        rng = self.register_rng
        model = self.model
        choice = rng.random()
        if choice < 0.1:
            stash = rng.choice(PARTS)
            self.stash_parts.add(stash)
            await self.write_reg(REG_STASH_PART, stash)
            crl_cov.sample_soak("stash partition changed")
            return
        if choice < 0.18 and self.join:
            enable = not self.join_enabled
            await self.write_reg(REG_JOIN_CTRL, JOIN_PART << 4 | int(enable))
            self.join_enabled = enable
            self.join_serial += 1
            crl_cov.sample_soak("join enable changed")
            return
        part = rng.choice(PARTS)
        name = rng.choice(list(FIELDS))
        if name == "way_mask":
            value = rng.choice((0xFFFF, 0x00FF, 0x0FF0, 0x000F, 0x0001 << rng.randrange(16), rng.getrandbits(16), 0))
        elif name == "min_lines":
            value = rng.choice((0, 0, 4, 16))
        elif name == "max_lines":
            value = rng.choice((self.build.sets * 16, 8, 24, 64))
        elif name == "mshr_reserve":
            others = sum(model.parts[other].mshr_reserve for other in range(16) if other != part)
            value = min(rng.randrange(4), max(0, self.build.mshrs - 2 - others))
        else:
            value = rng.randrange(16)
        in_flight = self.misses_in_flight(part)
        offset = PART_CONFIG + PART_STRIDE * part + FIELDS[name]
        old_max = model.parts[part].max_lines
        await self.write_reg(offset, value)
        if name == "max_lines":
            self.ceiling[part] = max(self.ceiling.get(part, old_max), value)
            self.lowered[part] = self.env.cycle
        cases = {"way_mask": "way mask written with misses in flight",
                 "max_lines": "maximum written with misses in flight"}
        if name in cases and in_flight:
            crl_cov.sample_soak(cases[name])
        if name == "mshr_reserve":
            crl_cov.sample_soak("MSHR reservation changed")
        elif name == "weight":
            crl_cov.sample_soak("weight changed")
        elif name == "min_lines":
            crl_cov.sample_soak("minimum changed")

    async def poll_occupancy(self):
        env = self.env
        model = self.model
        parts = list(PARTS) + ([JOIN_PART] if self.join else [])
        for part in parts:
            seen = await self.read_reg(PART_COUNTERS + PART_STRIDE * part + 0x10)
            self.occupancy_polls += 1
            maximum = model.parts[part].max_lines
            ceiling = self.ceiling.get(part, maximum)
            if seen > ceiling:
                env.fail(f"partition {part} occupancy {seen}, above its maximum {ceiling}")
            # Allocations decided before a lowered maximum may still reach the count for a few cycles.
            if seen <= maximum and env.cycle - self.lowered.get(part, -100) >= 16:
                self.ceiling[part] = maximum
            if part == JOIN_PART:
                self.check_join(seen)

    def check_join(self, seen):
        """No allocation evicts a join line, so only maintenance and a disable lower the join occupancy."""
        capacity = bin(JOIN_WAYS).count("1") * JOIN_SETS
        if self.join_enabled and seen > capacity:
            self.env.fail(f"join partition holds {seen} lines in {capacity} join ways")
        marker = (self.join_enabled, self.join_serial, len(self.commands))
        last = self.join_last
        self.join_last = (marker, seen, self.running is not None)
        if last is None or not self.join_enabled or self.running is not None or last[2]:
            return
        if last[0] == marker and seen < last[1]:
            self.env.fail(f"join partition occupancy fell from {last[1]} to {seen} with no maintenance running")

    # Maintenance
    def walk_limit(self):
        return WALK_CYCLES_PER_SET * self.build.sets + WALK_MARGIN

    def random_command(self):
        rng = self.register_rng
        op = rng.choice((OP_CLEAN, OP_INVALIDATE, OP_FLUSH))
        scope = rng.choices((SCOPE_LINE, SCOPE_PARTITION, SCOPE_SLICE), weights=(4, 4, 2))[0]
        part = JOIN_PART if self.join and rng.random() < 0.3 else rng.choice(PARTS)
        return op, scope, target_value(rng.choice(self.hot_sets), rng.randrange(16), part)

    async def start_command(self, op, scope, target):
        env = self.env
        await self.write_reg(REG_MAINT_TARGET, target)
        outstanding = env.sb.outstanding()
        self.trace(f"apb write {REG_MAINT_CMD:#05x} {command_value(op, scope):#x}")
        await env.reg_write(REG_MAINT_CMD, command_value(op, scope))
        cycle = env.cycle
        outcome = self.model.write_reg(REG_MAINT_CMD, command_value(op, scope))
        if outcome is None:
            env.fail("model refused a start that the soak made while idle")
        command = outcome.command
        window = self.image.start(command, cycle)
        self.running = (command, window, cycle)
        join_release = (self.join and self.join_enabled and scope == SCOPE_PARTITION
                        and command.part == JOIN_PART and op != OP_CLEAN)
        if join_release and self.join_writes and outstanding:
            crl_cov.sample_soak("join release with dirty lines")
        if join_release:
            self.join_writes = 0

    async def refused_start(self):
        """A start while a command runs is refused, unless that command completed just before."""
        env = self.env
        await self.write_reg(REG_MAINT_STATUS, STATUS_REFUSED)
        command, _, _ = self.running
        old = command_value(command.op, command.scope)
        op, scope, _ = self.random_command()
        value = command_value(op, scope)
        self.trace(f"apb write {REG_MAINT_CMD:#05x} {value:#x}")
        await env.reg_write(REG_MAINT_CMD, value)
        status = await self.read_reg(REG_MAINT_STATUS)
        seen = await self.read_reg(REG_MAINT_CMD)
        if status & STATUS_REFUSED:
            if seen != old:
                env.fail(f"refused start changed MAINT_CMD from {old:#x} to {seen:#x}")
            if self.model.write_reg(REG_MAINT_CMD, value) is not None:
                env.fail("model took a start while busy")
            crl_cov.sample_soak("start refused while busy")
            crl_cov.sample_maint("refused while busy")
            return
        # The running command completed between the poll and the write, so the start was taken.
        if seen != value or not status & STATUS_BUSY:
            env.fail(f"start while busy neither refused nor taken: MAINT_STATUS {status:#x}, MAINT_CMD {seen:#x}")
        self.finish_command()
        outcome = self.model.write_reg(REG_MAINT_CMD, value)
        window = self.image.start(outcome.command, env.cycle)
        self.running = (outcome.command, window, env.cycle)

    async def refused_scope(self):
        env = self.env
        before = await self.read_reg(REG_MAINT_CMD)
        await self.write_reg(REG_MAINT_STATUS, STATUS_REFUSED)
        await self.write_reg(REG_MAINT_CMD, command_value(self.register_rng.choice((1, 2, 3)), 3))
        status = await self.read_reg(REG_MAINT_STATUS)
        seen = await self.read_reg(REG_MAINT_CMD)
        if not status & STATUS_REFUSED or status & STATUS_BUSY or seen != before:
            env.fail(f"SCOPE 3 start: MAINT_STATUS {status:#x}, MAINT_CMD {seen:#x} (was {before:#x})")
        crl_cov.sample_soak("start refused for scope 3")
        crl_cov.sample_maint("refused for scope 3")

    def finish_command(self):
        env = self.env
        command, window, start = self.running
        self.running = None
        self.model.maint.complete()
        done = env.cycle
        problems = self.image.complete(lambda line: to_int(self.mem.data(line)))
        name = f"{OP_NAMES[command.op]} of {SCOPE_NAMES[command.scope]}"
        for line in problems[:1]:
            env.fail(f"{name} done at {done}: memory of {line:#x} holds no value the line had since the start")
        crl_cov.sample_maint_command(OP_NAMES[command.op], SCOPE_NAMES[command.scope])
        self.commands.append((command, start, done))
        self.trace(f"done {name}")
        self.sample_meets(command, start, done)

    def sample_meets(self, command, start, done):
        """Requests in flight while the walk was estimated to be at their set.

        The ports do not show the visit, so the walk is taken to cross its sets evenly from the
        start to DONE, each set getting an equal stretch of the run, widened by the time a request
        may spend in the request table and tag pipeline. A line command has its one set for the
        whole run.
        """
        first = bisect.bisect_left(self.accept_cycles, start - 4000)
        sets = self.build.sets
        met = set()
        for request in self.requests[first:]:
            if request.accept_cycle > done:
                break
            set_index = self.build.set_of(request.line)
            if command.scope == SCOPE_LINE:
                if set_index != command.set_index:
                    continue
                arrive, leave = start, done
            else:
                arrive = start + (done - start) * set_index / sets - MEET_MARGIN
                leave = start + (done - start) * (set_index + 1) / sets + MEET_MARGIN
            end = request.done_cycle if request.done_cycle is not None else done + 1
            if request.accept_cycle <= leave and end >= arrive:
                met.add(request.soak_kind)
        for kind in met:
            crl_cov.sample_soak_meet(OP_NAMES[command.op], SCOPE_NAMES[command.scope], kind)

    async def poll_command(self):
        env = self.env
        status = await self.read_reg(REG_MAINT_STATUS)
        command, _, start = self.running
        if status & STATUS_DONE:
            if status & STATUS_BUSY:
                env.fail(f"MAINT_STATUS {status:#x}, BUSY and DONE together")
            self.finish_command()
            await self.write_reg(REG_MAINT_STATUS, STATUS_DONE)
            seen = await self.read_reg(REG_MAINT_STATUS)
            if seen != self.model.read_reg(REG_MAINT_STATUS):
                env.fail(f"MAINT_STATUS {seen:#x} after DONE was cleared, model says "
                         f"{self.model.read_reg(REG_MAINT_STATUS):#x}")
            return
        if not status & STATUS_BUSY:
            env.fail(f"MAINT_STATUS {status:#x}, neither BUSY nor DONE while a command runs")
        if env.cycle - start > self.walk_limit():
            name = f"{OP_NAMES[command.op]} of {SCOPE_NAMES[command.scope]}"
            env.fail(f"{name} not done {self.walk_limit()} cycles after its start")

    async def registers(self):
        env = self.env
        rng = self.register_rng
        started = 0
        while not self.stop:
            knobs = self.knobs
            await ClockCycles(env.clock, rng.randrange(knobs["apb_gap_min"], knobs["apb_gap_max"]))
            if self.running is not None:
                await self.poll_command()
            choice = rng.random()
            if choice < knobs["setting_share"]:
                await self.change_setting()
            elif choice < knobs["start_share"] and self.running is None and started < knobs["commands"]:
                await self.start_command(*self.random_command())
                started += 1
            elif choice < knobs["refuse_share"] and self.running is not None:
                await self.refused_start()
            elif choice < knobs["scope3_share"] and self.running is None:
                await self.refused_scope()
            else:
                await self.poll_occupancy()
        while self.running is not None:
            await ClockCycles(env.clock, 50)
            await self.poll_command()

    async def wait_command(self):
        while self.running is not None:
            await ClockCycles(self.env.clock, 50)
            await self.poll_command()

    # Closing checks
    async def read_back(self):
        env = self.env
        env.up.set_backpressure(self.rng, 0)
        env.up.set_gaps(self.rng, 0)
        env.mem.set_backpressure(self.rng, 0)
        env.mem.fill_error_rate = 0.0
        env.mem.write_error_rate = 0.0
        for index, line in enumerate(sorted(self.every)):
            env.up.read(line, index % 16, user_bits())
            if index % 16 == 15:
                await env.drain()
        await env.drain()
        await env.quiesce()

    async def final_flush(self):
        env = self.env
        await self.start_command(OP_FLUSH, SCOPE_SLICE, 0)
        await self.wait_command()
        await env.quiesce()
        for line in sorted(self.every):
            held = to_int(self.mem.data(line))
            values = self.image.state(line).values
            if held not in values:
                closest = min(values, key=lambda item: bin(item ^ held).count("1"))
                env.fail(f"memory of {line:#x} after the closing flush is none of its {len(values)} values, "
                         f"nearest {first_difference(to_bytes(closest), to_bytes(held))}")
        for part in range(16):
            seen = await self.read_reg(PART_COUNTERS + PART_STRIDE * part + 0x10)
            if seen:
                env.fail(f"partition {part} occupancy {seen} after the closing slice flush")

    def check_write_backs(self):
        """Every full-line write to memory carries a value its line held at some time."""
        for cycle, line, data, strb in self.mem.write_log:
            if strb != FULL_STRB or line not in self.image.lines:
                continue
            if to_int(data) not in self.image.state(line).history:
                self.env.fail(f"memory write of {line:#x} at {cycle} carries a value the line never held")

    def check_write_order(self):
        """Writes of one line reach memory in the order of the versions they carry.

        Each write must carry a newer version than the one before it. Where a value stands for
        more than one version, the oldest that still keeps the order is taken.
        """
        last = {}
        for cycle, line, data, strb in self.mem.write_log:
            if line not in self.image.lines:
                continue
            self.ordered_writes += 1
            versions = self.image.memory_versions(line, to_int(data), strb, cycle)
            if not versions:
                self.env.fail(f"memory write of {line:#x} at {cycle} with strobes {strb:#018x} carries no version "
                              f"of the line accepted by then")
            before, before_cycle = last.get(line, (0, None))
            newer = [version for version in versions if version > before]
            if not newer:
                where = f"at {before_cycle}" if before_cycle is not None else "before the run"
                self.env.fail(f"memory write of {line:#x} at {cycle} carries version {max(versions)}, but version "
                              f"{before} reached memory {where}")
            last[line] = (min(newer), cycle)

    async def check_errors(self):
        env = self.env
        events = sorted(self.mem.error_events)
        status = await self.read_reg(REG_ERROR_STATUS)
        expected = 0
        if any(kind == 0 for _, kind, _ in events):
            expected |= 1
            crl_cov.sample_soak("write error")
        if any(kind == 1 for _, kind, _ in events):
            expected |= 2
            crl_cov.sample_soak("fill error")
        if status != expected:
            env.fail(f"ERROR_STATUS {status:#x}, the errors seen downstream give {expected:#x}")
        if events:
            low = await self.read_reg(REG_ERROR_ADDR_LO)
            high = await self.read_reg(REG_ERROR_ADDR_HI)
            address = high << 32 | low
            # The ports show when a beat was taken, not when it was recorded, so errors taken
            # within a few cycles of the first may be the one recorded.
            first = events[0][0]
            allowed = {line for cycle, _, line in events if cycle - first <= 4}
            if address not in allowed:
                env.fail(f"ERROR_ADDR {address:#x}, the first errors were {sorted(map(hex, allowed))}")
        await RisingEdge(env.clock)
        irq = env.dut.irq.value == 1
        if irq != bool(status & self.irq_enable & 0x3):
            env.fail(f"o_irq {int(irq)} with ERROR_STATUS {status:#x} and IRQ_ENABLE {self.irq_enable:#x}")


async def run(dut):
    knobs = read_knobs(Build(dut))
    soak = Soak(dut, knobs)
    env = soak.env
    await env.start()
    log = logging.getLogger("cocotb.soak")
    log.setLevel(logging.INFO)
    log.info("soak seed %d, %d requests", knobs["seed"], knobs["requests"])
    soak.build_pools()
    cocotb.start_soon(soak.count_ready())
    soak.irq_enable = soak.rng.choice((0x0, 0x3, 0x7))
    await soak.write_reg(REG_IRQ_ENABLE, soak.irq_enable)
    if soak.join:
        await soak.write_reg(PART_CONFIG + PART_STRIDE * JOIN_PART, JOIN_WAYS)
        await soak.write_reg(REG_JOIN_CTRL, JOIN_PART << 4 | 1)
        soak.join_enabled = True

    soak.outstanding = 16
    phases = cocotb.start_soon(soak.phases())
    registers = cocotb.start_soon(soak.registers())
    await soak.traffic()
    await env.drain()
    await registers
    phases.cancel()
    await env.quiesce()

    await soak.read_back()
    await soak.final_flush()
    soak.check_write_backs()
    soak.check_write_order()
    await soak.check_errors()
    if not env.sb.checked:
        env.fail("no read was checked")
    if not all(env.sb.retired.values()):
        env.fail(f"retire bound checked on {env.sb.retired[True]} primary and {env.sb.retired[False]} merged reads")
    log.info("%d reads, %d writes, %d commands, %d occupancy polls, %d memory reads, %d write-backs, "
             "worst wait after a fill %d ready cycles over %d primary and %d merged reads "
             "(%d behind a write left out), %d reads checked, %d memory writes ordered",
             env.sb.read_count, env.sb.write_count, len(soak.commands), soak.occupancy_polls, len(env.mem.read_log),
             len(env.mem.write_log), env.sb.worst_retire, env.sb.retired[True], env.sb.retired[False], env.sb.held,
             env.sb.checked, soak.ordered_writes)
    env.record("soak worst R wait after fill (ready cycles)", env.sb.worst_retire, RETIRE_BOUND,
               env.sb.worst_retire <= RETIRE_BOUND)
    if soak.trace_file is not None:
        soak.trace_file.close()
    env.finish()


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def test_soak(dut):
    await run(dut)
