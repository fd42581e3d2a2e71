"""Doorbell and command unit: registers, doorbells, commands, counters, deferred ring, errors."""

import random
import re
import subprocess
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

REPO = Path(__file__).resolve().parents[3]
if str(REPO) not in sys.path:
    sys.path.insert(0, str(REPO))

from dv.model.pkgdefs import PKG_DEFS as P  # noqa: E402

MAX_QPS = 64
CLK_NS = 4
RING_BASE = 0x0004_0000
PARAM_BASE = 0x0010_0000

OKAY = 0
SLVERR = 2

QPC = P.struct("qpc_t")
COMMON = P.struct("qpc_common_t")
CQC = P.struct("cqc_t")
SRQC = P.struct("srqc_t")
CTX_REQ = P.struct("ctx_req_t")
CTX_RSP = P.struct("ctx_rsp_t")
RD_REQ = P.struct("dma_rd_req_t")
RD_RSP = P.struct("dma_rd_rsp_t")
WR_REQ = P.struct("dma_wr_req_t")
WR_BEAT = P.struct("dma_wr_beat_t")
NOTE = P.struct("sq_note_t")
EPOCH = P.struct("epoch_note_t")
ERR = P.struct("qp_err_req_t")
FLUSH = P.struct("qp_flush_t")
INV_REQ = P.struct("mtt_inv_req_t")
MODIFY = P.struct("modify_qp_param_t")
CFG = P.struct("cfg_t")

RESET, INIT, RTR, RTS, SQD, SQE, ERROR = range(7)
STATE_NAMES = ["RESET", "INIT", "RTR", "RTS", "SQD", "SQE", "ERR"]
RC, UC, UD = 0, 1, 2
KIND_QP, KIND_CQ, KIND_SRQ, KIND_AH = 0, 1, 2, 3
OP_LOCK, OP_WRITE_UNLOCK, OP_UNLOCK, OP_CREATE, OP_FLUSH = 0, 1, 2, 6, 7

# Run-time fields of the QP context, which CreateQp clears (retry_left and rnr_retry_left take their
# initial values)
ENGINE_FIELDS = (
    "common__rq_ci", "common__in_defer_ring", "common__resp_res_used", "common__resp_res_tail",
    "common__flush_cause", "common__flush_owed", "common__flush_claim", "common__flush_failed",
    "req__sq_ci", "req__send_idx", "req__send_offset", "req__active", "req__act_idx", "req__rnr_wait",
    "req__timer_armed", "req__expiry_tick", "req__implicit_nak", "req__timer_park", "req__park_started",
    "resp__msn", "resp__place_va", "resp__place_key", "resp__place_remain", "resp__recv_bytes",
    "resp__place_kind", "resp__rnr_suppress", "resp__nak_suppress", "resp__owed_ack", "resp__err_cause",
)

# ModifyQp mask bits as the register description gives them
MOD = {
    "state": 0, "svc": 1, "mtu": 2, "pkey_index": 3, "remote_qpn": 4, "ahn": 5, "pd": 6,
    "rq_ring": 7, "rq_index": 8, "cqs": 9, "sig_all": 10, "min_rnr_timer": 11, "sq_ring": 12,
    "sq_index": 13, "sq_psn": 14, "max_rd_atomic": 15, "retry": 16, "rnr_retry": 17,
    "timeout": 18, "rq_psn": 19, "msn": 20, "qkey": 21, "resp_depth": 22,
}
MOD_FIELDS = {
    "svc": [("common__svc", "common__svc")],
    "mtu": [("common__mtu", "common__mtu")],
    "pkey_index": [("common__pkey_index", "common__pkey_index")],
    "remote_qpn": [("common__remote_qpn", "common__remote_qpn")],
    "ahn": [("common__ahn", "common__ahn")],
    "pd": [("common__pd", "common__pd")],
    "rq_ring": [(f"common__{f}", f"common__{f}") for f in ("rq_base", "rq_log_size", "use_srq", "srqn")],
    "rq_index": [("common__rq_pi", "common__rq_pi"), ("common__rq_ci", "common__rq_ci")],
    "cqs": [("common__recv_cqn", "common__recv_cqn"), ("common__send_cqn", "common__send_cqn")],
    "sig_all": [("common__sig_all", "common__sig_all")],
    "min_rnr_timer": [("common__min_rnr_timer", "common__min_rnr_timer")],
    "sq_ring": [("req__sq_base", "req__sq_base"), ("req__sq_log_size", "req__sq_log_size")],
    "sq_index": [(f"req__{f}", f"req__{f}") for f in ("sq_pi", "sq_ci", "send_idx", "send_offset")],
    "sq_psn": [("req__next_psn", "req__next_psn"), ("req__una_psn", "req__next_psn")],
    "max_rd_atomic": [("req__max_rd_atomic", "req__max_rd_atomic")],
    "retry": [("req__retry_init", "req__retry_init"), ("req__retry_left", "req__retry_init")],
    "rnr_retry": [("req__rnr_retry_init", "req__rnr_retry_init"),
                  ("req__rnr_retry_left", "req__rnr_retry_init")],
    "timeout": [("req__timeout", "req__timeout")],
    "rq_psn": [("resp__epsn", "resp__epsn")],
    "msn": [("resp__msn", "resp__msn")],
    "qkey": [("resp__qkey", "resp__qkey")],
    "resp_depth": [("common__resp_depth", "common__resp_depth")],
}

LEGAL = {(RESET, INIT), (INIT, INIT), (INIT, RTR), (RTR, RTS), (RTS, RTS), (RTS, SQD),
         (SQD, RTS), (SQD, SQD), (SQE, RTS)}
LEGAL |= {(s, ERROR) for s in range(7)} | {(s, RESET) for s in range(7)}

BASES = ["QpcBase", "CqcBase", "SrqcBase", "AhBase", "KeyBase", "RespRingBase", "DeferSendBase",
         "DeferReadBase", "EqBase"]
REG = {name: P.consts[name] for name in P.consts if name.startswith("Reg")}


# ---------------------------------------------------------------------------
# Field access on packed words
# ---------------------------------------------------------------------------
def _locate(struct, path):
    pos = 0
    width = struct.width
    for part in path.split("__"):
        offset, width, sub = struct.fields[part]
        pos += offset
        struct = sub
    return pos, width


def fget(struct, word, path):
    pos, width = _locate(struct, path)
    return (word >> pos) & ((1 << width) - 1)


def fset(struct, word, path, value):
    pos, width = _locate(struct, path)
    mask = ((1 << width) - 1) << pos
    return (word & ~mask) | ((value << pos) & mask)


def random_qpc(rng, state, svc=RC):
    word = rng.getrandbits(QPC.width)
    word = fset(QPC, word, "common__state", state)
    word = fset(QPC, word, "common__svc", svc)
    word = fset(QPC, word, "common__mtu", rng.randint(1, 5))
    word = fset(QPC, word, "common__in_defer_ring", 0)
    word = fset(QPC, word, "common__flush_owed", 0)
    word = fset(QPC, word, "common__flush_cause", 0)
    word = fset(QPC, word, "common__flush_claim", 0)
    word = fset(QPC, word, "common__flush_failed", 0)
    return word


# ---------------------------------------------------------------------------
# Port models
# ---------------------------------------------------------------------------
class SuffixEntity:
    """Presents the unit's `_i`/`_o` ports under the names cocotbext-axi looks for."""

    def __init__(self, dut, prefix):
        self._log = dut._log
        self._name = dut._name
        self._handles = {}
        for name in ("awvalid", "awaddr", "awprot", "wvalid", "wdata", "wstrb", "bready",
                     "arvalid", "araddr", "arprot", "rready"):
            self._handles[f"{prefix}_{name}"] = getattr(dut, f"{prefix}_{name}_i")
        for name in ("awready", "wready", "bvalid", "bresp", "arready", "rvalid", "rdata", "rresp"):
            self._handles[f"{prefix}_{name}"] = getattr(dut, f"{prefix}_{name}_o")

    def __dir__(self):
        return list(self._handles)

    def __getattr__(self, name):
        try:
            return self.__dict__["_handles"][name]
        except KeyError:
            raise AttributeError(name) from None


class Env:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.errors = []
        self.cycle = 0
        # context cache
        self.ctx = {}
        self.ctx_log = []
        self.ctx_held = None
        self.ctx_stall = False
        self.ctx_bad_nums = set()
        # host memory
        self.mem = {}
        self.rd_log = []
        self.rd_fail_once = set()
        self.wr_fail_addrs = set()
        self.wr_done_delay = (2, 8)
        self.wr_log = []
        self.foreign_beats = True
        # scheduler
        self.notes = []
        self.epoch_notes = []
        self.note_ready_rate = 0.7
        self.defer_queue = []
        self.room = 0
        # translation
        self.inv_log = []
        self.valid_keys = set()
        # error requests, one queue per port
        self.err_queues = {name: [] for name in ("sch", "rsp", "rqc", "cqe")}
        self.flush_notes = []
        self.flush_ready_rate = 0.5
        # the completion unit takes no flush note while its error queue holds requests
        self.flush_behind_cqe_errors = False
        self.cnt_pulses = []
        self.cnt_log = []

    # -- host memory --------------------------------------------------------
    def mem_write(self, addr, data):
        for i, byte in enumerate(data):
            self.mem[addr + i] = byte

    def mem_read(self, addr, length):
        return bytes(self.mem.get(addr + i, 0) for i in range(length))

    def line(self, line_addr):
        return int.from_bytes(self.mem_read(line_addr, 64), "little")

    def note_error(self, text):
        self.dut._log.error(text)
        self.errors.append(text)

    def line_of(self, kind, num):
        return (num * 7 + kind * 3) % 192

    # -- context port 0 ----------------------------------------------------
    def check_unused_fields(self, req):
        """A CQ or SRQ line is one bank, and the data written for one is zero above it."""
        if req["op"] in (OP_WRITE_UNLOCK, OP_CREATE) and req["kind"] != KIND_QP and req["wdata"] >> 256:
            self.note_error(f"context op {req['op']} kind {req['kind']} with data above the first bank")

    def ctx_apply(self, req):
        op, kind, num = req["op"], req["kind"], req["num"]
        self.ctx_log.append((op, kind, num, req["wr_banks"]))
        self.check_unused_fields(req)
        status, line, rdata = 0, 0, 0
        if op == OP_LOCK:
            if self.ctx_held is not None:
                self.note_error(f"lock while holding {self.ctx_held}")
            if (kind == KIND_QP and num >= MAX_QPS) or (kind, num) in self.ctx_bad_nums:
                status = 2
            else:
                line = self.line_of(kind, num)
                rdata = self.ctx.get((kind, num), 0)
                self.ctx_held = (kind, num, line)
        elif op in (OP_WRITE_UNLOCK, OP_UNLOCK):
            if self.ctx_held != (kind, num, req["line"]):
                self.note_error(f"release of {(kind, num, req['line'])} holding {self.ctx_held}")
            if op == OP_WRITE_UNLOCK:
                old = self.ctx.get((kind, num), 0)
                new = old
                for bank in range(3):
                    if req["wr_banks"] >> bank & 1:
                        mask = ((1 << 256) - 1) << (256 * bank)
                        new = (new & ~mask) | (req["wdata"] & mask)
                self.ctx[(kind, num)] = new
            self.ctx_held = None
        elif op == OP_CREATE:
            if self.ctx_held is not None:
                self.note_error("create while holding a line")
            if kind == KIND_QP and num >= MAX_QPS:
                status = 2
            else:
                width = 768 if kind == KIND_QP else 256
                self.ctx[(kind, num)] = req["wdata"] & ((1 << width) - 1)
        elif op == OP_FLUSH:
            if self.ctx_held is not None:
                self.note_error("flush while holding a line")
        else:
            self.note_error(f"unexpected context op {op}")
        return CTX_RSP.pack(status=status, line=line, rdata=rdata)

    async def ctx_port(self):
        dut = self.dut
        pending = None
        while True:
            await FallingEdge(dut.clk)
            dut.ctx_dbc_rsp_valid_i.value = 0
            if pending is not None and self.cycle >= pending[1] and not self.ctx_stall:
                dut.ctx_dbc_rsp_valid_i.value = 1
                dut.ctx_dbc_rsp_i.value = pending[0]
                pending = None
            ready = pending is None and self.rng.random() < 0.6
            dut.dbc_ctx_req_ready_i.value = int(ready)
            await ReadOnly()
            if ready and dut.dbc_ctx_req_valid_o.value:
                req = CTX_REQ.unpack(int(dut.dbc_ctx_req_o.value))
                pending = (self.ctx_apply(req), self.cycle + self.rng.randint(1, 4))

    # -- DMA ---------------------------------------------------------------
    async def dma_port(self):
        dut = self.dut
        beats = []
        wr_req = None
        done_at = []
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            dut.dma_rd_rsp_valid_i.value = 0
            dut.dma_dbc_wr_done_i.value = 0
            dut.dma_dbc_wr_done_error_i.value = 0
            if beats and beats[0][0] <= self.cycle:
                dut.dma_rd_rsp_valid_i.value = 1
                dut.dma_rd_rsp_i.value = beats.pop(0)[1]
            elif self.foreign_beats and self.rng.random() < 0.2:
                dut.dma_rd_rsp_valid_i.value = 1
                dut.dma_rd_rsp_i.value = RD_RSP.pack(client=P.DmaClientWqe, beat=0, last=1,
                                                     data=self.rng.getrandbits(512))
            if done_at and done_at[0][0] <= self.cycle:
                _, failed = done_at.pop(0)
                dut.dma_dbc_wr_done_i.value = 1
                dut.dma_dbc_wr_done_error_i.value = int(failed)
            rd_ready = self.rng.random() < 0.7
            wr_ready = self.rng.random() < 0.7
            beat_ready = self.rng.random() < 0.7
            dut.dbc_dma_rd_req_ready_i.value = int(rd_ready)
            dut.dbc_dma_wr_req_ready_i.value = int(wr_ready and wr_req is None)
            dut.dbc_dma_wr_beat_ready_i.value = int(beat_ready and wr_req is not None)
            await ReadOnly()
            if rd_ready and dut.dbc_dma_rd_req_valid_o.value:
                req = RD_REQ.unpack(int(dut.dbc_dma_rd_req_o.value))
                self.rd_log.append(req)
                first = req["addr"] // 64
                last = (req["addr"] + req["len"] - 1) // 64
                at = self.cycle + self.rng.randint(3, 10)
                failed = req["addr"] in self.rd_fail_once
                self.rd_fail_once.discard(req["addr"])
                for i, line_index in enumerate(range(first, last + 1)):
                    beats.append((at + i * self.rng.randint(1, 3), RD_RSP.pack(
                        client=P.DmaClientCmd, cookie=req["cookie"], beat=i,
                        last=int(line_index == last), error=int(failed),
                        data=0 if failed else self.line(line_index * 64))))
            if beat_ready and wr_req is not None and dut.dbc_dma_wr_beat_valid_o.value:
                beat = WR_BEAT.unpack(int(dut.dbc_dma_wr_beat_o.value))
                data = beat["data"].to_bytes(64, "little")
                off = wr_req["src_off"]
                self.mem_write(wr_req["addr"], data[off:off + wr_req["len"]])
                self.wr_log.append((wr_req, beat))
                if not beat["last"]:
                    self.note_error("ring write beat without last")
                # B responses of one ID come back in order
                due = max([self.cycle + self.rng.randint(*self.wr_done_delay)] + [at for at, _ in done_at[-1:]])
                done_at.append((due, wr_req["addr"] in self.wr_fail_addrs))
                wr_req = None
            elif wr_ready and wr_req is None and dut.dbc_dma_wr_req_valid_o.value:
                wr_req = WR_REQ.unpack(int(dut.dbc_dma_wr_req_o.value))

    # -- scheduler, translation, error and counter ports ---------------------
    async def sch_port(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            note_ready = self.rng.random() < self.note_ready_rate
            dut.dbc_sch_note_ready_i.value = int(note_ready)
            dut.sch_dbc_room_i.value = self.room
            defer_valid = bool(self.defer_queue)
            dut.sch_dbc_defer_valid_i.value = int(defer_valid)
            if defer_valid:
                dut.sch_dbc_defer_i.value = self.defer_queue[0]
            await ReadOnly()
            if note_ready and dut.dbc_sch_note_valid_o.value:
                self.notes.append(NOTE.unpack(int(dut.dbc_sch_note_o.value)))
            if dut.dbc_epoch_note_valid_o.value:
                self.epoch_notes.append(EPOCH.unpack(int(dut.dbc_epoch_note_o.value)))
            if defer_valid and dut.sch_dbc_defer_ready_o.value:
                self.defer_queue.pop(0)

    async def mtt_port(self):
        dut = self.dut
        answer_at = None
        while True:
            await FallingEdge(dut.clk)
            dut.mtt_dbc_inv_rsp_valid_i.value = 0
            if answer_at is not None and self.cycle >= answer_at[0]:
                dut.mtt_dbc_inv_rsp_valid_i.value = 1
                dut.mtt_dbc_inv_rsp_i.value = answer_at[1]
                answer_at = None
            ready = answer_at is None and self.rng.random() < 0.5
            dut.dbc_mtt_inv_req_ready_i.value = int(ready)
            await ReadOnly()
            if ready and dut.dbc_mtt_inv_req_valid_o.value:
                req = INV_REQ.unpack(int(dut.dbc_mtt_inv_req_o.value))
                self.inv_log.append(req)
                answer_at = (self.cycle + self.rng.randint(5, 20), int(req["key"] in self.valid_keys))

    async def err_ports(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            driven = {}
            for name, queue in self.err_queues.items():
                valid = bool(queue)
                getattr(dut, f"{name}_dbc_err_valid_i").value = int(valid)
                if valid:
                    getattr(dut, f"{name}_dbc_err_i").value = queue[0]
                driven[name] = valid
            flush_ready = self.rng.random() < self.flush_ready_rate
            if self.flush_behind_cqe_errors and self.err_queues["cqe"]:
                flush_ready = False
            dut.cqe_dbc_flush_ready_i.value = int(flush_ready)
            pulses = self.cnt_pulses.pop(0) if self.cnt_pulses else {}
            for unit in ("rxp", "txb", "rsp", "rqc", "cqe", "sch", "dma"):
                getattr(dut, f"{unit}_cnt_inc_i").value = pulses.get(unit, 0)
            await ReadOnly()
            clear = int(dut.u_cnt.clear_valid_i.value)
            self.cnt_log.append((pulses, int(dut.u_cnt.clear_index_i.value) if clear else None))
            for name, valid in driven.items():
                if valid and getattr(dut, f"{name}_dbc_err_ready_o").value:
                    self.err_queues[name].pop(0)
            if flush_ready and dut.dbc_cqe_flush_valid_o.value:
                self.flush_notes.append(FLUSH.unpack(int(dut.dbc_cqe_flush_o.value)))


async def watchdog(dut, cycles):
    await ClockCycles(dut.clk, cycles)
    raise AssertionError(f"watchdog: test still running after {cycles} cycles")


def tie_inputs(dut):
    for name in ("s_axil_awvalid_i", "s_axil_wvalid_i", "s_axil_bready_i", "s_axil_arvalid_i",
                 "s_axil_rready_i", "s_axil_awaddr_i", "s_axil_awprot_i", "s_axil_wdata_i",
                 "s_axil_wstrb_i", "s_axil_araddr_i", "s_axil_arprot_i",
                 "dbc_ctx_req_ready_i", "ctx_dbc_rsp_valid_i", "ctx_dbc_rsp_i",
                 "dbc_dma_rd_req_ready_i", "dma_rd_rsp_valid_i", "dma_rd_rsp_i",
                 "dbc_dma_wr_req_ready_i", "dbc_dma_wr_beat_ready_i", "dma_dbc_wr_done_i", "dma_dbc_wr_done_error_i",
                 "dma_dbc_wr_done_cookie_i", "dbc_sch_note_ready_i", "sch_dbc_defer_valid_i",
                 "sch_dbc_defer_i", "sch_dbc_room_i", "dbc_mtt_inv_req_ready_i",
                 "mtt_dbc_inv_rsp_valid_i", "mtt_dbc_inv_rsp_i",
                 "rxp_cnt_inc_i", "txb_cnt_inc_i", "rsp_cnt_inc_i", "rqc_cnt_inc_i",
                 "cqe_cnt_inc_i", "sch_cnt_inc_i", "dma_cnt_inc_i", "cqe_dbc_flush_ready_i"):
        getattr(dut, name).value = 0
    for port in ("sch", "rsp", "rqc", "cqe"):
        getattr(dut, f"{port}_dbc_err_valid_i").value = 0
        getattr(dut, f"{port}_dbc_err_i").value = 0


async def start(dut, seed, cycles=20000, models=True):
    """Clock, reset and the port models; returns the environment and an AXI4-Lite master."""
    from cocotbext.axi import AxiLiteBus, AxiLiteMaster

    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
    cocotb.start_soon(watchdog(dut, cycles))
    tie_inputs(dut)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 5)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    env = Env(dut, seed)
    axil = None
    if models:
        axil = AxiLiteMaster(AxiLiteBus.from_prefix(SuffixEntity(dut, "s_axil"), "s_axil"),
                             dut.clk, dut.rst_n, reset_active_level=False)
        for model in (env.ctx_port, env.dma_port, env.sch_port, env.mtt_port, env.err_ports):
            cocotb.start_soon(model())
    return env, axil


async def wr32(axil, addr, value, strb_bytes=None):
    data = value.to_bytes(4, "little")
    if strb_bytes is None:
        resp = await axil.write(addr, data)
        return int(resp.resp)
    # a partial write: only the listed byte lanes
    resp_all = OKAY
    for lane in strb_bytes:
        resp = await axil.write(addr + lane, data[lane:lane + 1])
        resp_all |= int(resp.resp)
    return resp_all


async def rd32(axil, addr):
    resp = await axil.read(addr, 4)
    return int.from_bytes(resp.data, "little"), int(resp.resp)


async def command(env, axil, opcode, obj=0, param=0, poll_limit=400):
    await wr32(axil, REG["RegCmdObject"], obj)
    await wr32(axil, REG["RegCmdParamLo"], param & 0xFFFF_FFFF)
    await wr32(axil, REG["RegCmdParamHi"], param >> 32)
    await wr32(axil, REG["RegCmdOpcode"], opcode)
    for _ in range(poll_limit):
        status, _ = await rd32(axil, REG["RegCmdStatus"])
        if status != P.CmdStBusy:
            return status
    raise AssertionError(f"command {opcode:#x} still busy")


async def settle(env, cycles=60):
    """Wait until the sequencer, the doorbell queue and the notes are idle."""
    dut = env.dut
    quiet = 0
    while quiet < cycles:
        await RisingEdge(dut.clk)
        busy = (int(dut.dbc_ctx_req_valid_o.value) or int(dut.dbc_sch_note_valid_o.value)
                or int(dut.u_seq.busy_o.value) or int(dut.u_db_fifo.pop_valid_o.value)
                or int(dut.dbc_cqe_flush_valid_o.value)
                or (int(dut.dbc_sch_defer_pending_o.value) and env.room)
                or env.defer_queue or any(env.err_queues.values()))
        quiet = 0 if busy else quiet + 1


def modify_block(mask_bits, fields):
    return MODIFY.pack(mask=mask_bits, **fields)


def put_block(env, addr, word, nbytes):
    env.mem_write(addr, word.to_bytes(nbytes, "little"))


def check_no_errors(env):
    assert not env.errors, env.errors


def flushed(ctx, both):
    """Entering ERR (both queues) or SQE (send queue): the consumer indices jump to the producer
    indices. A receive queue on an SRQ is not the QP's to flush."""
    ctx = fset(QPC, ctx, "req__sq_ci", fget(QPC, ctx, "req__sq_pi"))
    if both and not fget(QPC, ctx, "common__use_srq"):
        ctx = fset(QPC, ctx, "common__rq_ci", fget(QPC, ctx, "common__rq_pi"))
    return ctx


def flush_note(ctx, qpn, both, cause=0, sq=None, rq=None, msg_open=0, entered=None):
    """The note the completion unit gets: the skipped index ranges, the CQs and the events. An
    error whose message is still open marks the claimed receive WQE as failed. For an owed flush,
    entered is the context as it was when the QP entered ERR, whose claim the flush keeps."""
    srq = fget(QPC, ctx, "common__use_srq")
    sq_from, sq_to = sq if sq is not None else (fget(QPC, ctx, "req__sq_ci"),
                                                fget(QPC, ctx, "req__sq_pi"))
    rq_from, rq_to = (0, 0)
    if rq is not None:
        rq_from, rq_to = rq
    elif both and not srq:
        rq_from, rq_to = fget(QPC, ctx, "common__rq_ci"), fget(QPC, ctx, "common__rq_pi")
    # a SEND in progress has claimed the WQE whose index the responder keeps in qkey
    held = ctx if entered is None else entered
    claimed = (rq is None and both and fget(QPC, held, "common__state") != ERROR
               and fget(QPC, held, "common__svc") != 2 and fget(QPC, held, "resp__place_kind") == 1)
    if claimed:
        rq_from = fget(QPC, ctx, "resp__qkey") & 0xFFFF
        if srq:
            rq_to = (rq_from + 1) & 0xFFFF
    return {"qpn": qpn, "fatal": int(cause != 0), "cause": cause, "sq_from": sq_from,
            "sq_to": sq_to, "send_cqn": fget(QPC, ctx, "common__send_cqn"), "rq_from": rq_from,
            "rq_to": rq_to, "recv_cqn": fget(QPC, ctx, "common__recv_cqn"),
            "recv_failed": int(bool(msg_open) and claimed), "last_wqe": int(both and bool(srq)),
            "ring_error": 0}


# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------
@cocotb.test()
async def register_reset_values_and_access(dut):
    env, axil = await start(dut, 1)
    expect = {
        "RegId": P.EngineId, "RegCtrl": 0, "RegStatus": 0, "RegPortLid": 0, "RegQpLimit": MAX_QPS,
        "RegTimerTick": 1365, "RegRecoveryLead": 400, "RegCmdOpcode": 0, "RegCmdObject": 0,
        "RegCmdParamLo": 0, "RegCmdParamHi": 0, "RegCmdStatus": P.CmdStIdle,
        "RegCmdResult": 0, "RegEqCtrl": 0, "RegEqCi": 0, "RegMsiAddrLo": 0, "RegMsiAddrHi": 0, "RegMsiData": 0,
    }
    for base in BASES:
        expect[f"Reg{base}Lo"] = 0
        expect[f"Reg{base}Hi"] = 0
    for name, value in expect.items():
        got, resp = await rd32(axil, REG[name])
        assert resp == OKAY, f"{name} read answered {resp}"
        assert got == value, f"{name} resets to {got:#x}, expected {value:#x}"
    for i in range(16):
        for w in range(4):
            got, resp = await rd32(axil, REG["RegGidBase"] + 16 * i + 4 * w)
            assert (got, resp) == (0, OKAY)
        got, resp = await rd32(axil, REG["RegPkeyBase"] + 4 * i)
        assert (got, resp) == ((0xFFFF if i == 0 else 0), OKAY)
    for i in range(P.NumCounters):
        got, resp = await rd32(axil, REG["RegCounterBase"] + 4 * i)
        assert (got, resp) == (0, OKAY)

    # read-write registers and their implemented widths
    rw = [("RegCtrl", 0x1), ("RegPortLid", 0x7FFFF), ("RegTimerTick", 0xFFFF),
          ("RegRecoveryLead", 0xFFFF)]
    rw += [(f"Reg{b}{half}", 0xFFFF_FFFF) for b in BASES for half in ("Lo", "Hi")]
    rw += [("RegCmdObject", 0xFFFF_FFFF), ("RegCmdParamLo", 0xFFFF_FFFF),
           ("RegCmdParamHi", 0xFFFF_FFFF)]
    rw += [("RegEqCtrl", 0x30F), ("RegEqCi", 0xFFFF), ("RegMsiAddrLo", 0xFFFF_FFFF),
           ("RegMsiAddrHi", 0xFFFF_FFFF), ("RegMsiData", 0xFFFF_FFFF)]
    written = {}
    for name, mask in rw:
        value = env.rng.getrandbits(32)
        assert await wr32(axil, REG[name], value) == OKAY
        written[name] = value & mask
    for name, _ in rw:
        got, _ = await rd32(axil, REG[name])
        assert got == written[name], f"{name}: read {got:#x}, expected {written[name]:#x}"

    # byte strobes: only lanes 1 and 3 of a table base
    await wr32(axil, REG["RegAhBaseLo"], 0x1122_3344)
    await wr32(axil, REG["RegAhBaseLo"], 0xAABB_CCDD, strb_bytes=[1, 3])
    got, _ = await rd32(axil, REG["RegAhBaseLo"])
    assert got == 0xAA22_CC44, f"strobed write gave {got:#x}"
    written["RegAhBaseLo"] = got

    # QP_LIMIT clamps at MAX_QPS
    for value, stored in ((17, 17), (MAX_QPS + 1, MAX_QPS), (0xFFFF_FFFF, MAX_QPS), (0, 0),
                          (MAX_QPS, MAX_QPS)):
        await wr32(axil, REG["RegQpLimit"], value)
        got, _ = await rd32(axil, REG["RegQpLimit"])
        assert got == stored, f"QP_LIMIT {value:#x} reads {got:#x}"

    # GID and P_Key tables on the configuration outputs
    gids = [env.rng.getrandbits(128) for _ in range(16)]
    pkeys = [env.rng.getrandbits(16) for _ in range(16)]
    for i in range(16):
        for w in range(4):
            await wr32(axil, REG["RegGidBase"] + 16 * i + 4 * w, gids[i] >> (96 - 32 * w) & 0xFFFF_FFFF)
        await wr32(axil, REG["RegPkeyBase"] + 4 * i, pkeys[i] | 0xABCD_0000)
    await ClockCycles(dut.clk, 2)
    gid_table = int(dut.dbc_gid_table_o.value)
    pkey_table = int(dut.dbc_pkey_table_o.value)
    for i in range(16):
        assert gid_table >> (128 * i) & ((1 << 128) - 1) == gids[i], f"GID {i} output"
        assert pkey_table >> (16 * i) & 0xFFFF == pkeys[i], f"P_Key {i} output"
        got, _ = await rd32(axil, REG["RegGidBase"] + 16 * i)
        assert got == gids[i] >> 96

    # configuration struct
    cfg = CFG.unpack(int(dut.dbc_cfg_o.value))
    assert cfg["lid"] == written["RegPortLid"] & 0xFFFF
    assert cfg["lmc"] == written["RegPortLid"] >> 16
    assert cfg["timer_tick"] == written["RegTimerTick"]
    assert cfg["recovery_lead"] == written["RegRecoveryLead"]
    assert cfg["enable"] == written["RegCtrl"]
    assert cfg["qp_limit"] == MAX_QPS
    for field, base in (("qpc_base", "QpcBase"), ("cqc_base", "CqcBase"), ("srqc_base", "SrqcBase"),
                        ("ah_base", "AhBase"), ("key_base", "KeyBase"),
                        ("resp_ring_base", "RespRingBase"), ("defer_send_base", "DeferSendBase"),
                        ("defer_read_base", "DeferReadBase")):
        value = written[f"Reg{base}Lo"] | written[f"Reg{base}Hi"] << 32
        assert cfg[field] == value, f"cfg.{field}"
    assert cfg["eq_base"] == written["RegEqBaseLo"] | written["RegEqBaseHi"] << 32
    assert cfg["eq_log_size"] == written["RegEqCtrl"] & 0xF
    assert cfg["eq_enable"] == written["RegEqCtrl"] >> 8 & 1
    assert cfg["msi_enable"] == written["RegEqCtrl"] >> 9 & 1
    assert cfg["eq_ci"] == written["RegEqCi"]
    assert cfg["msi_addr"] == written["RegMsiAddrLo"] | written["RegMsiAddrHi"] << 32
    assert cfg["msi_data"] == written["RegMsiData"]

    # read-only registers ignore writes
    for name in ("RegId", "RegStatus", "RegCmdStatus", "RegCmdResult"):
        before, _ = await rd32(axil, REG[name])
        assert await wr32(axil, REG[name], 0x5A5A_5A5A) == OKAY
        after, _ = await rd32(axil, REG[name])
        assert before == after, f"{name} changed on a write"
    check_no_errors(env)


@cocotb.test()
async def unmapped_addresses_slverr(dut):
    env, axil = await start(dut, 2)
    unmapped = [0x000C, 0x0020, 0x003C, 0x009C, 0x00BC, 0x00FC, 0x0240, 0x02FC,
                0x0300, 0x0418, 0x04FC, 0x0518, 0x0600, 0x07FC, 0x0800 + 4 * P.NumCounters,
                0x08FC, 0x0900, 0x4000, 0xFFFC]
    for addr in unmapped:
        _, resp = await rd32(axil, addr)
        assert resp == SLVERR, f"read of {addr:#06x} answered {resp}"
        assert await wr32(axil, addr, 0xFFFF_FFFF) == SLVERR, f"write of {addr:#06x}"
    mapped = [REG["RegCtrl"], REG["RegSqDoorbell"] + 0, REG["RegCqArm"], REG["RegCmdStatus"],
              REG["RegCmdResult"],
              REG["RegCounterBase"] + 4 * (P.NumCounters - 1), REG["RegPkeyBase"] + 60,
              REG["RegGidBase"] + 0xFC, REG["RegEqBaseHi"], REG["RegEqCtrl"], REG["RegEqCi"],
              REG["RegMsiAddrLo"], REG["RegMsiAddrHi"], REG["RegMsiData"]]
    for addr in mapped:
        _, resp = await rd32(axil, addr)
        assert resp == OKAY, f"read of {addr:#06x} answered {resp}"
    # writes queued back to back are taken one at a time, each answered in order
    tasks = [cocotb.start_soon(axil.write(REG["RegGidBase"] + 4 * i, (0x100 + i).to_bytes(4, "little")))
             for i in range(4)]
    tasks.append(cocotb.start_soon(axil.write(0x0020, bytes(4))))
    responses = [int((await task).resp) for task in tasks]
    assert responses == [OKAY] * 4 + [SLVERR]
    for i in range(4):
        got, _ = await rd32(axil, REG["RegGidBase"] + 4 * i)
        assert got == 0x100 + i

    # nothing changed under the failed writes
    for name, value in (("RegCtrl", 0), ("RegQpLimit", MAX_QPS), ("RegTimerTick", 1365)):
        got, _ = await rd32(axil, REG[name])
        assert got == value
    check_no_errors(env)


@cocotb.test()
async def access_in_first_cycle_after_reset(dut):
    """Drive the slave by hand: address and data wait through reset and go the first cycle out."""
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
    cocotb.start_soon(watchdog(dut, 2000))
    tie_inputs(dut)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.s_axil_awvalid_i.value = 1
    dut.s_axil_awaddr_i.value = REG["RegTimerTick"]
    dut.s_axil_wvalid_i.value = 1
    dut.s_axil_wdata_i.value = 0x1234
    dut.s_axil_wstrb_i.value = 0xF
    dut.s_axil_arvalid_i.value = 1
    dut.s_axil_araddr_i.value = REG["RegId"]
    dut.s_axil_bready_i.value = 1
    dut.s_axil_rready_i.value = 1
    for _ in range(3):
        await ReadOnly()
        for port in ("awready", "wready", "arready", "bvalid", "rvalid"):
            assert not int(getattr(dut, f"s_axil_{port}_o").value), f"{port} high in reset"
        for port in ("dbc_ctx_req_valid_o", "dbc_dma_rd_req_valid_o", "dbc_dma_wr_req_valid_o",
                     "dbc_sch_note_valid_o", "sch_dbc_defer_ready_o", "sch_dbc_err_ready_o",
                     "dbc_mtt_inv_req_valid_o", "dbc_epoch_note_valid_o"):
            assert not int(getattr(dut, port).value), f"{port} high in reset"
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ReadOnly()
    assert int(dut.s_axil_awready_o.value) and int(dut.s_axil_wready_o.value)
    assert int(dut.s_axil_arready_o.value)
    await FallingEdge(dut.clk)
    dut.s_axil_awvalid_i.value = 0
    dut.s_axil_wvalid_i.value = 0
    dut.s_axil_arvalid_i.value = 0
    got_b = got_r = False
    for _ in range(10):
        await ReadOnly()
        if int(dut.s_axil_bvalid_o.value):
            assert int(dut.s_axil_bresp_o.value) == OKAY
            got_b = True
        if int(dut.s_axil_rvalid_o.value):
            assert int(dut.s_axil_rresp_o.value) == OKAY
            assert int(dut.s_axil_rdata_o.value) == P.EngineId
            got_r = True
        await FallingEdge(dut.clk)
    assert got_b and got_r, "no response to the first-cycle access"
    cfg = CFG.unpack(int(dut.dbc_cfg_o.value))
    assert cfg["timer_tick"] == 0x1234

    # data before address, then address before data
    for first, second in (("w", "aw"), ("aw", "w")):
        value = 0x4000 + len(first)
        for channel in (first, second):
            if channel == "aw":
                dut.s_axil_awvalid_i.value = 1
                dut.s_axil_awaddr_i.value = REG["RegRecoveryLead"]
            else:
                dut.s_axil_wvalid_i.value = 1
                dut.s_axil_wdata_i.value = value
            taken = 0
            for _ in range(20):
                await ReadOnly()
                taken = int(getattr(dut, f"s_axil_{channel}ready_o").value)
                await FallingEdge(dut.clk)
                if taken:
                    break
            assert taken, f"{channel} not taken"
            getattr(dut, f"s_axil_{channel}valid_i").value = 0
            await ClockCycles(dut.clk, 3)
            await FallingEdge(dut.clk)
        await ClockCycles(dut.clk, 4)
        cfg = CFG.unpack(int(dut.dbc_cfg_o.value))
        assert cfg["recovery_lead"] == value, f"{first} before {second}"
        await FallingEdge(dut.clk)


@cocotb.test()
async def qp_state_transitions(dut):
    env, axil = await start(dut, 3, cycles=60000)
    qpn = 5
    for cur in range(7):
        for new in range(7):
            before = random_qpc(env.rng, cur, svc=env.rng.choice([RC, UC, UD]))
            env.ctx[(KIND_QP, qpn)] = before
            block_ctx = random_qpc(env.rng, new)
            put_block(env, PARAM_BASE, modify_block(1 << MOD["state"] | 1 << MOD["pd"],
                                                    {"common": block_ctx & ((1 << 256) - 1)}), 128)
            epochs_before = len(env.epoch_notes)
            notes_before = len(env.notes)
            status = await command(env, axil, P.CmdModifyQp, qpn, PARAM_BASE)
            await settle(env, 10)
            after = env.ctx[(KIND_QP, qpn)]
            label = f"{STATE_NAMES[cur]} -> {STATE_NAMES[new]}"
            if (cur, new) in LEGAL:
                assert status == P.CmdStOk, f"{label} refused with {status:#x}"
                assert fget(QPC, after, "common__state") == new, label
                assert fget(QPC, after, "common__pd") == fget(QPC, block_ctx, "common__pd"), label
                bump = new != cur and new in (RESET, SQE, ERROR)
                old_epoch = fget(QPC, before, "common__epoch")
                assert fget(QPC, after, "common__epoch") == (old_epoch + bump) % 256, label
                expect_notes = [{"qpn": qpn, "epoch": (old_epoch + 1) % 256}] if bump else []
                assert env.epoch_notes[epochs_before:] == expect_notes, label
                # RTS to SQD asks the scheduler to drain the send queue
                drain = [n for n in env.notes[notes_before:] if n["drain"]]
                expect_drain = [{"qpn": qpn, "sq_pi": fget(QPC, after, "req__sq_pi"), "from_ring": 0,
                                 "drain": 1}] if (cur, new) == (RTS, SQD) else []
                assert drain == expect_drain, label
                expect = before
                if new == ERROR and cur not in (ERROR, RESET):
                    expect = flushed(before, True)
                if new == RESET:
                    # A held error NAK's status, in the low offset bits, goes with the reset
                    expect = fset(QPC, expect, "req__send_offset", fget(QPC, expect, "req__send_offset") & ~3)
                untouched = fset(QPC, fset(QPC, fset(QPC, after, "common__state", cur),
                                           "common__pd", fget(QPC, before, "common__pd")),
                                 "common__epoch", fget(QPC, before, "common__epoch"))
                assert untouched == expect, f"{label} changed other fields"
            else:
                assert status == P.CmdStBadState, f"{label} gave {status:#x}"
                assert after == before, f"{label} changed the context"
                assert len(env.epoch_notes) == epochs_before
    check_no_errors(env)


@cocotb.test()
async def modify_field_groups(dut):
    env, axil = await start(dut, 4, cycles=60000)
    qpn = 9
    for trial in range(24):
        before = random_qpc(env.rng, INIT)
        env.ctx[(KIND_QP, qpn)] = before
        block = random_qpc(env.rng, INIT)
        groups = [g for g in MOD_FIELDS if env.rng.random() < 0.4]
        mask = sum(1 << MOD[g] for g in groups) | (env.rng.getrandbits(233) << 23)
        words = {"common": block & ((1 << 256) - 1), "req": block >> 256 & ((1 << 256) - 1),
                 "resp": block >> 512}
        put_block(env, PARAM_BASE + 128 * (trial % 4), modify_block(mask, words), 128)
        status = await command(env, axil, P.CmdModifyQp, qpn, PARAM_BASE + 128 * (trial % 4))
        expect = before
        for group in groups:
            for dst, src in MOD_FIELDS[group]:
                expect = fset(QPC, expect, dst, fget(QPC, block, src))
        mtu = fget(QPC, expect, "common__mtu")
        svc = fget(QPC, expect, "common__svc")
        await settle(env, 10)
        if 1 <= mtu <= 5 and svc <= 2:
            assert status == P.CmdStOk, f"trial {trial}: status {status:#x}"
            assert env.ctx[(KIND_QP, qpn)] == expect, f"trial {trial}: groups {groups}"
        else:
            assert status == P.CmdStBadParam
            assert env.ctx[(KIND_QP, qpn)] == before
    # a bad MTU is refused and changes nothing
    block = fset(QPC, random_qpc(env.rng, INIT), "common__mtu", 6)
    put_block(env, PARAM_BASE, modify_block(1 << MOD["mtu"], {"common": block & ((1 << 256) - 1)}), 128)
    before = env.ctx[(KIND_QP, qpn)]
    assert await command(env, axil, P.CmdModifyQp, qpn, PARAM_BASE) == P.CmdStBadParam
    assert env.ctx[(KIND_QP, qpn)] == before
    check_no_errors(env)


@cocotb.test()
async def object_commands(dut):
    env, axil = await start(dut, 5, cycles=60000)
    # CreateQp installs the block with the engine's fields cleared, and the epoch goes on from
    # the QP's previous context
    env.ctx[(KIND_QP, 12)] = fset(QPC, random_qpc(env.rng, RESET), "common__epoch", 0xFF)
    block = random_qpc(env.rng, RTS)
    for path in ENGINE_FIELDS:
        block = fset(QPC, block, path, (1 << _locate(QPC, path)[1]) - 1)
    put_block(env, PARAM_BASE, MODIFY.pack(mask=0, common=block & ((1 << 256) - 1),
                                           req=block >> 256 & ((1 << 256) - 1), resp=block >> 512), 128)
    assert await command(env, axil, P.CmdCreateQp, 12, PARAM_BASE) == P.CmdStOk
    expect = fset(QPC, fset(QPC, block, "common__state", RESET), "common__epoch", 0)
    for path in ENGINE_FIELDS:
        expect = fset(QPC, expect, path, 0)
    for dst, src in (("req__una_psn", "req__next_psn"), ("req__retry_left", "req__retry_init"),
                     ("req__rnr_retry_left", "req__rnr_retry_init")):
        expect = fset(QPC, expect, dst, fget(QPC, block, src))
    assert env.ctx[(KIND_QP, 12)] == expect
    assert env.ctx_log[-2:] == [(OP_LOCK, KIND_QP, 12, 0), (OP_WRITE_UNLOCK, KIND_QP, 12, 7)]

    # checks of object and parameter
    assert await command(env, axil, P.CmdCreateQp, MAX_QPS, PARAM_BASE) == P.CmdStBadObject
    assert await command(env, axil, P.CmdCreateQp, 3, PARAM_BASE + 64) == P.CmdStBadParam
    assert await command(env, axil, P.CmdModifyQp, 0x1_0003, PARAM_BASE) == P.CmdStBadObject
    bad = fset(QPC, block, "common__svc", 3)
    put_block(env, PARAM_BASE + 128, MODIFY.pack(mask=0, common=bad & ((1 << 256) - 1)), 128)
    assert await command(env, axil, P.CmdCreateQp, 13, PARAM_BASE + 128) == P.CmdStBadParam
    assert (KIND_QP, 13) not in env.ctx
    assert await command(env, axil, 0x7F) == P.CmdStBadOpcode
    assert await command(env, axil, P.CmdNop) == P.CmdStOk

    # QP limit applies to commands
    await wr32(axil, REG["RegQpLimit"], 10)
    assert await command(env, axil, P.CmdDestroyQp, 12) == P.CmdStBadObject
    await wr32(axil, REG["RegQpLimit"], MAX_QPS)

    # DestroyQp: RESET, epoch + 1, epoch note, then the line is flushed
    env.ctx[(KIND_QP, 12)] = fset(QPC, env.ctx[(KIND_QP, 12)], "common__state", RTS)
    epoch = fget(QPC, env.ctx[(KIND_QP, 12)], "common__epoch")
    assert await command(env, axil, P.CmdDestroyQp, 12) == P.CmdStOk
    assert fget(QPC, env.ctx[(KIND_QP, 12)], "common__state") == RESET
    assert fget(QPC, env.ctx[(KIND_QP, 12)], "common__epoch") == epoch + 1
    assert env.epoch_notes[-1] == {"qpn": 12, "epoch": epoch + 1}
    assert env.ctx_log[-1][:3] == (OP_FLUSH, KIND_QP, 12)

    # Created again, the QP keeps counting: nothing stamped with an older epoch matches it
    assert await command(env, axil, P.CmdCreateQp, 12, PARAM_BASE) == P.CmdStOk
    assert fget(QPC, env.ctx[(KIND_QP, 12)], "common__epoch") == epoch + 2
    assert fget(QPC, env.ctx[(KIND_QP, 12)], "common__state") == RESET

    # CQ and SRQ contexts from a 32 B block; the block may sit in either half of a line
    cqc = env.rng.getrandbits(256)
    put_block(env, PARAM_BASE + 0x220, cqc, 32)
    assert await command(env, axil, P.CmdCreateCq, 40, PARAM_BASE + 0x220) == P.CmdStOk
    assert env.ctx[(KIND_CQ, 40)] == cqc
    assert await command(env, axil, P.CmdCreateCq, 40, PARAM_BASE + 0x208) == P.CmdStBadParam
    assert await command(env, axil, P.CmdCreateCq, 0x1_0000, PARAM_BASE) == P.CmdStBadObject
    assert await command(env, axil, P.CmdDestroyCq, 40) == P.CmdStOk
    assert env.ctx_log[-1][:3] == (OP_FLUSH, KIND_CQ, 40)
    srqc = fset(SRQC, env.rng.getrandbits(256), "valid", 0)
    put_block(env, PARAM_BASE + 0x300, srqc, 32)
    assert await command(env, axil, P.CmdCreateSrq, 7, PARAM_BASE + 0x300) == P.CmdStOk
    assert env.ctx[(KIND_SRQ, 7)] == fset(SRQC, srqc, "valid", 1)
    assert await command(env, axil, P.CmdDestroySrq, 7) == P.CmdStOk
    assert fget(SRQC, env.ctx[(KIND_SRQ, 7)], "valid") == 0
    assert env.ctx_log[-1][:3] == (OP_FLUSH, KIND_SRQ, 7)

    assert await command(env, axil, P.CmdDestroySrq, 0x1_0007) == P.CmdStBadObject
    assert await command(env, axil, P.CmdDestroyAh, 0x2_0000) == P.CmdStBadObject
    env.ctx_bad_nums = {(KIND_QP, 14)}
    assert await command(env, axil, P.CmdModifyQp, 14, PARAM_BASE) == P.CmdStBadObject
    env.ctx_bad_nums = set()

    # address handles: both commands drop the cached copy
    for opcode in (P.CmdCreateAh, P.CmdDestroyAh):
        assert await command(env, axil, opcode, 33) == P.CmdStOk
        assert env.ctx_log[-1][:3] == (OP_FLUSH, KIND_AH, 33)

    # DeregMr waits for the translation unit's answer
    env.valid_keys = {0x0000_2A11}
    assert await command(env, axil, P.CmdDeregMr, 0x0000_2A11) == P.CmdStOk
    assert await command(env, axil, P.CmdDeregMr, 0x0000_2B11) == P.CmdStBadObject
    assert [r["key"] for r in env.inv_log] == [0x2A11, 0x2B11]

    # a second start while busy is ignored
    env.ctx_stall = True
    await wr32(axil, REG["RegCmdOpcode"], P.CmdDestroyCq)
    status, _ = await rd32(axil, REG["RegCmdStatus"])
    assert status == P.CmdStBusy
    stat_word, _ = await rd32(axil, REG["RegStatus"])
    assert stat_word & 1
    await wr32(axil, REG["RegCmdOpcode"], 0x7F)
    await wr32(axil, REG["RegCmdObject"], 99)
    opcode, _ = await rd32(axil, REG["RegCmdOpcode"])
    obj, _ = await rd32(axil, REG["RegCmdObject"])
    assert (opcode, obj) == (P.CmdDestroyCq, 0x2B11)
    env.ctx_stall = False
    for _ in range(50):
        status, _ = await rd32(axil, REG["RegCmdStatus"])
        if status != P.CmdStBusy:
            break
    assert status == P.CmdStOk
    check_no_errors(env)


@cocotb.test()
async def destroy_waits_for_scheduler_exit(dut):
    """DESTROY_QP of a QP whose context is marked active moves it to RESET with one epoch note, then
    stays busy and flushes nothing until the scheduler's exit has cleared the mark. Doorbells of
    other QPs are taken meanwhile. The flush comes after the exit's write, so it takes the final send
    state with it."""
    env, axil = await start(dut, 31, cycles=60000)
    env.note_ready_rate = 1.0
    qpn, other = 20, 21
    ctx = fset(QPC, random_qpc(env.rng, RTS), "req__active", 1)
    env.ctx[(KIND_QP, qpn)] = ctx
    env.ctx[(KIND_QP, other)] = fset(QPC, random_qpc(env.rng, RTS), "req__sq_pi", 7)
    epoch = fget(QPC, ctx, "common__epoch")

    await wr32(axil, REG["RegCmdObject"], qpn)
    await wr32(axil, REG["RegCmdOpcode"], P.CmdDestroyQp)
    await ClockCycles(dut.clk, 400)
    await wr32(axil, REG["RegSqDoorbell"], 9 << 16 | other)
    await ClockCycles(dut.clk, 400)

    status, _ = await rd32(axil, REG["RegCmdStatus"])
    assert status == P.CmdStBusy, f"DESTROY_QP ended with {status:#x} while the QP was active"
    assert fget(QPC, env.ctx[(KIND_QP, qpn)], "common__state") == RESET
    assert env.epoch_notes == [{"qpn": qpn, "epoch": (epoch + 1) % 256}]
    assert not [e for e in env.ctx_log if e[0] == OP_FLUSH], "flush issued while the QP was active"
    assert env.notes == [{"qpn": other, "sq_pi": 9, "from_ring": 0, "drain": 0}]

    # the exit writes the send state and clears the mark under the lock
    while env.ctx_held is not None:
        await RisingEdge(dut.clk)
    final = fset(QPC, fset(QPC, env.ctx[(KIND_QP, qpn)], "req__active", 0), "req__next_psn", 0x12345B)
    env.ctx[(KIND_QP, qpn)] = final
    exit_at = len(env.ctx_log)
    for _ in range(400):
        status, _ = await rd32(axil, REG["RegCmdStatus"])
        if status != P.CmdStBusy:
            break
    assert status == P.CmdStOk
    flushes = [e for e in env.ctx_log[exit_at:] if e[0] == OP_FLUSH]
    assert flushes == [(OP_FLUSH, KIND_QP, qpn, 0)]
    assert env.ctx_log[-1][0] == OP_FLUSH
    assert env.ctx[(KIND_QP, qpn)] == final
    assert len(env.epoch_notes) == 1
    check_no_errors(env)


@cocotb.test()
async def doorbells(dut):
    env, axil = await start(dut, 6, cycles=60000)
    env.note_ready_rate = 1.0
    qps = {1: RTS, 2: INIT, 3: RESET, 4: SQD, 5: RTS}
    for qpn, state in qps.items():
        ctx = fset(QPC, random_qpc(env.rng, state), "req__sq_pi", 100)
        env.ctx[(KIND_QP, qpn)] = fset(QPC, ctx, "common__rq_pi", 200)
    drops = 0

    async def counter(index):
        value, _ = await rd32(axil, REG["RegCounterBase"] + 4 * index)
        return value

    # SQ doorbells: RTS gets a note, other live states only the index, RESET drops
    for qpn, state in qps.items():
        await wr32(axil, REG["RegSqDoorbell"], 105 << 16 | qpn)
    await settle(env)
    for qpn, state in qps.items():
        expect = 100 if state == RESET else 105
        assert fget(QPC, env.ctx[(KIND_QP, qpn)], "req__sq_pi") == expect, f"QP {qpn}"
    drops += 1
    assert env.notes == [{"qpn": 1, "sq_pi": 105, "from_ring": 0, "drain": 0},
                         {"qpn": 5, "sq_pi": 105, "from_ring": 0, "drain": 0}]
    assert await counter(P.CntDoorbellDrops) == drops

    # QPN at or above QP_LIMIT is dropped without touching a context
    await wr32(axil, REG["RegQpLimit"], 5)
    lock_count = len(env.ctx_log)
    await wr32(axil, REG["RegSqDoorbell"], 110 << 16 | 5)
    await wr32(axil, REG["RegRqDoorbell"], 210 << 16 | 6)
    await settle(env)
    drops += 2
    assert len(env.ctx_log) == lock_count
    assert await counter(P.CntDoorbellDrops) == drops
    await wr32(axil, REG["RegQpLimit"], MAX_QPS)

    # a number the context cache refuses is a drop too
    env.ctx_bad_nums = {(KIND_QP, 2), (KIND_CQ, 9)}
    await wr32(axil, REG["RegRqDoorbell"], 300 << 16 | 2)
    await wr32(axil, REG["RegCqDoorbell"], 3 << 16 | 9)
    await settle(env)
    env.ctx_bad_nums = set()
    drops += 2
    assert await counter(P.CntDoorbellDrops) == drops
    assert fget(QPC, env.ctx[(KIND_QP, 2)], "common__rq_pi") == 200

    # an index behind the context is ignored, and is not a drop
    await wr32(axil, REG["RegSqDoorbell"], 104 << 16 | 1)
    await wr32(axil, REG["RegSqDoorbell"], 105 << 16 | 1)
    await settle(env)
    assert fget(QPC, env.ctx[(KIND_QP, 1)], "req__sq_pi") == 105
    assert len(env.notes) == 2
    # wrap of the 16-bit index counts as forward
    env.ctx[(KIND_QP, 1)] = fset(QPC, env.ctx[(KIND_QP, 1)], "req__sq_pi", 0xFFF0)
    await wr32(axil, REG["RegSqDoorbell"], 0x0003 << 16 | 1)
    await settle(env)
    assert fget(QPC, env.ctx[(KIND_QP, 1)], "req__sq_pi") == 3
    assert env.notes[-1] == {"qpn": 1, "sq_pi": 3, "from_ring": 0, "drain": 0}

    # RQ doorbells
    for qpn in (1, 2, 3):
        await wr32(axil, REG["RegRqDoorbell"], 201 << 16 | qpn)
    await settle(env)
    assert [fget(QPC, env.ctx[(KIND_QP, q)], "common__rq_pi") for q in (1, 2, 3)] == [201, 201, 200]
    drops += 1
    assert await counter(P.CntDoorbellDrops) == drops

    # SRQ doorbells: a valid SRQ takes the index, an invalid one drops
    env.ctx[(KIND_SRQ, 4)] = fset(SRQC, fset(SRQC, 0, "valid", 1), "pi", 7)
    env.ctx[(KIND_SRQ, 5)] = fset(SRQC, 0, "pi", 7)
    await wr32(axil, REG["RegSrqDoorbell"], 9 << 16 | 4)
    await wr32(axil, REG["RegSrqDoorbell"], 9 << 16 | 5)
    await settle(env)
    assert fget(SRQC, env.ctx[(KIND_SRQ, 4)], "pi") == 9
    assert fget(SRQC, env.ctx[(KIND_SRQ, 5)], "pi") == 7
    drops += 1
    assert await counter(P.CntDoorbellDrops) == drops

    # SRQ limit arm: written as given on a valid SRQ, 0 disarms, an invalid SRQ drops
    await wr32(axil, REG["RegSrqArm"], 0x1234 << 16 | 4)
    await wr32(axil, REG["RegSrqArm"], 3 << 16 | 5)
    await settle(env)
    assert fget(SRQC, env.ctx[(KIND_SRQ, 4)], "limit") == 0x1234
    assert fget(SRQC, env.ctx[(KIND_SRQ, 4)], "pi") == 9
    assert fget(SRQC, env.ctx[(KIND_SRQ, 5)], "limit") == 0
    drops += 1
    assert await counter(P.CntDoorbellDrops) == drops
    await wr32(axil, REG["RegSrqArm"], 4)
    await settle(env)
    assert fget(SRQC, env.ctx[(KIND_SRQ, 4)], "limit") == 0

    # CQ consumer index and arm
    cqc = fset(CQC, fset(CQC, env.rng.getrandbits(256), "ci", 30), "arm", 0)
    env.ctx[(KIND_CQ, 8)] = cqc
    await wr32(axil, REG["RegCqDoorbell"], 31 << 16 | 8)
    await wr32(axil, REG["RegCqArm"], 0xFFFC_0000 | 2 << 16 | 8)
    await settle(env)
    assert env.ctx[(KIND_CQ, 8)] == fset(CQC, fset(CQC, cqc, "ci", 31), "arm", 2)
    # an arm never weakens the one set, and type 3 is ignored
    for arm, expect in ((1, 1), (2, 1), (3, 1), (0, 0), (3, 0), (2, 2), (3, 2), (1, 1)):
        await wr32(axil, REG["RegCqArm"], arm << 16 | 8)
        await settle(env)
        assert fget(CQC, env.ctx[(KIND_CQ, 8)], "arm") == expect, f"arm {arm}"

    # the B response does not wait for the context
    env.ctx_stall = True
    await ClockCycles(dut.clk, 10)
    log_len = len(env.ctx_log)
    await wr32(axil, REG["RegRqDoorbell"], 202 << 16 | 1)
    status, _ = await rd32(axil, REG["RegStatus"])
    assert status & 0b1010, "doorbell not pending after its B response"
    assert fget(QPC, env.ctx[(KIND_QP, 1)], "common__rq_pi") != 202 or len(env.ctx_log) > log_len
    # fill the queue; the writes beyond it stall and finish once the context answers
    async def release():
        await ClockCycles(dut.clk, 300)
        env.ctx_stall = False

    cocotb.start_soon(release())
    start_cycle = env.cycle
    done_cycles = []
    for i in range(12):
        await wr32(axil, REG["RegCqDoorbell"], (32 + i) << 16 | 8)
        done_cycles.append(env.cycle - start_cycle)
    assert done_cycles[0] < 20 and done_cycles[-1] >= 300, done_cycles
    await settle(env)
    assert fget(QPC, env.ctx[(KIND_QP, 1)], "common__rq_pi") == 202
    assert fget(CQC, env.ctx[(KIND_CQ, 8)], "ci") == 43
    check_no_errors(env)


@cocotb.test()
async def counters_sum_pulses(dut):
    env, axil = await start(dut, 7)
    units = ("rxp", "txb", "rsp", "rqc", "cqe", "sch", "dma")
    expect = [0] * P.NumCounters
    # the DMA drives two rows, its reads and its writes
    for _ in range(200):
        pulses = {u: env.rng.getrandbits(P.NumCounters * (2 if u == "dma" else 1)) for u in units}
        env.cnt_pulses.append(pulses)
        for u in units:
            for c in range(P.NumCounters):
                expect[c] += (pulses[u] >> c & 1) + (pulses[u] >> (c + P.NumCounters) & 1)
    # every source on the same counter in one cycle
    pkey = {u: 1 << P.CntDropPkey for u in units}
    pkey["dma"] |= 1 << (P.CntDropPkey + P.NumCounters)
    env.cnt_pulses.append(pkey)
    expect[P.CntDropPkey] += len(units) + 1
    await ClockCycles(dut.clk, 220)
    for c in range(P.NumCounters):
        got, resp = await rd32(axil, REG["RegCounterBase"] + 4 * c)
        assert resp == OKAY and got == expect[c], f"counter {c}: {got} vs {expect[c]}"
    # clear on write of any value; pulses in the clear's own cycle are kept
    for _ in range(60):
        env.cnt_pulses.append({u: env.rng.getrandbits(1) << 3 for u in units})
    env.cnt_log.clear()
    await ClockCycles(dut.clk, 10)
    assert await wr32(axil, REG["RegCounterBase"] + 4 * 3, 0x1234) == OKAY
    await ClockCycles(dut.clk, 60)
    clears = [i for i, (_, index) in enumerate(env.cnt_log) if index is not None]
    assert len(clears) == 1 and env.cnt_log[clears[0]][1] == 3
    kept = sum(p.get(u, 0) >> 3 & 1 for p, _ in env.cnt_log[clears[0]:] for u in units)
    before = sum(p.get(u, 0) >> 3 & 1 for p, _ in env.cnt_log[:clears[0]] for u in units)
    assert before > 0 and kept > 0
    got, _ = await rd32(axil, REG["RegCounterBase"] + 4 * 3)
    assert got == kept, f"counter 3 after clear: {got}, expected {kept}"
    got, _ = await rd32(axil, REG["RegCounterBase"] + 4 * 4)
    assert got == expect[4]
    check_no_errors(env)


@cocotb.test()
async def deferred_ring(dut):
    env, axil = await start(dut, 8, cycles=80000)
    env.note_ready_rate = 1.0
    await wr32(axil, REG["RegDeferSendBaseLo"], RING_BASE)
    await wr32(axil, REG["RegDeferSendBaseHi"], 0)
    qpns = [3, 17, 40, 9]
    for qpn in qpns:
        ctx = fset(QPC, random_qpc(env.rng, RTS), "req__sq_pi", 0x100 + qpn)
        env.ctx[(KIND_QP, qpn)] = ctx
    env.defer_queue += [3, 17, 3, 40, 17, 9]
    await settle(env)
    # each QP once, in order, each with its flag set
    assert len(env.wr_log) == 4
    for i, qpn in enumerate(qpns):
        req, _ = env.wr_log[i]
        assert req["addr"] == RING_BASE + 4 * i and req["len"] == 4
        assert int.from_bytes(env.mem_read(RING_BASE + 4 * i, 4), "little") == qpn
        assert fget(QPC, env.ctx[(KIND_QP, qpn)], "common__in_defer_ring") == 1
    assert int(dut.dbc_sch_defer_pending_o.value) == 1
    status, _ = await rd32(axil, REG["RegStatus"])
    assert status & 0b100

    # pops: room lets the head go, with from_ring and the context's producer index
    env.ctx[(KIND_QP, 40)] = fset(QPC, env.ctx[(KIND_QP, 40)], "common__state", SQD)
    env.room = 1
    await settle(env)
    env.room = 0
    assert int(dut.dbc_sch_defer_pending_o.value) == 0
    reads = [r for r in env.rd_log if r["cookie"] == 1]
    assert [r["addr"] for r in reads] == [RING_BASE + 4 * i for i in range(4)]
    assert env.notes == [{"qpn": q, "sq_pi": 0x100 + q, "from_ring": 1, "drain": 0} for q in (3, 17, 9)]
    for qpn in qpns:
        assert fget(QPC, env.ctx[(KIND_QP, qpn)], "common__in_defer_ring") == 0

    # an entry above a lowered QP_LIMIT is dropped when it pops
    env.room = 0
    env.ctx[(KIND_QP, 50)] = random_qpc(env.rng, RTS)
    env.defer_queue.append(50)
    await settle(env)
    await wr32(axil, REG["RegQpLimit"], 40)
    locks = len(env.ctx_log)
    env.room = 1
    await settle(env)
    env.room = 0
    await wr32(axil, REG["RegQpLimit"], MAX_QPS)
    assert int(dut.dbc_sch_defer_pending_o.value) == 0
    assert len(env.ctx_log) == locks and len(env.notes) == 3
    env.ctx[(KIND_QP, 50)] = fset(QPC, env.ctx[(KIND_QP, 50)], "common__in_defer_ring", 0)

    # a QP can be queued again once it left, and the ring wraps after MAX_QPS entries
    for qpn in range(MAX_QPS):
        env.ctx[(KIND_QP, qpn)] = fset(QPC, random_qpc(env.rng, RTS), "req__sq_pi", qpn)
    env.defer_queue += list(range(MAX_QPS))
    await settle(env)
    assert len(env.wr_log) == 5 + MAX_QPS
    assert env.wr_log[-1][0]["addr"] == RING_BASE + 4 * ((5 + MAX_QPS - 1) % MAX_QPS)
    # the ring is full: another append waits, then goes after a pop
    env.ctx[(KIND_QP, 0)] = fset(QPC, env.ctx[(KIND_QP, 0)], "common__in_defer_ring", 0)
    env.defer_queue.append(0)
    await ClockCycles(dut.clk, 100)
    assert len(env.wr_log) == 5 + MAX_QPS
    env.room = 1
    await settle(env)
    # the stale first entry of QP 0 found its flag clear when it popped, so only one note for it
    assert len(env.wr_log) == 6 + MAX_QPS
    ring_notes = env.notes[3:]
    assert [n["qpn"] for n in ring_notes] == list(range(1, MAX_QPS)) + [0]
    assert all(n["from_ring"] for n in ring_notes)
    check_no_errors(env)


@cocotb.test()
async def ring_entry_read_fails(dut):
    """A ring entry whose read fails is popped and reported to the completion unit as a ring
    error naming its index, with no QP and no CQE, and the other entries pop as usual. Its QP
    keeps its flag, and REQUEUE_QP with the QPN that software reads at that index appends it
    again. The flush of a QP that owed one is kept in its context and handed over at the pop."""
    env, axil = await start(dut, 14, cycles=80000)
    env.note_ready_rate = 1.0
    env.flush_ready_rate = 1.0
    await wr32(axil, REG["RegDeferSendBaseLo"], RING_BASE)
    await wr32(axil, REG["RegDeferSendBaseHi"], 0)
    qpns = [12, 7, 25, 30]
    for qpn in qpns:
        env.ctx[(KIND_QP, qpn)] = fset(QPC, random_qpc(env.rng, RTS), "req__sq_pi", 0x40 + qpn)
    env.defer_queue += qpns
    await settle(env)
    assert len(env.wr_log) == 4
    env.rd_fail_once.add(RING_BASE + 4 * 1)
    env.room = 1
    await settle(env)
    env.room = 0
    assert int(dut.dbc_sch_defer_pending_o.value) == 0
    assert env.flush_notes == [{"qpn": 1, "fatal": 1, "cause": P.ErrHostBus, "sq_from": 0, "sq_to": 0,
                                "send_cqn": 0, "rq_from": 0, "rq_to": 0, "recv_cqn": 0,
                                "recv_failed": 0, "last_wqe": 0, "ring_error": 1}]
    assert env.notes == [{"qpn": q, "sq_pi": 0x40 + q, "from_ring": 1, "drain": 0} for q in (12, 25, 30)]
    assert fget(QPC, env.ctx[(KIND_QP, 7)], "common__in_defer_ring") == 1
    for qpn in (12, 25, 30):
        assert fget(QPC, env.ctx[(KIND_QP, qpn)], "common__in_defer_ring") == 0

    # Software reads the QPN at the reported index and queues it again; a QP whose flag is clear
    # is left alone
    lost = int.from_bytes(env.mem_read(RING_BASE + 4 * env.flush_notes[0]["qpn"], 4), "little")
    assert lost == 7
    assert await command(env, axil, P.CmdRequeueQp, 12) == P.CmdStOk
    assert await command(env, axil, P.CmdRequeueQp, lost) == P.CmdStOk
    assert await command(env, axil, P.CmdRequeueQp, MAX_QPS) == P.CmdStBadObject
    await settle(env)
    assert len(env.wr_log) == 5
    assert int.from_bytes(env.mem_read(RING_BASE + 4 * 4, 4), "little") == 7
    assert fget(QPC, env.ctx[(KIND_QP, 7)], "common__in_defer_ring") == 1
    env.room = 1
    await settle(env)
    assert [n["qpn"] for n in env.notes[3:]] == [7]
    assert len(env.flush_notes) == 1

    # A QP in ERR that owes its flush loses its entry in the same way, and the flush reaches
    # the completion unit when the entry that REQUEUE_QP wrote pops
    env.room = 0
    ctx = fset(QPC, random_qpc(env.rng, ERROR), "common__use_srq", 0)
    ctx = fset(QPC, ctx, "common__flush_owed", 1)
    ctx = fset(QPC, ctx, "common__flush_cause", P.ErrRetryExc)
    env.ctx[(KIND_QP, 40)] = ctx
    env.defer_queue.append(40)
    await settle(env)
    env.ctx[(KIND_QP, 40)] = fset(QPC, fset(QPC, env.ctx[(KIND_QP, 40)], "common__state", ERROR),
                                  "common__flush_owed", 1)
    owed = env.ctx[(KIND_QP, 40)]
    env.rd_fail_once.add(RING_BASE + 4 * 5)
    env.room = 1
    await settle(env)
    assert [(n["qpn"], n["ring_error"]) for n in env.flush_notes[1:]] == [(5, 1)]
    assert fget(QPC, env.ctx[(KIND_QP, 40)], "common__flush_owed") == 1
    assert await command(env, axil, P.CmdRequeueQp, 40) == P.CmdStOk
    await settle(env)
    assert env.flush_notes[2:] == [flush_note(owed, 40, True, cause=P.ErrRetryExc)]
    assert fget(QPC, env.ctx[(KIND_QP, 40)], "common__flush_owed") == 0
    assert fget(QPC, env.ctx[(KIND_QP, 40)], "common__in_defer_ring") == 0
    check_no_errors(env)


@cocotb.test()
async def ring_entry_write_fails(dut):
    """Ring appends whose writes fail are each reported to the completion unit as a ring error
    naming the entry's index, one note each, even when they fail back to back, and each QP is
    appended again with its flag still set. No more appends are in flight than the failure queue
    can hold."""
    env, axil = await start(dut, 15, cycles=80000)
    env.note_ready_rate = 1.0
    env.flush_ready_rate = 0.3
    await wr32(axil, REG["RegDeferSendBaseLo"], RING_BASE)
    await wr32(axil, REG["RegDeferSendBaseHi"], 0)
    qpns = list(range(2, 14))
    for qpn in qpns:
        env.ctx[(KIND_QP, qpn)] = random_qpc(env.rng, RTS)
    failed = [1, 2, 3, 4, 5, 9]
    env.wr_fail_addrs = {RING_BASE + 4 * index for index in failed}
    env.defer_queue += qpns
    most = 0
    for _ in range(3000):
        await RisingEdge(dut.clk)
        most = max(most, int(dut.u_host.wr_pend_q.value) + int(dut.u_host.lost_count.value))
        if len(env.wr_log) == len(qpns) + len(failed) and len(env.flush_notes) == len(failed):
            break
    await settle(env)
    assert len(env.wr_log) == len(qpns) + len(failed)
    assert most <= 4, f"{most} ring writes and failures outstanding"
    assert [(n["qpn"], n["ring_error"], n["fatal"], n["cause"]) for n in env.flush_notes] == \
        [(index, 1, 1, P.ErrHostBus) for index in failed]
    # Appends and the appends again interleave in the ring, so an entry written again can land
    # on a failing index and be written once more. Every QP ends up in exactly one entry that
    # the host kept.
    written = [beat["data"] & 0xFFFF for _, beat in env.wr_log]
    kept = [qpn for index, qpn in enumerate(written) if index not in failed]
    assert sorted(kept) == sorted(qpns), f"ring writes {written}, failing indexes {failed}"
    for qpn in qpns:
        assert fget(QPC, env.ctx[(KIND_QP, qpn)], "common__in_defer_ring") == 1

    # Every entry pops; the lost ones hold what the host left there, and each QP leaves once
    env.room = 1
    await settle(env)
    assert sorted(n["qpn"] for n in env.notes) == sorted(qpns)
    check_no_errors(env)


@cocotb.test()
async def owed_flush_waits_for_ring_room(dut):
    """With four ring writes waiting for their responses, an error that has to owe its flush
    moves its QP to ERR and owes the flush at once, and only the QP's append waits, without a
    lock, until a response has come."""
    env, axil = await start(dut, 16, cycles=60000)
    env.note_ready_rate = 1.0
    await wr32(axil, REG["RegDeferSendBaseLo"], RING_BASE)
    await wr32(axil, REG["RegDeferSendBaseHi"], 0)
    for qpn in range(20, 26):
        env.ctx[(KIND_QP, qpn)] = fset(QPC, random_qpc(env.rng, RTS), "common__use_srq", 0)
    before = env.ctx[(KIND_QP, 25)]

    # A flush note waits, and four appends wait for their write responses
    env.flush_ready_rate = 0.0
    env.err_queues["rsp"].append(ERR.pack(qpn=20, cause=P.ErrRemoteNak))
    for _ in range(200):
        await RisingEdge(dut.clk)
        if int(dut.dbc_cqe_flush_valid_o.value):
            break
    env.wr_done_delay = (400, 400)
    env.defer_queue += [21, 22, 23, 24]
    for _ in range(200):
        await RisingEdge(dut.clk)
        if len(env.wr_log) == 4:
            break
    await ClockCycles(dut.clk, 2)
    assert len(env.wr_log) == 4 and not int(dut.u_host.ring_room_o.value)
    mark = len(env.ctx_log)
    env.err_queues["rqc"].append(ERR.pack(qpn=25, cause=P.ErrRetryExc))
    await ClockCycles(dut.clk, 100)
    ctx = env.ctx[(KIND_QP, 25)]
    assert fget(QPC, ctx, "common__state") == ERROR and fget(QPC, ctx, "common__flush_owed") == 1
    assert fget(QPC, ctx, "common__flush_cause") == P.ErrRetryExc
    assert fget(QPC, ctx, "common__in_defer_ring") == 0, "QP 25 queued without ring room"
    assert fget(QPC, ctx, "req__sq_ci") == fget(QPC, before, "req__sq_ci")
    assert env.ctx_held is None, f"line {env.ctx_held} held through the wait"
    assert len(env.wr_log) == 4 and int(dut.u_seq.busy_o.value)

    for _ in range(2000):
        await RisingEdge(dut.clk)
        if len(env.wr_log) == 5 and not int(dut.u_seq.busy_o.value):
            break
    ctx = env.ctx[(KIND_QP, 25)]
    assert fget(QPC, ctx, "common__state") == ERROR and fget(QPC, ctx, "common__flush_owed") == 1
    assert fget(QPC, ctx, "common__in_defer_ring") == 1
    assert int.from_bytes(env.mem_read(RING_BASE + 4 * 4, 4), "little") == 25
    assert len([e for e in env.ctx_log[mark:] if e[0] == OP_LOCK and e[2] == 25]) == 2
    check_no_errors(env)


@cocotb.test()
async def error_requests(dut):
    env, axil = await start(dut, 9, cycles=60000)
    cases = [  # qpn, state, svc, port, expected state
        (1, RTS, RC, "rsp", ERROR), (2, RTS, UC, "sch", SQE), (3, RTS, UD, "rqc", SQE),
        (4, RTS, UC, "rsp", ERROR), (5, SQE, UD, "cqe", ERROR), (6, RTR, RC, "sch", ERROR),
        (7, ERROR, RC, "rsp", ERROR), (8, RESET, RC, "rqc", RESET), (9, SQE, UC, "sch", SQE),
    ]
    before = {}
    for qpn, state, svc, port, _ in cases:
        env.ctx[(KIND_QP, qpn)] = random_qpc(env.rng, state, svc)
        before[qpn] = env.ctx[(KIND_QP, qpn)]
    # all four ports at once
    for qpn, _, _, port, _ in cases:
        env.err_queues[port].append(ERR.pack(qpn=qpn, cause=P.ErrRemoteNak))
    env.err_queues["cqe"].append(ERR.pack(qpn=MAX_QPS + 1, cause=P.ErrCqOverflow))
    await settle(env)
    expect_notes = []
    for qpn, state, _, _, new in cases:
        after = env.ctx[(KIND_QP, qpn)]
        epoch = fget(QPC, before[qpn], "common__epoch")
        if new == state:
            assert after == before[qpn], f"QP {qpn} changed"
        else:
            assert fget(QPC, after, "common__state") == new, f"QP {qpn}"
            assert fget(QPC, after, "common__epoch") == (epoch + 1) % 256
            changed = fset(QPC, fset(QPC, after, "common__state", state), "common__epoch", epoch)
            assert changed == flushed(before[qpn], new == ERROR)
            expect_notes.append({"qpn": qpn, "epoch": (epoch + 1) % 256})
    key = lambda n: n["qpn"]  # noqa: E731
    assert sorted(env.epoch_notes, key=key) == sorted(expect_notes, key=key)
    # a flush note for each error that moved its QP: QP-fatal for ERR, none for an ERR QP
    expect_flush = [flush_note(before[qpn], qpn, new == ERROR,
                               cause=P.ErrRemoteNak if new == ERROR else 0)
                    for qpn, state, _, _, new in cases if new != state]
    assert sorted(env.flush_notes, key=key) == sorted(expect_flush, key=key)

    # ModifyQp into ERR flushes too, with no QP-fatal event
    env.ctx[(KIND_QP, 10)] = random_qpc(env.rng, RTS)
    before10 = env.ctx[(KIND_QP, 10)]
    epoch = fget(QPC, before10, "common__epoch")
    put_block(env, PARAM_BASE, modify_block(1, {"common": ERROR}), 128)
    assert await command(env, axil, P.CmdModifyQp, 10, PARAM_BASE) == P.CmdStOk
    await settle(env, 10)
    assert env.epoch_notes[-1] == {"qpn": 10, "epoch": (epoch + 1) % 256}
    assert env.flush_notes[len(expect_flush):] == [flush_note(before10, 10, True)]

    # SQE and SQD back to RTS note the scheduler when the send queue holds work
    env.note_ready_rate = 1.0
    for qpn, state, pi, ci in ((11, SQE, 5, 2), (12, SQD, 7, 7), (13, RTR, 9, 1)):
        ctx = fset(QPC, fset(QPC, random_qpc(env.rng, state), "req__sq_pi", pi), "req__sq_ci", ci)
        env.ctx[(KIND_QP, qpn)] = ctx
        put_block(env, PARAM_BASE, modify_block(1, {"common": RTS}), 128)
        assert await command(env, axil, P.CmdModifyQp, qpn, PARAM_BASE) == P.CmdStOk
    await settle(env)
    assert env.notes == [{"qpn": 11, "sq_pi": 5, "from_ring": 0, "drain": 0},
                         {"qpn": 13, "sq_pi": 9, "from_ring": 0, "drain": 0}]

    # A placement failure of an open message marks the receive WQE that its SEND claimed, with
    # or without an SRQ, and nothing where no SEND holds one
    mark = len(env.flush_notes)
    open_cases = [  # qpn, place_kind, use_srq, msg_open
        (14, 1, 0, 1), (15, 1, 1, 1), (16, 0, 0, 1), (17, 1, 0, 0)]
    before = {}
    for qpn, kind, srq, _ in open_cases:
        ctx = random_qpc(env.rng, RTS)
        for path, value in (("resp__place_kind", kind), ("common__use_srq", srq)):
            ctx = fset(QPC, ctx, path, value)
        env.ctx[(KIND_QP, qpn)] = ctx
        before[qpn] = ctx
    for qpn, _, _, msg_open in open_cases:
        env.err_queues["rsp"].append(ERR.pack(qpn=qpn, cause=P.ErrHostBus, msg_open=msg_open))
        await settle(env)
    expect = [flush_note(before[qpn], qpn, True, cause=P.ErrHostBus, msg_open=msg_open)
              for qpn, _, _, msg_open in open_cases]
    assert [n["recv_failed"] for n in expect] == [1, 1, 0, 0]
    assert env.flush_notes[mark:] == expect
    check_no_errors(env)


@cocotb.test()
async def flush_on_post(dut):
    """WQEs posted to a queue that is being flushed: an SQ doorbell in ERR or SQE and an RQ
    doorbell in ERR move the consumer index along and ask for a flush of the new WQEs. An RQ in
    SQE keeps working, an SRQ is never the QP's to flush, and a stale index changes nothing."""
    env, axil = await start(dut, 10, cycles=60000)
    cases = [  # qpn, state, use_srq, doorbell, index ahead
        (20, ERROR, 0, "sq", 1), (21, ERROR, 0, "rq", 1), (22, SQE, 0, "sq", 1),
        (23, SQE, 0, "rq", 1), (24, ERROR, 1, "rq", 1), (25, ERROR, 0, "sq", 0),
        (26, RTS, 0, "rq", 1),
    ]
    before = {}
    for qpn, state, srq, _, _ in cases:
        ctx = fset(QPC, random_qpc(env.rng, state, svc=UD if state == SQE else RC),
                   "common__use_srq", srq)
        for path in ("req__sq_pi", "req__sq_ci", "common__rq_pi", "common__rq_ci"):
            ctx = fset(QPC, ctx, path, 0xFFFE)
        env.ctx[(KIND_QP, qpn)] = ctx
        before[qpn] = ctx
    expect = []
    for qpn, state, srq, bell, ahead in cases:
        index = 0x0003 if ahead else 0xFFF0
        reg = REG["RegSqDoorbell"] if bell == "sq" else REG["RegRqDoorbell"]
        await wr32(axil, reg, index << 16 | qpn)
        await settle(env, 20)
        after = env.ctx[(KIND_QP, qpn)]
        ctx = before[qpn]
        if not ahead:
            assert after == ctx, f"QP {qpn}: a stale doorbell changed the context"
            continue
        if bell == "sq":
            ctx = fset(QPC, fset(QPC, ctx, "req__sq_pi", index), "req__sq_ci", index)
            expect.append(flush_note(before[qpn], qpn, False, sq=(0xFFFE, index)))
        else:
            ctx = fset(QPC, ctx, "common__rq_pi", index)
            if state == ERROR and not srq:
                ctx = fset(QPC, ctx, "common__rq_ci", index)
                expect.append(flush_note(before[qpn], qpn, False, sq=(0, 0), rq=(0xFFFE, index)))
        assert after == ctx, f"QP {qpn} in {STATE_NAMES[state]}: {bell} doorbell"
    assert env.flush_notes == expect
    assert not env.notes, "a flushed queue told the scheduler of work"

    # ERR from RESET has nothing posted to flush; ERR from ERR changes nothing
    for qpn, state in ((27, RESET), (28, ERROR)):
        env.ctx[(KIND_QP, qpn)] = random_qpc(env.rng, state)
        put_block(env, PARAM_BASE, modify_block(1, {"common": ERROR}), 128)
        assert await command(env, axil, P.CmdModifyQp, qpn, PARAM_BASE) == P.CmdStOk
    await settle(env, 20)
    assert env.flush_notes == expect
    check_no_errors(env)


@cocotb.test()
async def flush_owed_while_note_waits(dut):
    """While a flush note waits for the completion unit, errors, doorbells and commands are
    still taken. A QP that needs a flush in that time owes it: it keeps its consumer indices,
    is marked and goes to the deferred ring, and its pop hands the note over."""
    env, axil = await start(dut, 12, cycles=60000)
    await wr32(axil, REG["RegDeferSendBaseLo"], RING_BASE)
    await wr32(axil, REG["RegDeferSendBaseHi"], 0)
    env.note_ready_rate = 1.0
    ranges = {30: (2, 5, 1, 3), 31: (10, 12, 4, 6), 32: (0, 0, 0, 0), 33: (7, 9, 0, 2),
              34: (3, 4, 5, 8), 35: (1, 3, 0, 0)}
    svcs = {33: UC, 35: UD}
    for qpn, (sq_ci, sq_pi, rq_ci, rq_pi) in ranges.items():
        ctx = random_qpc(env.rng, RTS, svcs.get(qpn, RC))
        for path, value in (("req__sq_ci", sq_ci), ("req__sq_pi", sq_pi), ("common__rq_ci", rq_ci),
                            ("common__rq_pi", rq_pi), ("common__use_srq", 0)):
            ctx = fset(QPC, ctx, path, value)
        env.ctx[(KIND_QP, qpn)] = ctx
    before = dict(env.ctx)

    async def until(condition, limit, text):
        for _ in range(limit):
            await RisingEdge(dut.clk)
            if condition():
                return
        raise AssertionError(text)

    # QP 30's note waits
    env.flush_ready_rate = 0.0
    env.err_queues["rsp"].append(ERR.pack(qpn=30, cause=P.ErrRemoteNak))
    await until(lambda: int(dut.dbc_cqe_flush_valid_o.value), 200, "no flush note for QP 30")

    def state(qpn):
        return fget(QPC, env.ctx[(KIND_QP, qpn)], "common__state")

    # An overflow error, an SQE error and a receive error on the SQE QP are applied meanwhile
    env.err_queues["cqe"].append(ERR.pack(qpn=31, cause=P.ErrCqOverflow))
    env.err_queues["sch"].append(ERR.pack(qpn=33, cause=P.ErrLocalOp))
    await until(lambda: state(31) == ERROR and state(33) == SQE, 400,
                "errors held behind the flush note")
    env.err_queues["rsp"].append(ERR.pack(qpn=33, cause=P.ErrRespInvalid))
    await until(lambda: state(33) == ERROR, 400, "error held behind the flush note")

    # A doorbell of a live QP, a doorbell of a QP that owes its flush, and commands
    await wr32(axil, REG["RegSqDoorbell"], 3 << 16 | 32)
    await wr32(axil, REG["RegSqDoorbell"], 14 << 16 | 31)
    put_block(env, PARAM_BASE, modify_block(1, {"common": ERROR}), 128)
    assert await command(env, axil, P.CmdModifyQp, 34, PARAM_BASE) == P.CmdStOk
    env.err_queues["sch"].append(ERR.pack(qpn=35, cause=P.ErrLocalLen))
    await until(lambda: state(35) == SQE, 400, "error held behind the flush note")
    put_block(env, PARAM_BASE, modify_block(1, {"common": RTS}), 128)
    assert await command(env, axil, P.CmdModifyQp, 35, PARAM_BASE) == P.CmdStBadState
    assert await command(env, axil, P.CmdNop) == P.CmdStOk
    await until(lambda: env.notes, 400, "SQ doorbell held behind the flush note")
    assert env.notes == [{"qpn": 32, "sq_pi": 3, "from_ring": 0, "drain": 0}]
    assert int(dut.dbc_cqe_flush_valid_o.value) and not env.flush_notes

    # Owed flushes: state changed, indices kept, one ring entry each, in order
    expect_state = {31: ERROR, 33: ERROR, 34: ERROR, 35: SQE}
    expect_cause = {31: P.ErrCqOverflow, 33: P.ErrRespInvalid, 34: 0, 35: 0}
    owed = {}
    for qpn, state in expect_state.items():
        ctx = env.ctx[(KIND_QP, qpn)]
        sq_ci, sq_pi, rq_ci, rq_pi = ranges[qpn]
        assert fget(QPC, ctx, "common__state") == state, f"QP {qpn}"
        assert fget(QPC, ctx, "common__flush_owed") == 1, f"QP {qpn}"
        assert fget(QPC, ctx, "common__flush_cause") == expect_cause[qpn], f"QP {qpn}"
        assert fget(QPC, ctx, "common__in_defer_ring") == 1, f"QP {qpn}"
        assert fget(QPC, ctx, "req__sq_ci") == sq_ci and fget(QPC, ctx, "common__rq_ci") == rq_ci
        owed[qpn] = ctx
    assert fget(QPC, env.ctx[(KIND_QP, 31)], "req__sq_pi") == 14

    # QUERY_QP reads the state and the mark back, and changes nothing
    for qpn, state in ((30, ERROR), (35, SQE), (32, RTS)):
        ctx = env.ctx[(KIND_QP, qpn)]
        assert await command(env, axil, P.CmdQueryQp, qpn) == P.CmdStOk
        result, _ = await rd32(axil, REG["RegCmdResult"])
        assert result == state | int(qpn == 35) << 3, f"QP {qpn}: result {result:#x}"
        assert env.ctx[(KIND_QP, qpn)] == ctx
    assert await command(env, axil, P.CmdQueryQp, MAX_QPS) == P.CmdStBadObject
    result, _ = await rd32(axil, REG["RegCmdResult"])
    assert result == RTS, "a refused QUERY_QP changed the result"
    ring = [int.from_bytes(env.mem_read(RING_BASE + 4 * i, 4), "little") for i in range(len(env.wr_log))]
    assert ring == [31, 33, 34, 35], ring

    # The waiting note goes, then each pop hands over its QP's note
    env.flush_ready_rate = 1.0
    env.room = 1
    await settle(env)
    env.room = 0
    expect = [flush_note(before[(KIND_QP, 30)], 30, True, cause=P.ErrRemoteNak)]
    expect += [flush_note(owed[qpn], qpn, expect_state[qpn] == ERROR, cause=expect_cause[qpn],
                          entered=before[(KIND_QP, qpn)]) for qpn in (31, 33, 34, 35)]
    assert env.flush_notes == expect
    for qpn, state in expect_state.items():
        ctx = env.ctx[(KIND_QP, qpn)]
        clean = owed[qpn]
        for path in ("common__flush_owed", "common__flush_cause", "common__flush_claim",
                     "common__flush_failed"):
            clean = fset(QPC, clean, path, 0)
        assert ctx == fset(QPC, flushed(clean, state == ERROR), "common__in_defer_ring", 0), f"QP {qpn}"
    assert len(env.notes) == 1, "a popped QP in ERR or SQE told the scheduler of work"

    # With its flush handed over, the SQE QP may return to RTS
    assert await command(env, axil, P.CmdModifyQp, 35, PARAM_BASE) == P.CmdStOk
    check_no_errors(env)


@cocotb.test()
async def owed_flush_with_full_ring(dut):
    """A full deferred ring holds a stale entry, here made by clearing a queued QP's flag as a
    re-created QP has it. An error of that QP while a flush note waits has no place in the ring,
    so the QP goes to ERR and owes its flush at once, and only its append waits. Meanwhile the
    sequencer takes further error requests and doorbells, which is what lets the completion
    unit drain its error queue and take the waiting note. Once pops make room, the append
    runs, and every owed flush is handed over when its QP's entry pops."""
    env, axil = await start(dut, 13, cycles=80000)
    await wr32(axil, REG["RegDeferSendBaseLo"], RING_BASE)
    await wr32(axil, REG["RegDeferSendBaseHi"], 0)
    for qpn in range(MAX_QPS):
        env.ctx[(KIND_QP, qpn)] = fset(QPC, random_qpc(env.rng, RTS), "common__use_srq", 0)
    env.defer_queue += list(range(MAX_QPS))
    await settle(env)
    assert len(env.wr_log) == MAX_QPS
    env.ctx[(KIND_QP, 5)] = fset(QPC, env.ctx[(KIND_QP, 5)], "common__in_defer_ring", 0)
    before = {qpn: env.ctx[(KIND_QP, qpn)] for qpn in (5, 6, 7)}

    env.flush_ready_rate = 0.0
    env.err_queues["rsp"].append(ERR.pack(qpn=6, cause=P.ErrRemoteNak))
    for _ in range(200):
        await RisingEdge(dut.clk)
        if int(dut.dbc_cqe_flush_valid_o.value):
            break
    mark = len(env.ctx_log)
    env.err_queues["rqc"].append(ERR.pack(qpn=5, cause=P.ErrRetryExc))
    await ClockCycles(dut.clk, 150)
    ctx = env.ctx[(KIND_QP, 5)]
    assert fget(QPC, ctx, "common__state") == ERROR and fget(QPC, ctx, "common__flush_owed") == 1
    assert fget(QPC, ctx, "common__in_defer_ring") == 0, "QP 5 queued in a full ring"
    assert fget(QPC, ctx, "req__sq_ci") == fget(QPC, before[5], "req__sq_ci")
    assert len(env.wr_log) == MAX_QPS and int(dut.u_seq.busy_o.value)
    assert env.ctx_held is None, f"line {env.ctx_held} held through the wait"
    assert [e for e in env.epoch_notes if e["qpn"] == 5], "no epoch note for QP 5"

    # The completion unit's error and a doorbell are taken while the append waits
    env.err_queues["cqe"].append(ERR.pack(qpn=7, cause=P.ErrCqOverflow))
    await ClockCycles(dut.clk, 150)
    assert not env.err_queues["cqe"], "an error request waited behind the parked append"
    ctx = env.ctx[(KIND_QP, 7)]
    assert fget(QPC, ctx, "common__state") == ERROR and fget(QPC, ctx, "common__flush_owed") == 1
    assert len([e for e in env.ctx_log[mark:] if e[0] == OP_LOCK and e[2] == 5]) == 1

    # The note goes, pops make room, and the append runs
    env.flush_ready_rate = 1.0
    env.room = 1
    await settle(env)
    env.room = 0
    assert env.flush_notes == [flush_note(before[6], 6, True, cause=P.ErrRemoteNak),
                               flush_note(before[5], 5, True, cause=P.ErrRetryExc),
                               flush_note(before[7], 7, True, cause=P.ErrCqOverflow)]
    for qpn in (5, 7):
        ctx = env.ctx[(KIND_QP, qpn)]
        assert fget(QPC, ctx, "common__state") == ERROR and fget(QPC, ctx, "common__flush_owed") == 0
    assert len(env.wr_log) == MAX_QPS + 1
    assert env.wr_log[-1][0]["addr"] == RING_BASE, "QP 5's append not at the first freed slot"
    assert int.from_bytes(env.mem_read(RING_BASE, 4), "little") == 5
    assert len([e for e in env.ctx_log[mark:] if e[0] == OP_LOCK and e[2] == 5]) >= 2
    check_no_errors(env)


@cocotb.test()
async def owed_flushes_behind_full_error_queue(dut):
    """Several QPs owe flushes into a deferred ring that is full of stale entries while a flush
    note waits, and the completion unit takes that note only once its error queue has drained.
    Every error request is still taken, each QP moves to ERR and owes its flush at once, and
    once the note goes and pops make room, each owing QP is appended exactly once, one of them
    moved to ERR by MODIFY_QP. A re-created QP between them that owes nothing is not appended."""
    env, axil = await start(dut, 18, cycles=60000)
    await wr32(axil, REG["RegDeferSendBaseLo"], RING_BASE)
    await wr32(axil, REG["RegDeferSendBaseHi"], 0)
    for qpn in range(MAX_QPS):
        env.ctx[(KIND_QP, qpn)] = fset(QPC, random_qpc(env.rng, RTS), "common__use_srq", 0)
    env.defer_queue += list(range(MAX_QPS))
    await settle(env)
    assert len(env.wr_log) == MAX_QPS
    stale = (5, 9, 11, 12, 30)
    for qpn in stale:
        env.ctx[(KIND_QP, qpn)] = fset(QPC, env.ctx[(KIND_QP, qpn)], "common__in_defer_ring", 0)
    before = {qpn: env.ctx[(KIND_QP, qpn)] for qpn in range(MAX_QPS)}

    # QP 6's note waits
    env.flush_ready_rate = 0.0
    env.err_queues["rsp"].append(ERR.pack(qpn=6, cause=P.ErrRemoteNak))
    while not int(dut.dbc_cqe_flush_valid_o.value):
        await RisingEdge(dut.clk)

    # Two QPs with no ring entry owe their flushes into the full ring
    env.err_queues["rqc"] += [ERR.pack(qpn=12, cause=P.ErrRetryExc),
                              ERR.pack(qpn=5, cause=P.ErrRetryExc)]
    while env.err_queues["rqc"]:
        await RisingEdge(dut.clk)

    # MODIFY_QP moves a third one to ERR; its status is read at the end
    put_block(env, PARAM_BASE, modify_block(1, {"common": ERROR}), 128)
    await wr32(axil, REG["RegCmdObject"], 30)
    await wr32(axil, REG["RegCmdParamLo"], PARAM_BASE)
    await wr32(axil, REG["RegCmdParamHi"], 0)
    await wr32(axil, REG["RegCmdOpcode"], P.CmdModifyQp)

    # The completion unit holds more overflow errors than the unit's input slice takes, and it
    # takes the note only once they have all been handed over. A fourth QP with no entry errs
    # alongside.
    overflows = (7, 8, 10, 13, 14)
    env.flush_behind_cqe_errors = True
    env.flush_ready_rate = 1.0
    env.err_queues["cqe"] += [ERR.pack(qpn=qpn, cause=P.ErrCqOverflow) for qpn in overflows]
    env.err_queues["rsp"].append(ERR.pack(qpn=9, cause=P.ErrRemoteNak))
    env.room = 1
    await settle(env)
    env.room = 0
    status, _ = await rd32(axil, REG["RegCmdStatus"])
    assert status == P.CmdStOk

    causes = {6: P.ErrRemoteNak, 12: P.ErrRetryExc, 5: P.ErrRetryExc, 9: P.ErrRemoteNak, 30: 0}
    causes.update({qpn: P.ErrCqOverflow for qpn in overflows})
    assert env.flush_notes[0] == flush_note(before[6], 6, True, cause=P.ErrRemoteNak)
    assert sorted(n["qpn"] for n in env.flush_notes) == sorted(causes)
    for note in env.flush_notes[1:]:
        qpn = note["qpn"]
        assert note == flush_note(before[qpn], qpn, True, cause=causes[qpn]), f"QP {qpn}"
    for qpn in causes:
        ctx = env.ctx[(KIND_QP, qpn)]
        assert fget(QPC, ctx, "common__state") == ERROR, f"QP {qpn}"
        assert fget(QPC, ctx, "common__flush_owed") == 0, f"QP {qpn}"
        assert fget(QPC, ctx, "common__in_defer_ring") == 0, f"QP {qpn}"
    appended = [beat["data"] & 0xFFFF for _, beat in env.wr_log[MAX_QPS:]]
    assert sorted(appended) == [5, 9, 12, 30], f"appended again: {appended}"
    assert env.ctx[(KIND_QP, 11)] == before[11], "a QP that owes nothing was changed"
    assert int(dut.dbc_sch_defer_pending_o.value) == 0
    check_no_errors(env)


@cocotb.test()
async def owed_flush_keeps_failed_claim(dut):
    """A placement failure of an open SEND while another QP's flush note waits: the QP owes its
    flush, and the pop still starts the receive range with the WQE the SEND had claimed and
    marks it failed, with or without an SRQ. A QP whose error has no open message keeps the
    claim without the mark, and one that holds no claim gets neither."""
    env, axil = await start(dut, 17, cycles=60000)
    await wr32(axil, REG["RegDeferSendBaseLo"], RING_BASE)
    await wr32(axil, REG["RegDeferSendBaseHi"], 0)
    cases = [  # qpn, place_kind, use_srq, msg_open
        (40, 1, 0, 1), (41, 1, 1, 1), (42, 1, 0, 0), (43, 0, 0, 1)]
    before = {}
    for qpn, kind, srq, _ in cases:
        ctx = random_qpc(env.rng, RTS)
        # The SEND claimed the WQE just before rq_ci
        claimed = (fget(QPC, ctx, "common__rq_ci") - 1) & 0xFFFF
        for path, value in (("resp__place_kind", kind), ("common__use_srq", srq),
                            ("resp__qkey", claimed)):
            ctx = fset(QPC, ctx, path, value)
        env.ctx[(KIND_QP, qpn)] = before[qpn] = ctx
    env.ctx[(KIND_QP, 39)] = random_qpc(env.rng, RTS)

    env.flush_ready_rate = 0.0
    env.err_queues["rqc"].append(ERR.pack(qpn=39, cause=P.ErrRetryExc))
    for _ in range(200):
        await RisingEdge(dut.clk)
        if int(dut.dbc_cqe_flush_valid_o.value):
            break
    for qpn, _, _, msg_open in cases:
        env.err_queues["rsp"].append(ERR.pack(qpn=qpn, cause=P.ErrHostBus, msg_open=msg_open))
    for _ in range(2000):
        await RisingEdge(dut.clk)
        if not env.err_queues["rsp"] and not int(dut.dbc_ctx_req_valid_o.value):
            break
    await ClockCycles(dut.clk, 50)
    for qpn, _, _, _ in cases:
        ctx = env.ctx[(KIND_QP, qpn)]
        assert fget(QPC, ctx, "common__state") == ERROR and fget(QPC, ctx, "common__flush_owed") == 1
    assert not env.flush_notes

    env.flush_ready_rate = 1.0
    env.room = 1
    await settle(env)
    assert env.flush_notes and env.flush_notes[0]["qpn"] == 39
    owed = [flush_note(before[qpn], qpn, True, cause=P.ErrHostBus, msg_open=msg_open)
            for qpn, _, _, msg_open in cases]
    assert [(n["recv_failed"], n["rq_from"] == fget(QPC, before[n["qpn"]], "resp__qkey") & 0xFFFF)
            for n in owed] == [(1, True), (1, True), (0, True), (0, False)]
    assert env.flush_notes[1:] == owed
    for qpn, _, _, _ in cases:
        ctx = env.ctx[(KIND_QP, qpn)]
        assert fget(QPC, ctx, "common__flush_claim") == 0 and fget(QPC, ctx, "common__flush_failed") == 0
    check_no_errors(env)


def test_dbc():
    from dv.common.runner import read_filelist, run

    here = Path(__file__).resolve().parent
    rtl = here.parents[2] / "rtl"
    run(
        toplevel="cps_dbc",
        sources=read_filelist("dbc/dbc.f") + [rtl / "chk" / "cps_axil_chk.sv",
                                              rtl / "chk" / "cps_dbc_chk.sv"],
        test_module="test_dbc",
        test_dir=here,
        parameters={"MAX_QPS": MAX_QPS},
        build_name="dbc",
    )


# ---------------------------------------------------------------------------
# Software header against the package
# ---------------------------------------------------------------------------
HEADER_LAYOUTS = {
    "QPC": ["qpc_common_t", "qpc_req_t", "qpc_resp_t"], "CQC": ["cqc_t"], "SRQC": ["srqc_t"],
    "AH": ["ah_t"], "SWQE": ["send_wqe_t"], "RWQE": ["recv_wqe_t"], "CQE": ["cqe_t"],
    "KEY": ["key_entry_t"], "EVENT": ["event_t"], "DEFER": ["defer_entry_t"],
}


def snake(name):
    return re.sub(r"(?<=[a-z0-9])(?=[A-Z])", "_", name).upper()


def header_defines(text):
    return {m.group(1): m.group(2).strip() for m in re.finditer(r"#define\s+(CPS_\w+)\s+(.+)", text)}


def header_enums(text):
    return {m.group(1): int(m.group(2), 0) for m in re.finditer(r"\b(CPS_\w+)\s*=\s*(0x[0-9a-f]+|\d+)", text)}


def expected_fields():
    fields = {}
    for prefix, structs in HEADER_LAYOUTS.items():
        base = 0
        for sname in structs:
            struct = P.struct(sname)
            for name in struct.order:
                pos, width, _ = struct.fields[name]
                # The CQE's place tag rides in reserved bits inside the engine and is written as zero
                if name.startswith("rsvd") or name == "place_tag":
                    continue
                if width > 64:
                    fields[f"CPS_{prefix}_{name.upper()}_LO"] = (base + pos, 64)
                    fields[f"CPS_{prefix}_{name.upper()}_HI"] = (base + pos + 64, width - 64)
                else:
                    fields[f"CPS_{prefix}_{name.upper()}"] = (base + pos, width)
            base += struct.width
    return fields


def test_dbc_header(tmp_path):
    header = REPO / "include" / "cps_regs.h"
    text = header.read_text()
    defines = header_defines(text)
    enums = header_enums(text)

    # register offsets
    unlisted = ("RegGidBase", "RegPkeyBase", "RegCounterBase")
    for name, value in P.consts.items():
        if name.startswith("Reg") and name not in unlisted:
            assert int(defines[f"CPS_REG_{snake(name[3:])}"].rstrip("u"), 16) == value, name
    assert int(defines["CPS_ENGINE_ID"].rstrip("u"), 16) == P.EngineId

    # encodings
    for enum, prefix, rename in (("cmd_opcode_e", "CPS_CMD_", {}), ("cmd_status_e", "CPS_CMD_ST_", {}),
                                 ("qp_state_e", "CPS_QPS_", {}), ("svc_e", "CPS_SVC_", {}),
                                 ("wqe_op_e", "CPS_WQE_", {}), ("event_type_e", "CPS_EV_", {}),
                                 ("counter_e", "CPS_CNT_", {"Doorbells": "DOORBELL_DROPS"})):
        for member, value in P.enums[enum].items():
            stem = re.sub(r"^(CmdSt|Cmd|Qps|Svc|Wqe|Cnt|Ev)", "", member)
            cname = prefix + rename.get(stem, snake(stem))
            assert enums[cname] == value, cname
    assert enums["CPS_NUM_COUNTERS"] == P.NumCounters
    dbc_pkg = (REPO / "rtl" / "dbc" / "cps_dbc_pkg.sv").read_text()
    mods = dict(re.findall(r"localparam int unsigned Mod(\w+) = (\d+);", dbc_pkg))
    assert int(mods.pop("Groups")) == len(mods)
    for name, value in mods.items():
        assert enums[f"CPS_MOD_{snake(name)}"] == int(value), name
        assert MOD[snake(name).lower()] == int(value), name

    # field positions
    expect = expected_fields()
    got = {n: tuple(int(x) for x in v.split(",")) for n, v in defines.items()
           if re.fullmatch(r"\d+, \d+", v)}
    assert got == expect

    # the accessors place fields where the package does
    rng = random.Random(11)
    values = {name: rng.getrandbits(width) for name, (_, width) in expect.items()}
    groups = {prefix: [n for n in expect if n.startswith(f"CPS_{prefix}_")] for prefix in HEADER_LAYOUTS}
    lines = ["#include <stdio.h>", "#include <string.h>", '#include "cps_regs.h"', "int main(void) {",
             "    uint8_t buf[128];", "    unsigned i;"]
    for prefix, names in groups.items():
        lines.append("    memset(buf, 0, sizeof buf);")
        for name in names:
            lines.append(f"    CPS_SET(buf, {name}, {values[name]}ull);")
            lines.append(f"    if (CPS_GET(buf, {name}) != {values[name]}ull) return 1;")
        lines.append(f'    printf("{prefix} "); for (i = 0; i < 128; i++) printf("%02x", buf[i]); printf("\\n");')
    lines += ["    return 0;", "}"]
    source = tmp_path / "layout.c"
    source.write_text("\n".join(lines) + "\n")
    binary = tmp_path / "layout"
    subprocess.run(["gcc", "-std=c11", "-Wall", "-Wextra", "-Werror", "-O1", f"-I{header.parent}",
                    str(source), "-o", str(binary)], check=True)
    subprocess.run(["g++", "-std=c++17", "-Wall", "-Wextra", "-Werror", "-fsyntax-only", "-x", "c++",
                    str(header)], check=True)
    dumped = dict(line.split() for line in subprocess.run([str(binary)], check=True, capture_output=True,
                                                          text=True).stdout.splitlines())
    for prefix, names in groups.items():
        word = 0
        for name in names:
            pos, width = expect[name]
            word |= values[name] << pos
        assert dumped[prefix] == word.to_bytes(128, "little").hex(), prefix
