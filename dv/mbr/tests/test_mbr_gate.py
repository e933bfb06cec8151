# Gate-level run of a regulator netlist, started from unknown values

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

PERIOD_NS = 4
RESET_CYCLES = 5
PARTS = 16
ID_W = 10
DATA_W = 512
STRB_W = DATA_W // 8
FULL_STRB = (1 << STRB_W) - 1
SLVERR = 2

REG_ID = 0x000
REG_CTRL = 0x008
REG_DEPTHS = 0x010
REG_ERR_STATUS = 0x020
REG_ERR_ID = 0x02C
REG_ERR_COUNT = 0x030
ID_VALUE = 0x4D42_5247
DEPTHS_VALUE = 4 | 4 << 8 | PARTS << 16

CONTROL_OUTPUTS = (
    "o_s_awready", "o_s_wready", "o_s_bvalid", "o_s_arready", "o_s_rvalid", "o_rd_credit", "o_wr_credit",
    "o_m_awvalid", "o_m_wvalid", "o_m_bready", "o_m_arvalid", "o_m_rready", "o_apb_pready", "o_irq",
)
# Valids and readies that the reset input holds low
GATED_OUTPUTS = (
    "o_s_awready", "o_s_wready", "o_s_bvalid", "o_s_arready", "o_s_rvalid", "o_m_awvalid", "o_m_wvalid",
    "o_m_bready", "o_m_arvalid", "o_m_rready", "o_apb_pready", "o_rd_credit", "o_wr_credit", "o_irq",
)
ADDRESS_FIELDS = ("addr", "len", "size", "burst", "lock", "cache", "prot", "qos", "user")
PAYLOADS = {
    "o_s_bvalid": ("o_s_bid", "o_s_bresp"),
    "o_s_rvalid": ("o_s_rid", "o_s_rdata", "o_s_rresp", "o_s_rlast"),
    "o_m_awvalid": ["o_m_awid"] + [f"o_m_aw{field}" for field in ADDRESS_FIELDS],
    "o_m_arvalid": ["o_m_arid"] + [f"o_m_ar{field}" for field in ADDRESS_FIELDS],
    "o_m_wvalid": ("o_m_wdata", "o_m_wstrb", "o_m_wlast"),
    "o_apb_pready": ("o_apb_prdata", "o_apb_pslverr"),
}


def request(ident, addr, part, length=0, data=0, strb=FULL_STRB):
    return {"id": ident, "addr": addr, "len": length, "size": 6, "burst": 1, "lock": 0, "cache": 3,
            "prot": 0, "qos": part & 7, "user": part, "data": data, "strb": strb}


class Bench:
    """Drives every input at the falling edge and reads the handshakes of the next rising edge."""

    def __init__(self, dut):
        self.dut = dut
        self.errors = []
        self.cycle = 0
        self.in_reset = True
        self.aw_queue = []
        self.w_queue = []
        self.ar_queue = []
        self.apb_queue = []
        self.apb_phase = None
        self.apb_results = []
        self.b_seen = []
        self.r_seen = []
        self.rd_credits = [0] * PARTS
        self.wr_credits = [0] * PARTS
        # Controller: AR, AW and W in arrival order, memory and responses to send
        self.ctrl_ar = []
        self.ctrl_aw = []
        self.ctrl_w = []
        self.memory = {}
        self.r_out = []
        self.b_out = []
        self.requests_seen = []
        self.controller_ready = {"i_m_awready": 1, "i_m_wready": 1, "i_m_arready": 1}
        self.rng = random.Random(7)

    def error(self, message):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {message}")

    def value(self, name):
        return getattr(self.dut, name).value

    def integer(self, name):
        value = self.value(name)
        return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)

    def set(self, name, value):
        getattr(self.dut, name).value = value

    def drive_idle(self):
        for prefix in ("i_s_aw", "i_s_ar"):
            self.set(f"{prefix}valid", 0)
            self.set(f"{prefix}id", 0)
            for field in ADDRESS_FIELDS:
                self.set(f"{prefix}{field}", 0)
        for name in ("i_s_wvalid", "i_s_wdata", "i_s_wstrb", "i_s_wlast", "i_m_bvalid", "i_m_bid", "i_m_bresp",
                     "i_m_rvalid", "i_m_rid", "i_m_rdata", "i_m_rresp", "i_apb_psel", "i_apb_penable",
                     "i_apb_pwrite", "i_apb_paddr", "i_apb_pwdata", "i_apb_pstrb", "i_apb_pprot"):
            self.set(name, 0)
        self.set("i_m_rlast", 1)
        for name in ("i_s_bready", "i_s_rready", "i_m_awready", "i_m_wready", "i_m_arready"):
            self.set(name, 1)

    def drive_address(self, prefix, queue):
        if queue:
            item = queue[0]
            self.set(f"{prefix}valid", 1)
            self.set(f"{prefix}id", item["id"])
            for field in ADDRESS_FIELDS:
                self.set(f"{prefix}{field}", item[field])
        else:
            self.set(f"{prefix}valid", 0)

    def drive(self):
        self.drive_address("i_s_aw", self.aw_queue)
        self.drive_address("i_s_ar", self.ar_queue)
        self.set("i_s_wvalid", int(bool(self.w_queue)))
        if self.w_queue:
            self.set("i_s_wdata", self.w_queue[0]["data"])
            self.set("i_s_wstrb", self.w_queue[0]["strb"])
            self.set("i_s_wlast", 1)

        # The controller's readies drop now and then, and its responses wait a random time
        for name in self.controller_ready:
            self.controller_ready[name] = int(self.rng.random() < 0.8)
            self.set(name, self.controller_ready[name])
        self.set("i_m_rvalid", int(bool(self.r_out)))
        if self.r_out:
            ident, data, resp = self.r_out[0]
            self.set("i_m_rid", ident)
            self.set("i_m_rdata", data)
            self.set("i_m_rresp", resp)
        self.set("i_m_bvalid", int(bool(self.b_out)))
        if self.b_out:
            self.set("i_m_bid", self.b_out[0][0])
            self.set("i_m_bresp", self.b_out[0][1])

        # APB: setup phase, then access phase
        if self.apb_phase is None and self.apb_queue:
            self.apb_phase = "setup"
        elif self.apb_phase == "setup":
            self.apb_phase = "access"
        if self.apb_phase is not None:
            write, addr, data = self.apb_queue[0]
            self.set("i_apb_psel", 1)
            self.set("i_apb_penable", int(self.apb_phase == "access"))
            self.set("i_apb_pwrite", int(write))
            self.set("i_apb_paddr", addr)
            self.set("i_apb_pwdata", data)
            self.set("i_apb_pstrb", 0xF)
        else:
            self.set("i_apb_psel", 0)
            self.set("i_apb_penable", 0)

    def check_known(self):
        names = list(CONTROL_OUTPUTS)
        for valid, payload in PAYLOADS.items():
            if self.value(valid).is_resolvable and self.integer(valid):
                names += payload
        unknown = [name for name in names if not self.value(name).is_resolvable]
        if unknown:
            self.error(f"unknown outputs: {', '.join(unknown)}")
        return not unknown

    def handshakes(self):
        """Transfers at the coming rising edge, from the inputs driven and the outputs now."""
        if self.aw_queue and self.integer("o_s_awready"):
            self.aw_queue.pop(0)
        if self.ar_queue and self.integer("o_s_arready"):
            self.ar_queue.pop(0)
        if self.w_queue and self.integer("o_s_wready"):
            self.w_queue.pop(0)
        if self.integer("o_s_bvalid"):
            self.b_seen.append((self.integer("o_s_bid"), self.integer("o_s_bresp")))
        if self.integer("o_s_rvalid"):
            self.r_seen.append((self.integer("o_s_rid"), self.integer("o_s_rdata"), self.integer("o_s_rresp"),
                                self.integer("o_s_rlast")))
        for part in range(PARTS):
            self.rd_credits[part] += self.integer("o_rd_credit") >> part & 1
            self.wr_credits[part] += self.integer("o_wr_credit") >> part & 1

        # Controller
        if self.integer("o_m_arvalid") and self.controller_ready["i_m_arready"]:
            self.ctrl_ar.append(self.address_seen("o_m_ar"))
        if self.integer("o_m_awvalid") and self.controller_ready["i_m_awready"]:
            self.ctrl_aw.append(self.address_seen("o_m_aw"))
        if self.integer("o_m_wvalid") and self.controller_ready["i_m_wready"]:
            if not self.integer("o_m_wlast"):
                self.error("WLAST low on a controller beat")
            self.ctrl_w.append((self.integer("o_m_wdata"), self.integer("o_m_wstrb")))
        if self.r_out and self.integer("o_m_rready"):
            self.r_out.pop(0)
        if self.b_out and self.integer("o_m_bready"):
            self.b_out.pop(0)

        if self.apb_phase == "access" and self.integer("o_apb_pready"):
            _, addr, _ = self.apb_queue.pop(0)
            self.apb_results.append((addr, self.integer("o_apb_prdata"), self.integer("o_apb_pslverr")))
            self.apb_phase = None

    def address_seen(self, prefix):
        seen = {field: self.integer(f"{prefix}{field}") for field in ADDRESS_FIELDS}
        seen["id"] = self.integer(f"{prefix}id")
        return seen

    def controller(self):
        """Answers each request in the cycle after it arrived, a write once its beat is there too."""
        while self.ctrl_ar:
            seen = self.ctrl_ar.pop(0)
            self.r_out.append((seen["id"], self.memory.get(seen["addr"], 0), 0))
            self.requests_seen.append(("r", seen))
        while self.ctrl_aw and self.ctrl_w:
            seen = self.ctrl_aw.pop(0)
            data, strb = self.ctrl_w.pop(0)
            old = self.memory.get(seen["addr"], 0)
            mask = sum(0xFF << 8 * byte for byte in range(STRB_W) if strb >> byte & 1)
            self.memory[seen["addr"]] = (old & ~mask) | (data & mask)
            self.b_out.append((seen["id"], 0))
            self.requests_seen.append(("w", seen))

    async def run(self):
        self.set("i_rst_n", 0)
        self.drive_idle()
        while True:
            await FallingEdge(self.dut.i_clk)
            self.cycle += 1
            if self.cycle == RESET_CYCLES:
                self.set("i_rst_n", 1)
                self.in_reset = False
            if self.in_reset:
                # The gated valids and readies are low from the first cycle of reset
                if self.cycle > 1:
                    high = [name for name in GATED_OUTPUTS
                            if not self.value(name).is_resolvable or self.integer(name)]
                    if high:
                        self.error(f"outputs not low in reset: {', '.join(high)}")
                continue
            self.controller()
            self.drive()
            if self.check_known():
                self.handshakes()


async def wait_for(bench, condition, cycles, what):
    for _ in range(cycles):
        if condition():
            return
        await FallingEdge(bench.dut.i_clk)
    bench.error(f"timed out waiting for {what}")


async def apb(bench, addr, write=False, data=0):
    count = len(bench.apb_results)
    bench.apb_queue.append((write, addr, data))
    await wait_for(bench, lambda: len(bench.apb_results) > count, 20, f"APB access to {addr:#05x}")
    return bench.apb_results[count] if len(bench.apb_results) > count else (addr, None, None)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_gate_reset_and_traffic(dut):
    cocotb.start_soon(Clock(dut.i_clk, PERIOD_NS, unit="ns").start(start_high=False))
    bench = Bench(dut)
    cocotb.start_soon(bench.run())
    await wait_for(bench, lambda: not bench.in_reset, 20, "the end of reset")
    rng = random.Random(11)

    # Registers after reset
    for addr, expected in ((REG_ID, ID_VALUE), (REG_CTRL, 1), (REG_DEPTHS, DEPTHS_VALUE), (REG_ERR_COUNT, 0)):
        _, data, slverr = await apb(bench, addr)
        if data != expected or slverr != 0:
            bench.error(f"register {addr:#05x} read {data} (PSLVERR {slverr}), expected {expected:#x}")

    # Six writes on five partitions, two of them with one ID in partition 3, and their responses
    writes = []
    for index, part in enumerate((0, 3, 3, 7, 12, 15)):
        ident = 0x2A5 if part == 3 else 0x100 + index
        data = rng.getrandbits(DATA_W)
        strb = FULL_STRB if index % 2 == 0 else rng.getrandbits(STRB_W) | 1
        writes.append(request(ident, part << 24 | index << 6, part, data=data, strb=strb))
    bench.aw_queue += writes
    bench.w_queue += writes
    await wait_for(bench, lambda: len(bench.b_seen) == len(writes), 200, "the write responses")
    expected_b = sorted((item["id"], 0) for item in writes)
    if sorted(bench.b_seen) != expected_b:
        bench.error(f"write responses {bench.b_seen}, expected {expected_b}")

    # Reads of the same addresses return the written bytes
    reads = [request(0x300 + index, item["addr"], item["user"]) for index, item in enumerate(writes)]
    bench.ar_queue += reads
    await wait_for(bench, lambda: len(bench.r_seen) == len(reads), 200, "the read data")
    for item, written in zip(reads, writes):
        mask = sum(0xFF << 8 * byte for byte in range(STRB_W) if written["strb"] >> byte & 1)
        beats = [beat for beat in bench.r_seen if beat[0] == item["id"]]
        if beats != [(item["id"], written["data"] & mask, 0, 1)]:
            bench.error(f"read ID {item['id']:#x} returned {len(beats)} beats, not the written data")

    # Every request reached the controller unchanged
    sent = [("w", item) for item in writes] + [("r", item) for item in reads]
    for kind, item in sent:
        fields = {field: item[field] for field in ADDRESS_FIELDS + ("id",)}
        if (kind, fields) not in bench.requests_seen:
            bench.error(f"{kind} request ID {item['id']:#x} did not reach the controller unchanged")

    # A read burst is answered by the regulator with two SLVERR beats and is recorded
    burst = request(0x155, 0x40, 9, length=1)
    bench.ar_queue.append(burst)
    before = len(bench.r_seen)
    await wait_for(bench, lambda: len(bench.r_seen) == before + 2, 100, "the burst's error beats")
    expected_r = [(burst["id"], 0, SLVERR, 0), (burst["id"], 0, SLVERR, 1)]
    if bench.r_seen[before:] != expected_r:
        bench.error(f"burst answered with {bench.r_seen[before:]}")
    for addr, expected in ((REG_ERR_STATUS, 1), (REG_ERR_ID, burst["id"]), (REG_ERR_COUNT, 1)):
        _, data, slverr = await apb(bench, addr)
        if data != expected or slverr != 0:
            bench.error(f"register {addr:#05x} read {data} (PSLVERR {slverr}), expected {expected:#x}")

    # One credit for every freed entry
    for part in range(PARTS):
        expected_rd = sum(item["user"] == part for item in reads + [burst])
        expected_wr = sum(item["user"] == part for item in writes)
        if (bench.rd_credits[part], bench.wr_credits[part]) != (expected_rd, expected_wr):
            bench.error(f"partition {part}: {bench.rd_credits[part]} read and {bench.wr_credits[part]} write "
                        f"credits, expected {expected_rd} and {expected_wr}")

    # Quiet cycles, with every control output still known
    for _ in range(16):
        await FallingEdge(dut.i_clk)
    if bench.errors:
        raise AssertionError("; ".join(bench.errors))
    dut._log.info("%d cycles, %d writes and %d reads checked", bench.cycle, len(writes), len(reads) + 1)
