"""Context cache unit test: random lock, write, peek, pin, create and flush traffic."""

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))

from ctx_model import (  # noqa: E402
    AH_REQ,
    AH_RSP,
    CFG,
    CQC,
    CTX_REQ,
    CTX_RSP,
    DmaModel,
    HostMemory,
    pack,
    qp_set,
    unpack,
)

CTX_ENTRIES = int(os.environ.get("CPS_CTX_ENTRIES", "32"))
LOCK_HIT_CYCLES = 6
PEEK_HIT_CYCLES = 5
SEED = int(os.environ.get("CPS_SEED", "7"))

QPC_BASE = 0x1000_0000
CQC_BASE = 0x2000_0000
SRQC_BASE = 0x3000_0000
AH_BASE = 0x4000_0000
QP_LIMIT = 4000

OP_LOCK, OP_WRITE_UNLOCK, OP_UNLOCK, OP_PEEK, OP_PIN, OP_UNPIN, OP_CREATE, OP_FLUSH, OP_WRITE = \
    range(9)
KIND_QP, KIND_CQ, KIND_SRQ, KIND_AH = range(4)
ST_OK, ST_NOPIN, ST_BADNUM, ST_MISS = range(4)

PORTS = ["dbc", "sch", "rsp", "rqc", "cqe", "rxp"]
BANK_MASK = (1 << 256) - 1
AH_KEPT_MASK = (1 << 199) - 1


def ctx_addr(kind, num):
    if kind == KIND_QP:
        return QPC_BASE + num * 128
    if kind == KIND_CQ:
        return CQC_BASE + num * 32
    return SRQC_BASE + num * 32


def ctx_len(kind):
    return 96 if kind == KIND_QP else 32


class Reference:
    """Last value written to every context, with the history a peek may see."""

    def __init__(self, mem):
        self.mem = mem
        self.value = {}
        self.history = {}
        self.writes = {}

    def get(self, ctx):
        if ctx not in self.value:
            kind, num = ctx
            raw = self.mem.read(ctx_addr(kind, num), ctx_len(kind))
            self.value[ctx] = int.from_bytes(raw, "little")
            banks = 3 if kind == KIND_QP else 1
            self.history[ctx] = [[(0, self.bank(ctx, b))] for b in range(banks)]
            self.writes[ctx] = 0
        return self.value[ctx]

    def bank(self, ctx, b):
        return (self.value[ctx] >> (256 * b)) & BANK_MASK

    def write(self, ctx, banks, data, now):
        self.get(ctx)
        value = self.value[ctx]
        for b in range(len(self.history[ctx])):
            if banks >> b & 1:
                value &= ~(BANK_MASK << (256 * b))
                value |= ((data >> (256 * b)) & BANK_MASK) << (256 * b)
        self.value[ctx] = value
        for b in range(len(self.history[ctx])):
            if banks >> b & 1:
                self.history[ctx][b].append((now, self.bank(ctx, b)))
        self.writes[ctx] += 1

    def allowed(self, ctx, b, start, end):
        """Bank values held at some time in [start, end]."""
        hist = self.history[ctx][b]
        seen = set()
        before = hist[0][1]
        for t, v in hist:
            if t <= start:
                before = v
            elif t <= end:
                seen.add(v)
        seen.add(before)
        return seen


class Port:
    def __init__(self, index, name):
        self.index = index
        self.name = name
        self.req = None  # request being presented
        self.waiting = None  # request accepted, response due
        self.accept_time = 0
        self.held = None  # (ctx, line)
        self.hold_until = 0
        self.script = []  # queued requests for the final phase
        self.done = 0


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.now = 0
        self.mem = HostMemory(seed=SEED)
        self.ref = Reference(self.mem)
        self.ports = [Port(i, n) for i, n in enumerate(PORTS)]
        self.holders = {}  # ctx -> port index
        self.line_holders = {}  # line -> port index
        self.pinned = set()
        self.set_count = CTX_ENTRIES // 4
        self.errors = []
        self.stats = {"lock": 0, "peek": 0, "peek_miss": 0, "pin": 0, "nopin": 0, "create": 0, "flush": 0,
                      "badnum": 0, "ah": 0, "ah_flush": 0}
        self.random_phase = True
        self.touched = set()
        self.dma = DmaModel(self.mem, rng, self.check_read, self.check_write)
        # Number ranges: QPs alias onto few sets
        qp_count = CTX_ENTRIES * 3  # four times the QP lines
        self.qp_nums = list(range(qp_count))
        hot_sets = {0, 1}
        self.hot_qps = [n for n in range(2000) if qp_set(n, self.set_count) in hot_sets][:24]
        self.pin_qps = self.hot_qps[:8] + [n for n in self.qp_nums if n % 7 == 3][:6]
        self.no_flush_qps = set(self.pin_qps)
        self.cq_nums = list(range(CTX_ENTRIES // 2))
        self.ah_nums = list(range(40))
        self.ah_history = {}
        self.ah_pending = [None, None]
        self.failing = set()  # contexts whose fill the host fails
        self.err_ready = 1
        self.err_notes = []  # (kind, num) taken by the completion unit
        self.drivers = []  # streams of the directed tests

    # -------------------------------------------------------------------------
    def fail(self, msg):
        self.errors.append(f"cycle {self.now}: {msg}")

    def check_read(self, addr, length):
        if QPC_BASE <= addr < CQC_BASE:
            qpn = (addr - QPC_BASE) // 128
            if qpn in self.pinned:
                self.fail(f"fill read of pinned QP {qpn}: the line was evicted")
            if length != 96 or addr % 128:
                self.fail(f"bad QP fill read {addr:#x} len {length}")
        elif addr >= AH_BASE:
            if length != 32 or addr % 32:
                self.fail(f"bad AH fill read {addr:#x} len {length}")
        elif length != 32 or addr % 32:
            self.fail(f"bad CQ/SRQ fill read {addr:#x} len {length}")

    def check_write(self, addr, length, cookie):
        if QPC_BASE <= addr < CQC_BASE:
            qpn = (addr - QPC_BASE) // 128
            if qpn in self.pinned:
                self.fail(f"write-back of pinned QP {qpn}")
            if length != 96:
                self.fail(f"QP write-back of {length} bytes")
        elif addr >= AH_BASE:
            self.fail("write into the address-handle table")
        elif length != 32:
            self.fail(f"CQ/SRQ write-back of {length} bytes")

    # -------------------------------------------------------------------------
    def pick_qp(self):
        if self.rng.random() < 0.5:
            return self.rng.choice(self.hot_qps)
        return self.rng.choice(self.qp_nums)

    def pick_ctx(self, port):
        r = self.rng.random()
        if port.name == "cqe":
            return (KIND_CQ, self.rng.choice(self.cq_nums))
        if port.name in ("dbc", "rsp") and r < 0.3:
            return (self.rng.choice([KIND_CQ, KIND_SRQ]), self.rng.choice(self.cq_nums))
        return (KIND_QP, self.pick_qp())

    def new_request(self, port):
        rng = self.rng
        if port.held is not None:
            ctx, line = port.held
            if rng.random() < 0.75:
                banks = rng.randrange(1, 8) if ctx[0] == KIND_QP else 1
                data = rng.getrandbits(768)
                return dict(op=OP_WRITE_UNLOCK, kind=ctx[0], num=ctx[1], line=line,
                            wr_banks=banks, wdata=data)
            return dict(op=OP_UNLOCK, kind=ctx[0], num=ctx[1], line=line, wr_banks=0, wdata=0)
        r = rng.random()
        if port.name == "rxp" or (port.name == "rsp" and r < 0.1):
            return dict(op=OP_PEEK, kind=KIND_QP, num=self.pick_qp(), line=0, wr_banks=0, wdata=0)
        if r < 0.03:
            return dict(op=OP_LOCK, kind=KIND_QP, num=QP_LIMIT + rng.randrange(100), line=0,
                        wr_banks=0, wdata=0)
        if port.name == "sch" and r < 0.35:
            op = OP_PIN if rng.random() < 0.6 else OP_UNPIN
            return dict(op=op, kind=KIND_QP, num=rng.choice(self.pin_qps), line=0, wr_banks=0,
                        wdata=0)
        if port.name == "dbc" and r < 0.15:
            ctx = self.pick_ctx(port)
            return dict(op=OP_CREATE, kind=ctx[0], num=ctx[1], line=0, wr_banks=7,
                        wdata=rng.getrandbits(768 if ctx[0] == KIND_QP else 256))
        if port.name == "dbc" and r < 0.30:
            ctx = self.pick_ctx(port)
            if ctx[0] == KIND_QP and ctx[1] in self.no_flush_qps:
                ctx = (KIND_CQ, ctx[1] % len(self.cq_nums))
            return dict(op=OP_FLUSH, kind=ctx[0], num=ctx[1], line=0, wr_banks=0, wdata=0)
        if port.name == "dbc" and r < 0.34:
            ahn = rng.choice(self.ah_nums)
            new = rng.getrandbits(256)
            addr = AH_BASE + ahn * 32
            old = int.from_bytes(self.mem.read(addr, 32), "little")
            self.mem.write(addr, new.to_bytes(32, "little"))
            hist = self.ah_history.setdefault(ahn, [(0, old)])
            hist.append((self.now, new))
            return dict(op=OP_FLUSH, kind=KIND_AH, num=ahn, line=0, wr_banks=0, wdata=0)
        ctx = self.pick_ctx(port)
        return dict(op=OP_LOCK, kind=ctx[0], num=ctx[1], line=0, wr_banks=0, wdata=0)

    # -------------------------------------------------------------------------
    def on_accept(self, port, req):
        """Request taken by the cache."""
        port.waiting = req
        port.accept_time = self.now
        op = req["op"]
        if op in (OP_WRITE_UNLOCK, OP_UNLOCK):
            if port.held is None:
                self.fail(f"{port.name} unlock while holding nothing")
                return
            ctx, line = port.held
            if op == OP_WRITE_UNLOCK:
                self.ref.write(ctx, req["wr_banks"], req["wdata"], self.now)
            del self.holders[ctx]
            del self.line_holders[line]
            port.held = None
        elif op == OP_CREATE:
            ctx = (req["kind"], req["num"])
            if req["num"] < QP_LIMIT or req["kind"] != KIND_QP:
                self.ref.write(ctx, 7, req["wdata"], self.now)
                self.touched.add(ctx)
                self.stats["create"] += 1
            if ctx in self.holders:
                self.fail(f"create of {ctx} taken while port {self.holders[ctx]} holds it")
        elif op == OP_FLUSH and req["kind"] != KIND_AH:
            ctx = (req["kind"], req["num"])
            self.ref.get(ctx)
            req["writes_at_start"] = self.ref.writes[ctx]

    def on_response(self, port, rsp):
        req = port.waiting
        port.waiting = None
        port.done += 1
        op = req["op"]
        ctx = (req["kind"], req["num"])
        # A reply that found no line names line 0
        if (rsp["status"] != ST_OK or (op == OP_FLUSH and req["kind"] == KIND_AH)) and rsp["line"]:
            self.fail(f"{port.name} op {op} on {ctx} status {rsp['status']} names line {rsp['line']}")
        if op in (OP_LOCK, OP_PEEK, OP_PIN, OP_UNPIN, OP_CREATE, OP_FLUSH) and \
                req["kind"] == KIND_QP and req["num"] >= QP_LIMIT:
            if rsp["status"] != ST_BADNUM:
                self.fail(f"{port.name} op {op} on QP {req['num']} past the limit: status "
                          f"{rsp['status']}")
            self.stats["badnum"] += 1
            return
        if op == OP_LOCK:
            self.stats["lock"] += 1
            if rsp["status"] != ST_OK:
                self.fail(f"{port.name} lock {ctx} status {rsp['status']}")
                return
            line = rsp["line"]
            if ctx in self.holders:
                self.fail(f"{port.name} got {ctx} held by {PORTS[self.holders[ctx]]}")
            if line in self.line_holders:
                self.fail(f"{port.name} got line {line} held by {PORTS[self.line_holders[line]]}")
            expect = self.ref.get(ctx)
            got = rsp["rdata"]
            if ctx in self.failing:
                # A failed fill is taken as zeros, and a CQ as in error
                expect = pack(CQC, dict(in_error=1)) if ctx[0] == KIND_CQ else 0
            if got != expect:
                self.fail(f"{port.name} lock {ctx} data mismatch: got {got:#x} expected {expect:#x}")
            if kind_is_qp(ctx) and not line < CTX_ENTRIES * 3 // 4:
                self.fail(f"QP line {line} outside the QP part")
            if not kind_is_qp(ctx) and not line >= CTX_ENTRIES * 3 // 4:
                self.fail(f"CQ/SRQ line {line} outside its part")
            self.holders[ctx] = port.index
            self.line_holders[line] = port.index
            port.held = (ctx, line)
            port.hold_until = self.now + self.rng.choice([0, 0, 1, 3, 8, 20])
            self.touched.add(ctx)
        elif op == OP_PEEK:
            self.stats["peek"] += 1
            # The responder's port answers a peek that finds no valid line at once
            if port.name == "rsp" and rsp["status"] == ST_MISS:
                self.stats["peek_miss"] += 1
                return
            if rsp["status"] != ST_OK:
                self.fail(f"peek {ctx} status {rsp['status']}")
                return
            self.ref.get(ctx)
            for b in range(3):
                got = (rsp["rdata"] >> (256 * b)) & BANK_MASK
                if got not in self.ref.allowed(ctx, b, port.accept_time, self.now):
                    self.fail(f"peek {ctx} bank {b} returned a value it never held")
            self.touched.add(ctx)
        elif op == OP_PIN:
            s = qp_set(req["num"], self.set_count)
            others = [q for q in self.pinned if qp_set(q, self.set_count) == s and q != req["num"]]
            expect_ok = req["num"] in self.pinned or len(others) < 2
            if expect_ok and rsp["status"] == ST_OK:
                self.pinned.add(req["num"])
                self.stats["pin"] += 1
                self.touched.add(ctx)
            elif not expect_ok and rsp["status"] == ST_NOPIN:
                self.stats["nopin"] += 1
            else:
                self.fail(f"pin {req['num']} (set {s}, pinned {sorted(others)}) status "
                          f"{rsp['status']}")
            # A pin takes no lock, so like a peek it may see a holder's write land
            if rsp["status"] == ST_OK:
                self.ref.get(ctx)
                for b in range(3):
                    got = (rsp["rdata"] >> (256 * b)) & BANK_MASK
                    if got not in self.ref.allowed(ctx, b, port.accept_time, self.now):
                        self.fail(f"pin {ctx} bank {b} returned a value it never held")
        elif op == OP_UNPIN:
            if rsp["status"] != ST_OK:
                self.fail(f"unpin status {rsp['status']}")
            self.pinned.discard(req["num"])
        elif op == OP_FLUSH:
            self.stats["flush"] += 1
            if rsp["status"] != ST_OK:
                self.fail(f"flush {ctx} status {rsp['status']}")
            if req["kind"] == KIND_AH:
                self.stats["ah_flush"] += 1
                hist = self.ah_history[req["num"]]
                hist.append((self.now, "flushed"))
                return
            if self.ref.writes[ctx] == req["writes_at_start"]:
                host = int.from_bytes(self.mem.read(ctx_addr(*ctx), ctx_len(ctx[0])), "little")
                if host != self.ref.get(ctx):
                    self.fail(f"flush {ctx}: host memory does not hold the last value written")

    # -------------------------------------------------------------------------
    def drive_ports(self):
        dut = self.dut
        for port in self.ports:
            if port.req is None and port.waiting is None and self.now >= port.hold_until:
                if port.script:
                    port.req = port.script.pop(0)
                    # A scripted unlock names the line its lock was given
                    if port.req["op"] in (OP_WRITE_UNLOCK, OP_UNLOCK) and port.held is not None:
                        port.req = dict(port.req, line=port.held[1])
                elif port.held is not None or self.random_phase:
                    port.req = self.new_request(port)
            valid_sig = getattr(dut, f"{port.name}_ctx_req_valid_i")
            if port.req is not None:
                valid_sig.value = 1
                getattr(dut, f"{port.name}_ctx_req_i").value = pack(CTX_REQ, port.req)
            else:
                valid_sig.value = 0

    def sample_ports(self):
        dut = self.dut
        for port in self.ports:
            ready = int(getattr(dut, f"{port.name}_ctx_req_ready_o").value)
            rsp_valid = int(getattr(dut, f"ctx_{port.name}_rsp_valid_o").value)
            if rsp_valid:
                if port.waiting is None:
                    self.fail(f"{port.name} response without an outstanding request")
                else:
                    rsp = unpack(CTX_RSP, int(getattr(dut, f"ctx_{port.name}_rsp_o").value))
                    self.on_response(port, rsp)
            if port.req is not None and ready:
                req = port.req
                port.req = None
                self.on_accept(port, req)

    def drive_ah(self):
        dut = self.dut
        for i, name in enumerate(["sch", "rsp"]):
            pend = self.ah_pending[i]
            if pend is None and self.random_phase and self.rng.random() < 0.3:
                pend = dict(ahn=self.rng.choice(self.ah_nums), accepted=False)
                self.ah_pending[i] = pend
            valid_sig = getattr(dut, f"{name}_ctx_ah_req_valid_i")
            if pend is not None and not pend["accepted"]:
                valid_sig.value = 1
                getattr(dut, f"{name}_ctx_ah_req_i").value = pack(AH_REQ, {"ahn": pend["ahn"]})
            else:
                valid_sig.value = 0

    def sample_ah(self):
        dut = self.dut
        for i, name in enumerate(["sch", "rsp"]):
            pend = self.ah_pending[i]
            if int(getattr(dut, f"ctx_{name}_ah_rsp_valid_o").value):
                rsp = unpack(AH_RSP, int(getattr(dut, f"ctx_{name}_ah_rsp_o").value))
                if pend is None or not pend["accepted"]:
                    self.fail(f"{name} AH response without a request")
                else:
                    self.check_ah(pend, rsp)
                    self.ah_pending[i] = pend = None
            if pend is not None and not pend["accepted"] and int(
                    getattr(dut, f"{name}_ctx_ah_req_ready_o").value):
                pend["accepted"] = True
                pend["time"] = self.now

    def check_ah(self, pend, rsp):
        self.stats["ah"] += 1
        ahn = pend["ahn"]
        if rsp["bad"]:
            self.fail(f"AH {ahn} answered bad")
        got = rsp["ah"]
        if got >> 199:
            self.fail(f"AH {ahn} reserved bits not zero")
        hist = self.ah_history.get(ahn)
        current = int.from_bytes(self.mem.read(AH_BASE + ahn * 32, 32), "little")
        allowed = {current & AH_KEPT_MASK}
        if hist:
            # Values written but not yet flushed when the request was taken may still show
            last_flush = max((t for t, v in hist if v == "flushed" and t <= pend["time"]),
                             default=-1)
            values = [v for t, v in hist if v != "flushed"]
            times = [t for t, v in hist if v != "flushed"]
            for k, v in enumerate(values):
                superseded = times[k + 1] if k + 1 < len(times) else None
                if superseded is None or superseded > last_flush:
                    allowed.add(v & AH_KEPT_MASK)
        if got not in allowed:
            self.fail(f"AH {ahn} returned {got:#x}, not a value it held since its last flush")

    # -------------------------------------------------------------------------
    async def step(self):
        # Drive after the falling edge, then sample what the next rising edge will take
        await FallingEdge(self.dut.clk)
        self.now += 1
        self.drive_ports()
        for driver in self.drivers:
            driver.drive()
        self.drive_ah()
        self.dma.drive(self.dut, self.now)
        self.dut.ctx_cqe_err_ready_i.value = self.err_ready
        await ReadOnly()
        if self.err_ready and int(self.dut.ctx_cqe_err_valid_o.value):
            note = int(self.dut.ctx_cqe_err_o.value)
            self.err_notes.append((note >> 16, note & 0xffff))
        self.sample_ports()
        for driver in self.drivers:
            driver.sample()
        self.sample_ah()
        self.dma.sample(self.dut, self.now)
        if self.dma.errors:
            self.errors += self.dma.errors
            self.dma.errors = []

    def report(self):
        lines = [f"stats {self.stats} reads {self.dma.reads} writes {self.dma.writes}"]
        for p in self.ports:
            lines.append(f"{p.name}: req {p.req and {k: v for k, v in p.req.items() if k != 'wdata'}} "
                         f"waiting {p.waiting and {k: v for k, v in p.waiting.items() if k != 'wdata'}} acc {p.accept_time} held {p.held} done {p.done}")
        return "\n".join(lines)

    def idle(self):
        return all(p.req is None and p.waiting is None and p.held is None and not p.script
                   for p in self.ports) and all(a is None for a in self.ah_pending)


def kind_is_qp(ctx):
    return ctx[0] == KIND_QP


async def reset(dut):
    dut.rst_n.value = 0
    for name in PORTS:
        getattr(dut, f"{name}_ctx_req_valid_i").value = 0
        getattr(dut, f"{name}_ctx_req_i").value = 0
    for name in ["sch", "rsp"]:
        getattr(dut, f"{name}_ctx_ah_req_valid_i").value = 0
        getattr(dut, f"{name}_ctx_ah_req_i").value = 0
    dut.ctx_dma_rd_req_ready_i.value = 0
    dut.dma_rd_rsp_valid_i.value = 0
    dut.dma_rd_rsp_i.value = 0
    dut.ctx_dma_wr_req_ready_i.value = 0
    dut.ctx_dma_wr_beat_ready_i.value = 0
    dut.dma_ctx_wr_done_i.value = 0
    dut.dma_ctx_wr_done_cookie_i.value = 0
    dut.dma_ctx_wr_done_error_i.value = 0
    dut.ctx_cqe_err_ready_i.value = 1
    dut.rsp_ctx_rsp_room_i.value = 1
    dut.dbc_cfg_i.value = pack(CFG, dict(qp_limit=QP_LIMIT, qpc_base=QPC_BASE, cqc_base=CQC_BASE,
                                         srqc_base=SRQC_BASE, ah_base=AH_BASE, enable=1))
    for _ in range(5):
        await FallingEdge(dut.clk)
        for name in PORTS:
            if int(getattr(dut, f"{name}_ctx_req_ready_o").value):
                raise AssertionError(f"{name} ready high in reset")
    dut.rst_n.value = 1


@cocotb.test()
async def random_traffic(dut):
    """Random traffic from all six ports against a Python host memory."""
    rng = random.Random(SEED)
    cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start())
    await reset(dut)
    bench = Bench(dut, rng)

    random_cycles = 30000
    watchdog = 60000
    while bench.now < random_cycles:
        await bench.step()
        assert not bench.errors, "\n".join(bench.errors[:10])

    # Drain, unpin everything, then flush every context touched
    bench.random_phase = False
    while not bench.idle():
        await bench.step()
        assert bench.now < watchdog, "watchdog: ports did not drain\n" + bench.report()
        assert not bench.errors, "\n".join(bench.errors[:10])
    sch = bench.ports[1]
    for q in sorted(bench.pinned):
        sch.script.append(dict(op=OP_UNPIN, kind=KIND_QP, num=q, line=0, wr_banks=0, wdata=0))
    while not bench.idle():
        await bench.step()
        assert bench.now < watchdog, "watchdog: unpin did not finish"
    assert not bench.pinned
    dbc = bench.ports[0]
    for ctx in sorted(bench.touched):
        dbc.script.append(dict(op=OP_FLUSH, kind=ctx[0], num=ctx[1], line=0, wr_banks=0, wdata=0))
    while not bench.idle() or bench.dma.busy():
        await bench.step()
        assert bench.now < watchdog + 20000, "watchdog: final flush did not finish"
        assert not bench.errors, "\n".join(bench.errors[:10])

    mismatches = []
    for ctx in sorted(bench.touched):
        host = int.from_bytes(bench.mem.read(ctx_addr(*ctx), ctx_len(ctx[0])), "little")
        if host != bench.ref.get(ctx):
            mismatches.append(ctx)
    assert not mismatches, f"host memory differs after the final flush for {mismatches[:8]}"

    s = bench.stats
    dut._log.info(f"stats {s}, fills {bench.dma.reads}, write-backs {bench.dma.writes}, "
                  f"contexts {len(bench.touched)}")
    # The run must have exercised what it claims to check
    assert s["lock"] > 1000 and s["peek"] > 300
    assert s["pin"] > 20 and s["nopin"] > 5
    assert s["create"] > 20 and s["flush"] > 50 and s["badnum"] > 10 and s["ah"] > 100
    assert bench.dma.writes > 200, "too few dirty victims reached host memory"
    assert bench.dma.max_outstanding_reads >= 4, "fills never overlapped"


# Cycle watchdog of 10,000 cycles
@cocotb.test(timeout_time=30, timeout_unit="us")
async def hit_latency(dut):
    """Cycles from request acceptance to response for a lock and a peek that hit."""
    rng = random.Random(SEED)
    cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start())
    await reset(dut)
    bench = Bench(dut, rng)
    bench.random_phase = False
    lat = {}
    lock = dict(op=OP_LOCK, kind=KIND_QP, num=5, line=0, wr_banks=0, wdata=0)
    sch = bench.ports[1]
    rxp = bench.ports[5]
    for phase in ("miss", "hit"):
        sch.script.append(dict(lock))
        while sch.waiting is None:
            await bench.step()
        start = bench.now
        while sch.waiting is not None:
            await bench.step()
        lat[f"lock {phase}"] = bench.now - start
        while not bench.idle():
            await bench.step()
    # A hit is served while another port's miss waits for host memory
    rqc = bench.ports[3]
    rqc.script.append(dict(lock, num=77))
    sch.script.append(dict(lock))
    while sch.waiting is None or rqc.waiting is None:
        await bench.step()
    start = bench.now
    while sch.waiting is not None:
        await bench.step()
    lat["lock hit beside a miss"] = bench.now - start
    assert rqc.waiting is not None, "the miss finished before the hit"
    while not bench.idle():
        await bench.step()
    rxp.script.append(dict(op=OP_PEEK, kind=KIND_QP, num=5, line=0, wr_banks=0, wdata=0))
    while rxp.waiting is None:
        await bench.step()
    start = bench.now
    while rxp.waiting is not None:
        await bench.step()
    lat["peek hit"] = bench.now - start
    assert not bench.errors, "\n".join(bench.errors)
    dut._log.info(f"latency in cycles from acceptance to response: {lat}")
    assert lat["lock hit"] == LOCK_HIT_CYCLES and lat["peek hit"] == PEEK_HIT_CYCLES
    assert lat["lock hit beside a miss"] <= LOCK_HIT_CYCLES + 2
    assert lat["lock miss"] > lat["lock hit"]


@cocotb.test()
async def host_failures(dut):
    """Fills and write-backs that the host fails close together, while the completion unit
    holds its ready low: every failed QP or CQ context is reported once, a failed SRQ fill not at
    all, and a failure waiting to be taken only delays the reuse of its miss entry or tracker."""
    rng = random.Random(SEED + 3)
    cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start())
    await reset(dut)
    bench = Bench(dut, rng)
    bench.random_phase = False
    bench.err_ready = 0

    def unlock(ctx):
        return dict(op=OP_UNLOCK, kind=ctx[0], num=ctx[1], line=0, wr_banks=0, wdata=0)

    def lock(ctx):
        return dict(op=OP_LOCK, kind=ctx[0], num=ctx[1], line=0, wr_banks=0, wdata=0)

    async def run_until_idle(limit, release_at):
        start = bench.now
        while not bench.idle() or bench.dma.busy():
            bench.err_ready = int(bench.now - start >= release_at and rng.random() < 0.4)
            await bench.step()
            assert bench.now - start < limit, "watchdog: failures held the cache\n" + bench.report()
            assert not bench.errors, "\n".join(bench.errors[:10])
        for _ in range(50):
            bench.err_ready = int(rng.random() < 0.4)
            await bench.step()

    # Fills: more failing QPs and CQs than miss entries, from every locking port at once, and
    # one SRQ, which has no event
    qps = [(KIND_QP, n) for n in (1, 2, 3, 5, 8, 13, 21, 34)]
    cqs = [(KIND_CQ, n) for n in (2, 3, 5, 7)]
    srq = (KIND_SRQ, 4)
    bench.failing = set(qps) | set(cqs) | {srq}
    addrs = {ctx_addr(*c) for c in bench.failing}
    bench.dma.fail_read = lambda addr: addr in addrs
    plan = {"dbc": qps[0:2] + [srq], "sch": qps[2:4], "rsp": qps[4:6], "rqc": qps[6:8], "cqe": cqs}
    for name, ctxs in plan.items():
        port = next(p for p in bench.ports if p.name == name)
        for c in ctxs:
            port.script += [lock(c), unlock(c)]
    await run_until_idle(20000, release_at=600)
    want = sorted(qps + cqs)
    assert sorted(bench.err_notes) == want, f"fill failures {sorted(bench.err_notes)}, want {want}"

    # Write-backs: dirty lines of QPs and CQs flushed one after another, more than there are
    # trackers, with every write failing
    bench.failing = set()
    bench.dma.fail_read = lambda addr: False
    bench.err_notes = []
    dirty = [(KIND_QP, n) for n in range(100, 110)] + [(KIND_CQ, n) for n in (9, 11)]
    lines = {ctx_addr(*c) & ~63 for c in dirty}
    bench.dma.fail_write = lambda line: line in lines
    dbc = bench.ports[0]
    for c in dirty:
        banks = 7 if c[0] == KIND_QP else 1
        dbc.script += [lock(c), dict(op=OP_WRITE_UNLOCK, kind=c[0], num=c[1], line=0,
                                     wr_banks=banks, wdata=rng.getrandbits(768 if banks == 7 else 256))]
    for c in dirty:
        dbc.script.append(dict(op=OP_FLUSH, kind=c[0], num=c[1], line=0, wr_banks=0, wdata=0))
    await run_until_idle(30000, release_at=1500)
    assert sorted(bench.err_notes) == sorted(dirty), \
        f"write-back failures {sorted(bench.err_notes)}, want {sorted(dirty)}"


# -----------------------------------------------------------------------------
# Directed tests of the pipelined port
# -----------------------------------------------------------------------------
class Stream:
    """One client port fed from a queue: requests back to back, answers matched in request order
    and checked against the reference."""

    def __init__(self, bench, name):
        self.bench = bench
        self.dut = bench.dut
        self.name = name
        self.queue = []
        self.inflight = []
        self.answers = []
        self.room = 1
        bench.drivers.append(self)

    def offer(self, **fields):
        req = dict(op=OP_LOCK, kind=KIND_QP, num=0, line=0, wr_banks=0, wdata=0)
        req.update(fields)
        self.queue.append(req)
        return req

    def unlock(self, answer, data=None, banks=7, op=None):
        req = answer["req"]
        if data is None:
            return self.offer(op=op or OP_UNLOCK, kind=req["kind"], num=req["num"],
                              line=answer["rsp"]["line"])
        return self.offer(op=op or OP_WRITE_UNLOCK, kind=req["kind"], num=req["num"],
                          line=answer["rsp"]["line"], wr_banks=banks, wdata=data)

    def drive(self):
        valid = getattr(self.dut, f"{self.name}_ctx_req_valid_i")
        if self.queue:
            valid.value = 1
            getattr(self.dut, f"{self.name}_ctx_req_i").value = pack(CTX_REQ, {
                k: v for k, v in self.queue[0].items() if k != "status"})
        else:
            valid.value = 0
        if self.name == "rsp":
            self.dut.rsp_ctx_rsp_room_i.value = self.room

    def sample(self):
        bench = self.bench
        if int(getattr(self.dut, f"ctx_{self.name}_rsp_valid_o").value):
            rsp = unpack(CTX_RSP, int(getattr(self.dut, f"ctx_{self.name}_rsp_o").value))
            if not self.inflight:
                bench.fail(f"{self.name} answer without a request")
            else:
                entry = self.inflight.pop(0)
                entry.update(answered=bench.now, rsp=rsp)
                self.answers.append(entry)
                self.check(entry)
        if self.queue and int(getattr(self.dut, f"{self.name}_ctx_req_ready_o").value):
            req = self.queue.pop(0)
            self.inflight.append(dict(req=req, accepted=bench.now))
            if req["op"] in (OP_WRITE_UNLOCK, OP_WRITE) and req["wr_banks"]:
                bench.ref.write((req["kind"], req["num"]), req["wr_banks"], req["wdata"], bench.now)

    def check(self, entry):
        bench = self.bench
        req, rsp = entry["req"], entry["rsp"]
        ctx = (req["kind"], req["num"])
        want = req.get("status", ST_OK)
        if rsp["status"] != want:
            bench.fail(f"{self.name} op {req['op']} of {ctx}: status {rsp['status']}, want {want}")
        elif want == ST_OK and req["op"] in (OP_LOCK, OP_PEEK):
            expect = bench.ref.get(ctx)
            if rsp["rdata"] != expect:
                bench.fail(f"{self.name} op {req['op']} of {ctx}: data {rsp['rdata']:#x}, "
                           f"want {expect:#x}")
        elif want != ST_OK and rsp["line"]:
            bench.fail(f"{self.name} op {req['op']} of {ctx}: status {want} names a line")

    def idle(self):
        return not self.queue and not self.inflight


async def directed_bench(dut, seed):
    cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start())
    await reset(dut)
    bench = Bench(dut, random.Random(seed))
    bench.random_phase = False
    bench.ports = []
    return bench


async def run_until(bench, done, limit=4000, what="the port"):
    start = bench.now
    while not done():
        await bench.step()
        assert bench.now - start < limit, f"watchdog: {what} did not finish"
        assert not bench.errors, "\n".join(bench.errors[:10])


async def run_cycles(bench, cycles):
    for _ in range(cycles):
        await bench.step()
        assert not bench.errors, "\n".join(bench.errors[:10])


async def warm(bench, stream, nums):
    """Bring QP contexts into the cache with a lock and an unlock each."""
    for num in nums:
        stream.offer(num=num)
        await run_until(bench, stream.idle)
        stream.unlock(stream.answers[-1])
        await run_until(bench, stream.idle)


def qps_in_set(target, count, start=0):
    return [n for n in range(start, 4000) if qp_set(n, CTX_ENTRIES // 4) == target][:count]


@cocotb.test()
async def pipelined_hits(dut):
    """Three locks and two peeks that hit, offered back to back on the responder's port: each is
    accepted in the cycle it is offered and answered in order, the first six cycles after its
    acceptance and the rest one a cycle. The unlocks that follow are posted."""
    bench = await directed_bench(dut, SEED + 10)
    rsp = Stream(bench, "rsp")
    nums = [1, 2, 3, 4, 5]
    await warm(bench, rsp, nums)
    rsp.answers.clear()
    for num in nums[:3]:
        rsp.offer(num=num)
    for num in nums[3:]:
        rsp.offer(op=OP_PEEK, num=num)
    await run_until(bench, rsp.idle)
    accepted = [a["accepted"] for a in rsp.answers]
    answered = [a["answered"] for a in rsp.answers]
    assert [a["req"]["num"] for a in rsp.answers] == nums, "answers out of request order"
    latency = answered[0] - accepted[0]
    accept_cycles = accepted[-1] - accepted[0] + 1
    answer_cycles = answered[-1] - answered[0] + 1
    dut._log.info(f"responder port: {len(nums)} hits accepted in {accept_cycles} cycles, first "
                  f"answered {latency} cycles after acceptance, {len(nums)} answers in "
                  f"{answer_cycles} cycles")
    assert accept_cycles == len(nums), f"hits accepted over {accept_cycles} cycles"
    assert latency == LOCK_HIT_CYCLES, f"first lock answered after {latency} cycles"
    assert answer_cycles == len(nums), f"answers spread over {answer_cycles} cycles"

    # Posted unlocks, one with data, and a second round that reads the data back
    locks = rsp.answers[:3]
    data = bench.rng.getrandbits(768)
    rsp.unlock(locks[0], data=data)
    rsp.unlock(locks[1])
    rsp.unlock(locks[2])
    first = len(rsp.answers)
    await run_until(bench, rsp.idle)
    posted = rsp.answers[first:]
    dut._log.info("posted unlocks accepted in cycles "
                  f"{[a['accepted'] - posted[0]['accepted'] for a in posted]}")
    rsp.offer(num=nums[0])
    rsp.offer(op=OP_PEEK, num=nums[0])
    await run_until(bench, rsp.idle)
    rsp.unlock(rsp.answers[-2])
    await run_until(bench, rsp.idle)


@cocotb.test()
async def hit_behind_miss(dut):
    """On the responder's port a peek and a lock that hit, behind a lock that misses, are answered
    in the cycles after the miss's answer, while the scheduler's port is served as if the miss
    were not there. A peek of a line not in the cache is answered miss and starts the fill."""
    bench = await directed_bench(dut, SEED + 11)
    rsp = Stream(bench, "rsp")
    sch = Stream(bench, "sch")
    await warm(bench, sch, [2, 3, 4])
    cold = 20
    rsp.offer(num=cold)
    rsp.offer(op=OP_PEEK, num=2)
    rsp.offer(num=3)
    await run_cycles(bench, 2)
    sch.offer(num=4)
    await run_until(bench, sch.idle)
    sch_latency = sch.answers[-1]["answered"] - sch.answers[-1]["accepted"]
    assert not rsp.answers, "the miss was answered before the other port's hit"
    assert sch_latency <= LOCK_HIT_CYCLES + 2, f"other port's hit took {sch_latency} cycles"
    await run_until(bench, rsp.idle)
    answered = [a["answered"] for a in rsp.answers]
    miss_latency = answered[0] - rsp.answers[0]["accepted"]
    dut._log.info(f"miss answered after {miss_latency} cycles, the hits behind it in cycles "
                  f"{answered[1] - answered[0]} and {answered[2] - answered[0]} after it; the "
                  f"scheduler's hit meanwhile after {sch_latency} cycles")
    assert answered[1] == answered[0] + 1 and answered[2] == answered[0] + 2, \
        f"hits behind the miss answered at {answered}"
    rsp.unlock(rsp.answers[0])
    rsp.unlock(rsp.answers[2])
    sch.unlock(sch.answers[-1])
    await run_until(bench, lambda: rsp.idle() and sch.idle())

    # A peek that finds no valid line is answered at once and fills the line
    rsp.offer(op=OP_PEEK, num=21, status=ST_MISS)
    await run_until(bench, rsp.idle)
    await run_until(bench, lambda: not bench.dma.busy())
    rsp.offer(op=OP_PEEK, num=21)
    await run_until(bench, rsp.idle)
    latency = rsp.answers[-1]["answered"] - rsp.answers[-1]["accepted"]
    assert latency == PEEK_HIT_CYCLES, f"peek of the filled line took {latency} cycles"


@cocotb.test()
async def lowered_limit_spares_pinned_line(dut):
    """QP_LIMIT is lowered below a QP whose line the scheduler has pinned. The scheduler's lock,
    write and unpin of that line still go through, because they write back a QP the engine holds,
    while a pin of it and another port's lock of it are refused."""
    bench = await directed_bench(dut, SEED + 18)
    sch = Stream(bench, "sch")
    rsp = Stream(bench, "rsp")
    held = 37
    sch.offer(op=OP_PIN, num=held)
    await run_until(bench, sch.idle)
    sch.offer(num=held)
    await run_until(bench, sch.idle)
    sch.unlock(sch.answers[-1])
    await run_until(bench, sch.idle)

    class Limit:
        """Drives the register with the other inputs, after the falling edge."""
        value = held

        def drive(self):
            dut.dbc_cfg_i.value = pack(CFG, dict(qp_limit=self.value, qpc_base=QPC_BASE,
                                                 cqc_base=CQC_BASE, srqc_base=SRQC_BASE,
                                                 ah_base=AH_BASE, enable=1))

        def sample(self):
            pass

    limit = Limit()
    bench.drivers.append(limit)
    await run_cycles(bench, 3)
    sch.offer(num=held)
    await run_until(bench, sch.idle)
    sch.unlock(sch.answers[-1], data=bench.rng.getrandbits(768))
    rsp.offer(num=held, status=ST_BADNUM)
    await run_until(bench, lambda: sch.idle() and rsp.idle())
    sch.offer(op=OP_UNPIN, num=held)
    await run_until(bench, sch.idle)
    sch.offer(op=OP_PIN, num=held, status=ST_BADNUM)
    sch.offer(num=held, status=ST_BADNUM)
    await run_until(bench, sch.idle)
    limit.value = QP_LIMIT
    await run_cycles(bench, 3)
    rsp.offer(num=held)
    await run_until(bench, rsp.idle)
    rsp.unlock(rsp.answers[-1])
    await run_until(bench, rsp.idle)


@cocotb.test()
async def crossed_locks(dut):
    """The responder's port locks B, then A while a requester completion lane holds A, and the
    lane's next lock asks for B. Both finish, each lock granted once its holder lets go."""
    bench = await directed_bench(dut, SEED + 12)
    rsp = Stream(bench, "rsp")
    rqc = Stream(bench, "rqc")
    line_a, line_b = 1, 2
    await warm(bench, rqc, [line_a, line_b])
    rqc.offer(num=line_a)
    await run_until(bench, rqc.idle)
    held_a = rqc.answers[-1]
    rsp.offer(num=line_b)
    rsp.offer(num=line_a)
    await run_cycles(bench, 30)
    assert len(rsp.answers) == 1, f"{len(rsp.answers)} responder answers while the lane holds A"
    rqc.unlock(held_a)
    rqc.offer(num=line_b)
    await run_until(bench, lambda: len(rsp.answers) == 2)
    await run_cycles(bench, 20)
    assert rqc.inflight and rqc.inflight[0]["req"]["op"] == OP_LOCK, \
        "the lane got B while the responder holds it"
    rsp.unlock(rsp.answers[0], data=bench.rng.getrandbits(768))
    rsp.unlock(rsp.answers[1])
    await run_until(bench, lambda: rsp.idle() and rqc.idle())
    rqc.unlock(rqc.answers[-1])
    await run_until(bench, rqc.idle)


@cocotb.test()
async def posted_write_races(dut):
    """A write-unlock posted on the responder's port, with a peek from the parser and a lock from
    the scheduler offered in the same cycle: both read the new data. A peek on the responder's
    port right behind its own posted write sees it too. Misses in the set then evict the line, and
    host memory holds the new data."""
    bench = await directed_bench(dut, SEED + 13)
    rsp = Stream(bench, "rsp")
    sch = Stream(bench, "sch")
    rxp = Stream(bench, "rxp")
    rqc = Stream(bench, "rqc")
    target = 1
    await warm(bench, rsp, [target])
    rsp.offer(num=target)
    await run_until(bench, rsp.idle)
    rsp.unlock(rsp.answers[-1], data=bench.rng.getrandbits(768))
    rxp.offer(op=OP_PEEK, num=target)
    sch.offer(num=target)
    await run_until(bench, lambda: rsp.idle() and rxp.idle() and sch.idle())
    assert rxp.answers[-1]["accepted"] == rsp.answers[-1]["accepted"], "offers not in one cycle"

    # The scheduler writes twice under its lock, keeping it, and the responder peeks behind
    sch.unlock(sch.answers[-1], data=bench.rng.getrandbits(768), banks=5, op=OP_WRITE)
    await run_until(bench, sch.idle)
    sch.unlock(sch.answers[-2], data=bench.rng.getrandbits(768), banks=2)
    rsp.offer(num=target)
    await run_until(bench, lambda: rsp.idle() and sch.idle())
    rsp.unlock(rsp.answers[-1], data=bench.rng.getrandbits(768), banks=3)
    rsp.offer(op=OP_PEEK, num=target)
    await run_until(bench, rsp.idle)

    # A scheduler read lands in the cycle of the posted write's first claim for one of these
    # offsets, so the write loses that cycle and must win the next (late_post_wins)
    other = 2
    await warm(bench, sch, [other])
    late_seen = 0
    for delay in range(6):
        rsp.offer(num=target)
        await run_until(bench, rsp.idle)
        sch.offer(num=other)
        await run_cycles(bench, delay)
        rsp.unlock(rsp.answers[-1], data=bench.rng.getrandbits(768))
        for _ in range(8):
            await run_cycles(bench, 1)
            late_seen += int(dut.post_late.value) >> 2 & 1
        await run_until(bench, lambda: rsp.idle() and sch.idle())
        sch.unlock(sch.answers[-1])
        await run_until(bench, sch.idle)
    assert late_seen, "no posted write lost a cycle to a read"
    rsp.offer(op=OP_PEEK, num=target)
    await run_until(bench, rsp.idle)

    # The flush writes the line back
    dbc = Stream(bench, "dbc")
    dbc.offer(op=OP_FLUSH, num=target)
    await run_until(bench, lambda: dbc.idle() and not bench.dma.busy())
    host = int.from_bytes(bench.mem.read(ctx_addr(KIND_QP, target), 96), "little")
    assert host == bench.ref.get((KIND_QP, target)), "the write-back lost a posted write"


@cocotb.test()
async def lock_behind_flush(dut):
    """The scheduler waits for a line that the command port then flushes. The flush wins the lock,
    so the scheduler's request is withdrawn with the line and looks up again, which must fill the
    context anew and lock it."""
    bench = await directed_bench(dut, SEED + 16)
    dbc = Stream(bench, "dbc")
    sch = Stream(bench, "sch")
    rqc = Stream(bench, "rqc")
    target = 6
    # The lock goes to the client granted least recently, which must be the command port
    await warm(bench, dbc, [target])
    await warm(bench, sch, [target])
    rqc.offer(num=target)
    await run_until(bench, rqc.idle)
    dbc.offer(op=OP_FLUSH, num=target)
    sch.offer(num=target)
    await run_cycles(bench, 20)
    assert not sch.answers[2:] and not dbc.answers[2:], "a lock was granted while the line was held"

    withdrawn = 0

    async def watch():
        nonlocal withdrawn
        asking = False
        while True:
            await FallingEdge(dut.clk)
            valid = int(dut.acq_valid.value) >> 1 & 1
            if asking and not valid:
                withdrawn += 1
            asking = bool(valid) and not int(dut.acq_grant.value) >> 1 & 1

    watcher = cocotb.start_soon(watch())
    rqc.unlock(rqc.answers[-1])
    await run_until(bench, lambda: dbc.idle() and sch.idle() and rqc.idle())
    watcher.cancel()
    assert withdrawn == 1, f"the scheduler's request was withdrawn {withdrawn} times"
    assert dbc.answers[-1]["answered"] < sch.answers[-1]["answered"], "the flush did not go first"
    sch.unlock(sch.answers[-1], data=bench.rng.getrandbits(768))
    await run_until(bench, sch.idle)


@cocotb.test()
async def no_victim(dut):
    """A lock on the responder's port whose set has no victim (two ways pinned, the third locked)
    is retried. The younger lock behind it looks up but takes no grant, so the scheduler can lock
    that line meanwhile. Once the third way is released every answer comes, in order."""
    bench = await directed_bench(dut, SEED + 14)
    rsp = Stream(bench, "rsp")
    sch = Stream(bench, "sch")
    rqc = Stream(bench, "rqc")
    pin_a, pin_b, held, wanted = qps_in_set(3, 4)
    other = qps_in_set(5, 1)[0]
    await warm(bench, sch, [other])
    for num in (pin_a, pin_b):
        sch.offer(op=OP_PIN, num=num)
    rqc.offer(num=held)
    await run_until(bench, lambda: sch.idle() and rqc.idle())
    rsp.offer(num=wanted)
    rsp.offer(num=other)
    rsp.offer(op=OP_PEEK, num=other)
    await run_cycles(bench, 40)
    assert not rsp.answers, "answered although the set has no victim"
    sch.offer(num=other)
    await run_until(bench, sch.idle, limit=20, what="the scheduler's lock of the younger line")
    sch.unlock(sch.answers[-1])
    rqc.unlock(rqc.answers[-1])
    await run_until(bench, lambda: rsp.idle() and sch.idle() and rqc.idle())
    assert [a["req"]["num"] for a in rsp.answers] == [wanted, other, other]
    rsp.unlock(rsp.answers[0])
    rsp.unlock(rsp.answers[1])
    for num in (pin_a, pin_b):
        sch.offer(op=OP_UNPIN, num=num)
    await run_until(bench, lambda: rsp.idle() and sch.idle())


@cocotb.test()
async def victim_behind_younger(dut):
    """An older lock on the responder's port, retried for lack of a victim, takes the line that a
    younger lock of its port had looked up. The younger lock looks up again, misses, and is
    answered after the older one, once the client has posted the older line's release."""
    bench = await directed_bench(dut, SEED + 17)
    rsp = Stream(bench, "rsp")
    sch = Stream(bench, "sch")
    rqc = Stream(bench, "rqc")
    pin_a, pin_b, younger, older = qps_in_set(6, 4)
    for num in (pin_a, pin_b):
        sch.offer(op=OP_PIN, num=num)
    rqc.offer(num=younger)
    await run_until(bench, lambda: sch.idle() and rqc.idle())
    reads = bench.dma.reads
    rsp.offer(num=older)
    rsp.offer(num=younger)
    await run_cycles(bench, 20)
    assert not rsp.answers, "answered although the set has no victim"
    rqc.unlock(rqc.answers[-1], data=bench.rng.getrandbits(768))
    await run_until(bench, lambda: len(rsp.answers) == 1)
    await run_cycles(bench, 20)
    assert len(rsp.answers) == 1, "the younger lock was answered while its line was taken"
    rsp.unlock(rsp.answers[0])
    await run_until(bench, lambda: rsp.idle() and rqc.idle())
    assert [a["req"]["num"] for a in rsp.answers[:2]] == [older, younger]
    assert bench.dma.reads - reads == 2, "the younger lock did not fill its line again"
    rsp.unlock(rsp.answers[1])
    for num in (pin_a, pin_b):
        sch.offer(op=OP_UNPIN, num=num)
    await run_until(bench, lambda: rsp.idle() and sch.idle())


@cocotb.test()
async def reset_mid_pipeline(dut):
    """Reset with a posted write in the release register, a lock granted on a filling line and a
    retried lookup on the responder's port. Nothing is locked after it, a request offered in the
    first cycle is taken in the second, and the line reads what host memory held before."""
    bench = await directed_bench(dut, SEED + 15)
    rsp = Stream(bench, "rsp")
    sch = Stream(bench, "sch")
    rqc = Stream(bench, "rqc")
    target = 1
    pin_a, pin_b, held, wanted = qps_in_set(3, 4)
    await warm(bench, rsp, [target])
    for num in (pin_a, pin_b):
        sch.offer(op=OP_PIN, num=num)
    rqc.offer(num=held)
    rsp.offer(num=target)
    await run_until(bench, lambda: rsp.idle() and sch.idle() and rqc.idle())
    rsp.offer(num=40)
    rsp.offer(num=wanted)
    await run_cycles(bench, 10)
    rsp.unlock(rsp.answers[-1], data=bench.rng.getrandbits(768))
    while rsp.queue:
        await run_cycles(bench, 1)
    assert int(dut.u_lock.holding_q.value) != 0

    # Reset in the cycle after the write was taken, before the release register writes it
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.dma_rd_rsp_valid_i.value = 0
    dut.ctx_dma_rd_req_ready_i.value = 0
    dut.ctx_dma_wr_req_ready_i.value = 0
    dut.ctx_dma_wr_beat_ready_i.value = 0
    dut.dma_ctx_wr_done_i.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    assert int(dut.u_lock.holding_q.value) == 0, "a line is locked in reset"

    # The first cycle after reset refuses the request, the second takes it
    bench = Bench(dut, random.Random(SEED + 16))
    bench.random_phase = False
    bench.ports = []
    for name in PORTS:
        getattr(dut, f"{name}_ctx_req_valid_i").value = 0
    rsp = Stream(bench, "rsp")
    rsp.offer(num=target)
    rsp.drive()
    dut.rst_n.value = 1
    await ReadOnly()
    assert not int(dut.rsp_ctx_req_ready_o.value), "request taken in the first cycle after reset"
    await FallingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.rsp_ctx_req_ready_o.value), "request not taken in the second cycle"
    rsp.sample()
    await run_until(bench, rsp.idle)
    assert int(dut.u_lock.holding_q.value) != 0
    rsp.unlock(rsp.answers[-1])
    await run_until(bench, rsp.idle)


def test_ctx():
    os.environ.setdefault("CPS_CTX_ENTRIES", str(CTX_ENTRIES))
    from runner import RTL, read_filelist, run

    run(
        toplevel="cps_ctx",
        sources=read_filelist("ctx/ctx.f") + [RTL / "chk" / name for name in (
            "cps_ctx_chk.sv", "cps_ctx_lock_chk.sv", "cps_ram_sp_chk.sv", "cps_ram_1r1w_chk.sv")],
        test_module="test_ctx",
        test_dir=Path(__file__).resolve().parent,
        parameters={"CTX_ENTRIES": CTX_ENTRIES},
        build_name=f"cps_ctx_{CTX_ENTRIES}",
    )
