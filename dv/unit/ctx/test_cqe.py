"""Completion unit test: CQE placement, owner bit, overflow, discards."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))

from ctx_model import (  # noqa: E402
    CQC,
    CQE,
    CQE_REQ,
    CTX_REQ,
    CTX_RSP,
    DMA_WR_BEAT,
    DMA_WR_REQ,
    QP_ERR,
    pack,
    unpack,
)

OP_LOCK, OP_WRITE_UNLOCK = 0, 1
KIND_CQ = 1
ST_OK, ST_BADNUM = 0, 2
ERR_CQ_OVERFLOW = 6
CNT_CQ_DISCARDS = 18
BAD_CQN = 99
CQ_COUNT = 4
BANK_MASK = (1 << 256) - 1


class CqReference:
    """What software expects of each CQ, from the completion rules alone."""

    def __init__(self, rng):
        self.cq = {}
        for n in range(CQ_COUNT):
            self.cq[n] = dict(base=(0x5000_0000 + n * 0x1_0000) >> 5, log_size=[3, 4, 2, 2][n],
                              pi=rng.choice([0, 0xfffc, 0x7ffe]), ci=0, in_error=0, disc_count=0,
                              eqn=0, arm=0, rsvd=0)
            self.cq[n]["ci"] = self.cq[n]["pi"]
        self.writes = []  # (addr, cqe fields)
        self.errors = []
        self.discards = 0

    def complete(self, req):
        n = req["cqn"]
        if n not in self.cq:
            self.discards += 1
            return
        c = self.cq[n]
        size = 1 << c["log_size"]
        if c["in_error"]:
            c["disc_count"] = (c["disc_count"] + 1) & 0xffff
            self.discards += 1
        elif (c["pi"] - c["ci"]) % 65536 == size:
            c["in_error"] = 1
            c["disc_count"] = (c["disc_count"] + 1) & 0xffff
            self.discards += 1
            self.errors.append(dict(qpn=req["qpn"], cause=ERR_CQ_OVERFLOW))
        else:
            addr = (c["base"] << 5) + (c["pi"] % size) * 32
            owner = 1 - ((c["pi"] >> c["log_size"]) & 1)
            fields = {k: req[k] for k in ("pkey_index", "sl", "slid", "src_qp", "imm_inv",
                                          "byte_len", "wqe_idx", "qpn", "solicited", "is_recv",
                                          "inv_valid", "imm_valid", "status", "opcode")}
            fields["owner"] = owner
            self.writes.append((addr, fields))
            c["pi"] = (c["pi"] + 1) & 0xffff


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.now = 0
        self.errors = []
        self.ref = CqReference(rng)
        self.ctx = {n: dict(v) for n, v in self.ref.cq.items()}  # the context cache's copy
        self.clients = {"rsp": [], "rqc": []}
        self.presenting = {"rsp": None, "rqc": None}
        self.ctx_req_ready = 0
        self.ctx_pending = None  # (due, rsp)
        self.ctx_outstanding = False
        self.locked = None
        self.dma_req_ready = 0
        self.dma_beat_ready = 0
        self.dma_reqs = []
        self.writes = []
        self.err_ready = 0
        self.err_reqs = []
        self.discards = 0
        self.max_batch = 0
        self.batch = 0

    def fail(self, msg):
        self.errors.append(f"cycle {self.now}: {msg}")

    def drive(self):
        dut = self.dut
        rng = self.rng
        for name in ("rsp", "rqc"):
            if self.presenting[name] is None and self.clients[name]:
                self.presenting[name] = self.clients[name].pop(0)
            req = self.presenting[name]
            getattr(dut, f"{name}_cqe_req_valid_i").value = int(req is not None)
            if req is not None:
                getattr(dut, f"{name}_cqe_req_i").value = pack(CQE_REQ, req)
        # Context cache port
        self.ctx_req_ready = int(not self.ctx_outstanding and rng.random() < 0.7)
        dut.cqe_ctx_req_ready_i.value = self.ctx_req_ready
        if self.ctx_pending is not None and self.ctx_pending[0] <= self.now:
            dut.ctx_cqe_rsp_valid_i.value = 1
            dut.ctx_cqe_rsp_i.value = pack(CTX_RSP, self.ctx_pending[1])
            self.ctx_pending = None
            self.ctx_outstanding = False
        else:
            dut.ctx_cqe_rsp_valid_i.value = 0
        # DMA and the command unit
        self.dma_req_ready = int(rng.random() < 0.6)
        self.dma_beat_ready = int(rng.random() < 0.6)
        dut.cqe_dma_wr_req_ready_i.value = self.dma_req_ready
        dut.cqe_dma_wr_beat_ready_i.value = self.dma_beat_ready
        self.err_ready = int(rng.random() < 0.5)
        dut.cqe_dbc_err_ready_i.value = self.err_ready

    def sample(self):
        dut = self.dut
        for name in ("rsp", "rqc"):
            if self.presenting[name] is not None and int(
                    getattr(dut, f"{name}_cqe_req_ready_o").value):
                # Taken in this order, so served in this order
                self.ref.complete(self.presenting[name])
                self.presenting[name] = None
        if self.ctx_req_ready and int(dut.cqe_ctx_req_valid_o.value):
            self.ctx_request(unpack(CTX_REQ, int(dut.cqe_ctx_req_o.value)))
        if self.dma_req_ready and int(dut.cqe_dma_wr_req_valid_o.value):
            req = unpack(DMA_WR_REQ, int(dut.cqe_dma_wr_req_o.value))
            if req["len"] != 32 or req["src_off"] != 0 or req["fence"] != 1:
                self.fail(f"CQE write request {req}")
            self.dma_reqs.append(req)
        if self.dma_beat_ready and int(dut.cqe_dma_wr_beat_valid_o.value):
            beat = unpack(DMA_WR_BEAT, int(dut.cqe_dma_wr_beat_o.value))
            if not self.dma_reqs:
                self.fail("CQE beat before its request")
            else:
                req = self.dma_reqs.pop(0)
                if not beat["last"] or beat["data"] >> 256:
                    self.fail("CQE beat not a single 32-byte beat")
                self.writes.append((req["addr"], unpack(CQE, beat["data"] & BANK_MASK)))
        if self.err_ready and int(dut.cqe_dbc_err_valid_o.value):
            self.err_reqs.append(unpack(QP_ERR, int(dut.cqe_dbc_err_o.value)))
        self.discards += (int(dut.cqe_cnt_inc_o.value) >> CNT_CQ_DISCARDS) & 1

    def ctx_request(self, req):
        self.ctx_outstanding = True
        due = self.now + self.rng.randrange(1, 12)
        if req["op"] == OP_LOCK:
            if self.locked is not None:
                self.fail("lock while holding a CQ")
            if req["kind"] != KIND_CQ:
                self.fail(f"lock of kind {req['kind']}")
            n = req["num"]
            if n not in self.ctx:
                self.ctx_pending = (due, dict(status=ST_BADNUM, line=0, rdata=0))
                return
            self.locked = n
            self.batch = 0
            self.ctx_pending = (due, dict(status=ST_OK, line=200 + n, rdata=pack(CQC, self.ctx[n])))
        elif req["op"] == OP_WRITE_UNLOCK:
            if self.locked is None or req["line"] != 200 + self.locked:
                self.fail(f"write-unlock of line {req['line']} while holding {self.locked}")
            elif req["kind"] != KIND_CQ or req["wr_banks"] != 1:
                self.fail(f"write-unlock kind {req['kind']} banks {req['wr_banks']}")
            else:
                self.ctx[self.locked] = unpack(CQC, req["wdata"] & BANK_MASK)
                if req["wdata"] >> 256:
                    self.fail("write-unlock data above the CQ bank")
            self.locked = None
            self.ctx_pending = (due, dict(status=ST_OK, line=req["line"], rdata=0))
        else:
            self.fail(f"unexpected op {req['op']}")

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.now += 1
        self.drive()
        await ReadOnly()
        self.sample()

    def random_request(self, cqn=None):
        rng = self.rng
        return dict(cqn=cqn if cqn is not None else rng.randrange(CQ_COUNT),
                    qpn=rng.getrandbits(16), wqe_idx=rng.getrandbits(16),
                    opcode=rng.choice([0, 1, 2, 0x80, 0x81]), status=rng.choice([0, 0, 5, 10]),
                    byte_len=rng.getrandbits(32), imm_inv=rng.getrandbits(32),
                    imm_valid=rng.getrandbits(1), inv_valid=rng.getrandbits(1),
                    is_recv=rng.getrandbits(1), solicited=rng.getrandbits(1),
                    src_qp=rng.getrandbits(24), slid=rng.getrandbits(16), sl=rng.getrandbits(4),
                    pkey_index=rng.getrandbits(4))

    def quiet(self):
        return (not any(self.clients.values()) and all(v is None for v in self.presenting.values())
                and self.locked is None and not self.ctx_outstanding and self.ctx_pending is None
                and not int(self.dut.cqe_dma_wr_req_valid_o.value)
                and not int(self.dut.cqe_dma_wr_beat_valid_o.value)
                and not int(self.dut.cqe_dbc_err_valid_o.value))


@cocotb.test()
async def completions(dut):
    """CQE placement and owner bit, overflow to error, discards afterwards."""
    rng = random.Random(11)
    cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start())
    dut.rst_n.value = 0
    for name in ("rsp", "rqc"):
        getattr(dut, f"{name}_cqe_req_valid_i").value = 0
        getattr(dut, f"{name}_cqe_req_i").value = 0
    dut.cqe_ctx_req_ready_i.value = 0
    dut.ctx_cqe_rsp_valid_i.value = 0
    dut.ctx_cqe_rsp_i.value = 0
    dut.cqe_dma_wr_req_ready_i.value = 0
    dut.cqe_dma_wr_beat_ready_i.value = 0
    dut.dma_cqe_wr_done_i.value = 0
    dut.dma_cqe_wr_done_cookie_i.value = 0
    dut.cqe_dbc_err_ready_i.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
        assert not int(dut.rsp_cqe_req_ready_o.value) and not int(dut.rqc_cqe_req_ready_o.value)
    dut.rst_n.value = 1
    bench = Bench(dut, rng)

    # Rounds of completions; software polls some CQs between rounds, never CQ 3
    watchdog = 40000
    for rounds in range(40):
        for _ in range(rng.randrange(4, 20)):
            cqn = BAD_CQN if rng.random() < 0.03 else None
            bench.clients[rng.choice(["rsp", "rqc"])].append(bench.random_request(cqn))
        for _ in range(10):
            await bench.step()
        # The unit's own queue is not visible, so wait for a quiet stretch
        quiet = 0
        while quiet < 20:
            await bench.step()
            quiet = quiet + 1 if bench.quiet() else 0
            assert bench.now < watchdog, "watchdog: completions did not drain"
        assert not bench.errors, "\n".join(bench.errors[:10])
        for n in range(CQ_COUNT - 1):
            if rng.random() < 0.8:
                consumed = rng.randrange(0, 17)
                c = bench.ctx[n]
                step = min(consumed, (c["pi"] - c["ci"]) % 65536)
                c["ci"] = (c["ci"] + step) & 0xffff
                bench.ref.cq[n]["ci"] = c["ci"]

    assert not bench.errors, "\n".join(bench.errors[:10])
    assert len(bench.writes) == len(bench.ref.writes), \
        f"{len(bench.writes)} CQEs written, {len(bench.ref.writes)} expected"
    for k, ((addr, cqe), (exp_addr, exp)) in enumerate(zip(bench.writes, bench.ref.writes)):
        assert addr == exp_addr, f"CQE {k} at {addr:#x}, expected {exp_addr:#x}"
        for field, value in exp.items():
            assert cqe[field] == value, f"CQE {k} field {field} = {cqe[field]}, expected {value}"
        assert all(cqe[f] == 0 for f in ("rsvd0", "rsvd1", "rsvd2", "rsvd3", "rsvd4"))
    assert bench.err_reqs == bench.ref.errors, f"errors {bench.err_reqs} vs {bench.ref.errors}"
    for n in range(CQ_COUNT):
        for field in ("pi", "in_error", "disc_count", "ci", "base", "log_size"):
            assert bench.ctx[n][field] == bench.ref.cq[n][field], \
                f"CQ {n} {field} {bench.ctx[n][field]} vs {bench.ref.cq[n][field]}"
    assert bench.discards == bench.ref.discards, \
        f"{bench.discards} discards counted, {bench.ref.discards} expected"
    owners = {cqe["owner"] for _, cqe in bench.writes}
    dut._log.info(f"{len(bench.writes)} CQEs, {len(bench.err_reqs)} overflows, "
                  f"{bench.discards} discards")
    assert owners == {0, 1}, "the ring never wrapped"
    assert bench.ref.cq[3]["in_error"] and bench.err_reqs and bench.discards > 10


def test_cqe():
    from runner import RTL, read_filelist, run

    run(
        toplevel="cps_cqe",
        sources=read_filelist("cqe/cqe.f") + [RTL / "chk" / "cps_cqe_chk.sv"],
        test_module="test_cqe",
        test_dir=Path(__file__).resolve().parent,
        build_name="cps_cqe",
    )
