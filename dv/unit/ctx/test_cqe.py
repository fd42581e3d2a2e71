"""Completion unit test: CQEs, overflow and discards, CQ arming, the event queues and MSIs."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from ctx_model import (  # noqa: E402
    CQC,
    CQE,
    CQE_REQ,
    CTX_REQ,
    CTX_RSP,
    DMA_WR_BEAT,
    DMA_WR_REQ,
    QP_ERR,
    QP_FLUSH,
    pack,
    unpack,
)
from dv.model.pkgdefs import PKG_DEFS as P  # noqa: E402

OP_LOCK, OP_WRITE_UNLOCK = 0, 1
KIND_CQ = 1
ST_OK, ST_BADNUM = 0, 2
ERR_CQ_OVERFLOW = 6
CNT_CQ_DISCARDS = 18
CNT_EVENT_DROPS = 26
BAD_CQN = 99
CQ_COUNT = 4
BANK_MASK = (1 << 256) - 1

# Event entry and encodings, as interface.rst gives them
EVENT = [("owner", 1), ("rsvd0", 63), ("rsvd1", 28), ("cause", 4), ("number", 24),
         ("event_type", 8)]
EV_COMPLETION, EV_CQ_ERROR, EV_QP_FATAL, EV_SQ_DRAINED, EV_SRQ_LIMIT, EV_LAST_WQE = 0, 1, 2, 3, 4, 5
EV_DEFER_RING_ERROR, EV_DEFER_READ_RING_ERROR = 6, 7
ST_LOC_PROT = 4
ST_FLUSH = 5
OP_SEND, OP_RECV = 0, 0x80
CAUSE_HOST_BUS = 10
ARM_NONE, ARM_ANY, ARM_SOLICITED = 0, 1, 2
EQ_BASE = 0x7_0000_1230  # bits 3:0 are ignored
MSI_ADDR = 0xfee0_0047  # bits 1:0 are ignored
MSI_DATA = 0x4d53_4921
NUM_EQS = P.NumEqs
EQ_BASES = [EQ_BASE + 0x10_0000 * q for q in range(NUM_EQS)]
MSI_ADDRS = [MSI_ADDR + 0x100 * q for q in range(NUM_EQS)]
MSI_DATAS = [MSI_DATA + q for q in range(NUM_EQS)]

CFG = P.struct("cfg_t")
DMA_MSI = P.struct("dma_msi_t")
MSI_COOKIE = 0x24  # the untagged bit 5 and the MSI bit 2, above the queue


class CqReference:
    """What software expects of each CQ, from the completion and arming rules alone."""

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
        self.flush_overflows = 0  # errors posted by flush-error CQEs
        self.events = []  # (type, number, cause), in the order raised
        self.event_needs = []  # CQEs that must be in memory before each event's entry
        self.solicited_skips = 0  # CQEs that a solicited arm let pass

    def complete(self, req, flush=False):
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
            # A flush CQE posts the error too, which moves a QP in SQE to ERR
            self.errors.append(dict(qpn=req["qpn"], cause=ERR_CQ_OVERFLOW, msg_open=0))
            self.flush_overflows += int(flush)
            self.events.append((EV_CQ_ERROR, n, 0))
            self.event_needs.append(len(self.writes))
        else:
            addr = (c["base"] << 5) + (c["pi"] % size) * 32
            owner = 1 - ((c["pi"] >> c["log_size"]) & 1)
            fields = {k: req[k] for k in ("pkey_index", "sl", "slid", "src_qp", "imm_inv",
                                          "byte_len", "wqe_idx", "qpn", "solicited", "grh", "is_recv",
                                          "inv_valid", "imm_valid", "status", "opcode")}
            fields["owner"] = owner
            self.writes.append((addr, fields))
            c["pi"] = (c["pi"] + 1) & 0xffff
            solicited = (req["is_recv"] and req["solicited"]) or req["status"] != 0
            if c["arm"] == ARM_ANY or (c["arm"] == ARM_SOLICITED and solicited):
                c["arm"] = ARM_NONE
                self.events.append((EV_COMPLETION, n, 0))
                self.event_needs.append(len(self.writes))
            elif c["arm"] == ARM_SOLICITED:
                self.solicited_skips += 1


class EqReference:
    """One event queue as software sees it: producer index, owner bit, full and dropped. The
    queues of a bench share one list of entries, in the order they are written."""

    def __init__(self, log_size, base=EQ_BASE, entries=None):
        self.log_size = log_size
        self.base = base
        self.pi = 0
        self.ci = 0
        self.enabled = True
        self.entries = [] if entries is None else entries  # (addr, fields, CQEs before it)
        self.drops = 0
        self.failed = False  # EQ_ERR: an entry write failed since EQ_EN was set

    def deliver(self, event, need=0):
        if not self.enabled:
            return
        size = 1 << self.log_size
        if self.failed or (self.pi - self.ci) % 65536 == size:
            self.drops += 1
            return
        kind, number, cause = event
        addr = (self.base & ~0xf) + 16 * (self.pi % size)
        owner = 1 - ((self.pi >> self.log_size) & 1)
        self.entries.append((addr, dict(event_type=kind, number=number, cause=cause, owner=owner),
                             need))
        self.pi = (self.pi + 1) & 0xffff


class Bench:
    def __init__(self, dut, rng, eq_log_size=3, msi_enable=1):
        self.dut = dut
        self.rng = rng
        self.now = 0
        self.errors = []
        self.ref = CqReference(rng)
        self.eq_entries = []
        self.eqs = [EqReference(eq_log_size, EQ_BASES[q], self.eq_entries) for q in range(NUM_EQS)]
        self.eq = self.eqs[0]
        self.msi_enable = msi_enable
        self.msi_datas = list(MSI_DATAS)
        self.ctx = {n: dict(v) for n, v in self.ref.cq.items()}  # the context cache's copy
        self.clients = {"rsp": [], "rqc": []}
        self.presenting = {"rsp": None, "rqc": None}
        self.fatal_queue = []
        self.fatal_presenting = None
        self.fatal_taken = []
        self.fatal_needs = []  # CQEs written before each note was taken
        self.flush_expect = []  # flush CQE requests still owed, from the notes taken
        self.last_wqe_needs = []  # CQEs that must precede each last-WQE-reached entry
        self.rsp_progress = (0, 0, 0)  # placement's handed and done counts, CQEs it queued
        self.flush_taken = []  # (cycle, is_recv) of each flush CQE request taken
        self.rsp_taken = []  # cycles at which the responder's requests were taken
        self.drained_queue = []  # QPNs the scheduler reports drained, or (QPN, send CQN)
        self.drained_presenting = None
        self.drained_taken = []  # (qpn, CQEs that must precede its entry)
        self.ctx_req_ready = 0
        self.ctx_pending = None  # (due, rsp)
        self.ctx_outstanding = False
        self.locked = None
        self.dma_req_ready = 0
        self.dma_beat_ready = 0
        self.dma_reqs = []
        self.host_writes = []  # every accepted write: kind, addr, data, fence, due, done
        self.writes = []  # CQEs
        self.entries = []  # event entries
        self.entry_times = []
        self.entries_checked = 0
        self.cqe_done_at = {}  # CQE index to the cycle of its B response
        self.msis = 0
        self.msi_parked = []  # MSIs handed to the DMA and not yet at AW: queue and cycle due
        self.msi_presented = None
        self.msi_hold = (0, 40)  # cycles from an MSI's handover to its AW
        self.msi_handed = []  # cycle of each MSI's handover
        self.msi_cancelled = 0
        self.msi_after_entry = []  # entries written before each MSI
        self.since_msi = [0] * NUM_EQS  # entries of each queue since its last MSI
        self.msi_queues = []  # the queue of each MSI
        self.err_ready = 0
        self.err_reqs = []
        self.b_hold_until = 0  # the host answers no write before this cycle
        self.failing_cqes = set()  # CQE write indexes answered with an error
        self.failing_entries = set()  # event entry indexes answered with an error
        self.failing_msis = set()  # MSI indexes answered with an error
        self.lock_delay = (1, 12)  # cycles from a context request to its response
        self.lock_held = None  # while this returns true, a lock is not answered
        self.raised = []  # QP events and events without a CQ, as the intake takes them
        self.side_notes = []  # (port, value) for the context and SRQ note inputs
        self.side_presenting = None
        self.discards = 0
        self.event_drops = 0
        self.drive_cfg()

    @property
    def entries_since_msi(self):
        return sum(self.since_msi)

    def fail(self, msg):
        self.errors.append(f"cycle {self.now}: {msg}")

    def drive_cfg(self):
        """Register values from the next cycle on; MSI_EN is the same for every queue."""

        def join(values, width):
            return sum(v << (width * q) for q, v in enumerate(values))

        self.cfg_values = dict(msi_enable=self.msi_enable, msi_datas=list(self.msi_datas),
                               enabled=[e.enabled for e in self.eqs])
        self.cfg = CFG.pack(eq_base=join(EQ_BASES, 64),
                            eq_log_size=join([e.log_size for e in self.eqs], P.EqLogSizeW),
                            eq_ci=join([e.ci for e in self.eqs], 16),
                            eq_enable=join([int(e.enabled) for e in self.eqs], 1),
                            msi_enable=join([self.msi_enable] * NUM_EQS, 1),
                            msi_addr=join(MSI_ADDRS, 64), msi_data=join(self.msi_datas, 32))

    def entry_queue(self, addr):
        for q, e in enumerate(self.eqs):
            if (e.base & ~0xf) <= addr < (e.base & ~0xf) + (16 << e.log_size):
                return q
        return None

    def drive(self):
        dut = self.dut
        rng = self.rng
        dut.dbc_cfg_i.value = self.cfg
        self.driven = self.cfg_values
        # The DMA holds an MSI behind placement writes for a while, and looks up its values at AW
        self.msi_presented = None
        if self.msi_parked and self.msi_parked[0][1] <= self.now:
            self.msi_presented = self.msi_parked[0][0]
        dut.dma_cqe_msi_cookie_i.value = 0 if self.msi_presented is None else MSI_COOKIE | self.msi_presented
        for name in ("rsp", "rqc"):
            if self.presenting[name] is None and self.clients[name]:
                self.presenting[name] = self.clients[name].pop(0)
            req = self.presenting[name]
            getattr(dut, f"{name}_cqe_req_valid_i").value = int(req is not None)
            if req is not None:
                getattr(dut, f"{name}_cqe_req_i").value = pack(CQE_REQ, req)
        # Requester completion's queue holds its waiting CQEs, 16 at most
        dut.rqc_cqe_queued_i.value = min(16, int(self.presenting["rqc"] is not None) +
                                         len(self.clients["rqc"]))
        if self.side_presenting is None and self.side_notes:
            self.side_presenting = self.side_notes.pop(0)
        dut.ctx_cqe_err_valid_i.value = 0
        dut.rdr_cqe_ring_err_valid_i.value = 0
        dut.rsp_cqe_srq_valid_i.value = 0
        if self.side_presenting is not None:
            port, value = self.side_presenting
            getattr(dut, f"{port}_valid_i").value = 1
            getattr(dut, f"{port}_i").value = value
        if self.fatal_presenting is None and self.fatal_queue:
            self.fatal_presenting = self.fatal_queue.pop(0)
        # The scheduler raises a drained event only when the unit has room for it
        if self.drained_presenting is None and self.drained_queue and \
                int(dut.sch_cqe_drained_ready_o.value):
            self.drained_presenting = self.drained_queue.pop(0)
        dut.sch_cqe_drained_valid_i.value = int(self.drained_presenting is not None)
        if self.drained_presenting is not None:
            qpn, cqn = self.drained_presenting if isinstance(self.drained_presenting, tuple) \
                else (self.drained_presenting, 0)
            dut.sch_cqe_drained_qpn_i.value = qpn
            dut.sch_cqe_drained_cqn_i.value = cqn
        handed, done, queued = self.rsp_progress
        dut.rsp_cqe_handed_i.value = handed
        dut.rsp_cqe_done_i.value = done
        # A CQE the responder offers is one of those it holds queued
        dut.rsp_cqe_queued_i.value = max(queued, int(self.presenting["rsp"] is not None))
        dut.dbc_cqe_flush_valid_i.value = int(self.fatal_presenting is not None)
        if self.fatal_presenting is not None:
            note = self.fatal_presenting
            if "sq_from" not in note:
                note = dict(note, fatal=1)  # a QP-fatal event alone
            dut.dbc_cqe_flush_i.value = pack(QP_FLUSH, note)
        # Context cache port
        self.ctx_req_ready = int(not self.ctx_outstanding and rng.random() < 0.7)
        dut.cqe_ctx_req_ready_i.value = self.ctx_req_ready
        held = self.lock_held is not None and self.lock_held()
        if self.ctx_pending is not None and self.ctx_pending[0] <= self.now and not held:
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
        self.complete_one_write()

    def complete_one_write(self):
        """One B response a cycle, in any order."""
        held = self.now < self.b_hold_until
        eligible = [w for w in ([] if held else self.host_writes) if w["due"] <= self.now]
        done = self.rng.choice(eligible) if eligible and self.rng.random() < 0.7 else None
        self.dut.dma_cqe_wr_done_i.value = int(done is not None)
        failing = {"cqe": self.failing_cqes, "entry": self.failing_entries,
                   "msi": self.failing_msis}
        self.dut.dma_cqe_wr_done_error_i.value = int(
            done is not None and done["index"] in failing[done["kind"]])
        if done is not None:
            done["done"] = True
            self.dut.dma_cqe_wr_done_cookie_i.value = done["cookie"]
            if done["kind"] == "cqe":
                self.cqe_done_at[done["index"]] = self.now
        self.host_writes = [w for w in self.host_writes if not w["done"]]

    def sample(self):
        dut = self.dut
        for name in ("rsp", "rqc"):
            if self.presenting[name] is not None and int(
                    getattr(dut, f"{name}_cqe_req_ready_o").value):
                # Taken in this order, so served in this order
                self.ref.complete(self.presenting[name])
                if name == "rsp":
                    self.rsp_taken.append(self.now)
                self.presenting[name] = None
        if self.side_presenting is not None and int(
                getattr(dut, self.side_presenting[0] + "_ready_o").value):
            self.raised.append(self.side_presenting)
            self.side_presenting = None
        if int(dut.flush_event_valid.value) and int(dut.flush_event_ready.value):
            self.raised.append(("qp", int(dut.flush_event_qpn.value)))
        if self.fatal_presenting is not None and int(dut.cqe_dbc_flush_ready_o.value):
            self.fatal_taken.append(self.fatal_presenting)
            self.fatal_needs.append(len(self.writes))
            owed = flush_requests(self.fatal_presenting)
            self.flush_expect.extend(owed)
            if self.fatal_presenting.get("last_wqe") and not owed:
                self.last_wqe_needs.append(len(self.ref.writes))
            self.fatal_presenting = None
        if self.drained_presenting is not None:
            if not int(dut.sch_cqe_drained_ready_o.value):
                self.fail("drained event presented without room")
            self.drained_taken.append((self.drained_presenting, len(self.ref.writes)))
            self.drained_presenting = None
        # The flush stream's requests enter the intake beside the two clients
        if int(dut.flush_req_valid.value) and int(dut.flush_req_ready.value):
            got = unpack(CQE_REQ, int(dut.flush_req.value))
            if not self.flush_expect:
                self.fail(f"flush CQE request {got} with no flush expected")
            else:
                exp = self.flush_expect.pop(0)
                if any(got[k] != v for k, v in exp.items() if k != "last"):
                    self.fail(f"flush CQE request {got}, expected {exp}")
                self.ref.complete(dict(got, **{k: v for k, v in exp.items() if k != "last"}),
                                  flush=True)
                if exp["last"]:
                    self.last_wqe_needs.append(len(self.ref.writes))
                self.flush_taken.append((self.now, got["is_recv"]))
        if self.ctx_req_ready and int(dut.cqe_ctx_req_valid_o.value):
            self.ctx_request(unpack(CTX_REQ, int(dut.cqe_ctx_req_o.value)))
        if self.dma_req_ready and int(dut.cqe_dma_wr_req_valid_o.value):
            self.dma_reqs.append(unpack(DMA_WR_REQ, int(dut.cqe_dma_wr_req_o.value)))
        if self.dma_beat_ready and int(dut.cqe_dma_wr_beat_valid_o.value):
            beat = unpack(DMA_WR_BEAT, int(dut.cqe_dma_wr_beat_o.value))
            if not self.dma_reqs:
                self.fail("write beat before its request")
            else:
                self.host_write(self.dma_reqs.pop(0), beat)
        if self.msi_presented is not None:
            self.msi_at_aw(self.msi_presented, DMA_MSI.unpack(int(dut.cqe_dma_msi_o.value)))
            self.msi_parked.pop(0)
        if self.err_ready and int(dut.cqe_dbc_err_valid_o.value):
            self.err_reqs.append(unpack(QP_ERR, int(dut.cqe_dbc_err_o.value)))
        counts = int(dut.cqe_cnt_inc_o.value)
        self.discards += (counts >> CNT_CQ_DISCARDS) & 1
        self.event_drops += (counts >> CNT_EVENT_DROPS) & 1

    def host_write(self, req, beat):
        if not beat["last"]:
            self.fail("write of more than one beat")
        # Every write of the unit is fenced, which puts it on AXI IDs 16 to 31
        kinds = {(32, 1): "cqe", (16, 1): "entry", (4, 1): "msi"}
        kind = kinds.get((req["len"], req["fence"]))
        if kind is None or req["src_off"] != 0:
            self.fail(f"write request {req}")
            return
        data = beat["data"]
        if data >> (8 * req["len"]):
            self.fail(f"{kind} beat has data beyond its {req['len']} bytes")
        index = {"cqe": len(self.writes), "entry": len(self.entries), "msi": self.msis}[kind]
        if kind == "cqe":
            self.writes.append((req["addr"], unpack(CQE, data & BANK_MASK)))
        elif kind == "entry":
            self.entries.append((req["addr"], unpack(EVENT, data)))
            self.entry_times.append(self.now)
            q = self.entry_queue(req["addr"])
            if q is None:
                self.fail(f"event entry at {req['addr']:#x}, in no event queue")
            else:
                self.since_msi[q] += 1
        else:
            # The request names only the queue, and the DMA fills in the rest at AW
            q = req["cookie"] & (NUM_EQS - 1)
            if req["cookie"] & ~(NUM_EQS - 1) != MSI_COOKIE or req["addr"] != 0 or data != 0:
                self.fail(f"MSI request {req} with {data:#x}")
                return
            if any(w["kind"] == "entry" for w in self.host_writes):
                self.fail(f"MSI of queue {q} before the B response of an entry written ahead of it")
            if self.since_msi[q] == 0:
                self.fail(f"MSI of queue {q} with no entry of it written since its last one")
            self.since_msi[q] = 0
            self.msi_parked.append((q, self.now + self.rng.randrange(*self.msi_hold)))
            self.msi_handed.append(self.now)
            return
        self.host_writes.append(dict(kind=kind, done=False, index=index,
                                     cookie=req["cookie"], due=self.now + self.rng.randrange(3, 60)))

    def msi_at_aw(self, q, got):
        """The unit's answer for an MSI the DMA is issuing: this cycle's registers of its queue."""
        regs = self.driven
        live = int(regs["msi_enable"] and regs["enabled"][q])
        if got["msi"] != 1 or got["live"] != live:
            self.fail(f"MSI of queue {q} looked up as {got}, MSI_EN {regs['msi_enable']}, "
                      f"EQ_EN {regs['enabled'][q]}")
            return
        if not live:
            self.msi_cancelled += 1
            return
        if got["addr"] != MSI_ADDRS[q] >> 2 or got["data"] != regs["msi_datas"][q]:
            self.fail(f"MSI of queue {q} to {got['addr'] << 2:#x} with {got['data']:#x}")
            return
        self.msi_after_entry.append(len(self.entries))
        self.msi_queues.append(q)
        self.host_writes.append(dict(kind="msi", done=False, index=self.msis, cookie=MSI_COOKIE | q,
                                     due=self.now + self.rng.randrange(3, 60)))
        self.msis += 1

    def ctx_request(self, req):
        self.ctx_outstanding = True
        due = self.now + self.rng.randrange(*self.lock_delay)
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
                    opcode=rng.choice([0, 1, 2, 0x80, 0x81]), status=rng.choice([0, 0, 0, 5, 10]),
                    byte_len=rng.getrandbits(32), imm_inv=rng.getrandbits(32),
                    imm_valid=rng.getrandbits(1), inv_valid=rng.getrandbits(1),
                    is_recv=rng.getrandbits(1), solicited=int(rng.random() < 0.3), grh=rng.getrandbits(1),
                    src_qp=rng.getrandbits(24), slid=rng.getrandbits(16), sl=rng.getrandbits(4),
                    pkey_index=rng.getrandbits(4))

    def quiet(self):
        dut = self.dut
        return (not any(self.clients.values()) and all(v is None for v in self.presenting.values())
                and not self.fatal_queue and self.fatal_presenting is None
                and not self.flush_expect and not self.drained_queue
                and self.drained_presenting is None
                and not self.side_notes and self.side_presenting is None
                and self.locked is None and not self.ctx_outstanding and self.ctx_pending is None
                and not self.host_writes and not self.dma_reqs and not self.msi_parked
                and not int(dut.cqe_dma_wr_req_valid_o.value)
                and not int(dut.cqe_dma_wr_beat_valid_o.value)
                and not int(dut.cqe_dbc_err_valid_o.value))

    async def settle(self, watchdog):
        # The unit's own queues are not visible, so wait for a quiet stretch
        quiet = 0
        while quiet < 20:
            await self.step()
            quiet = quiet + 1 if self.quiet() else 0
            assert self.now < watchdog, "watchdog: completions did not drain"
        assert not self.errors, "\n".join(self.errors[:10])

    def consume_cqes(self, everything=False):
        """Software polls some CQs; never CQ 3, so that it overflows."""
        for n in range(CQ_COUNT - 1):
            if self.rng.random() < 0.8:
                consumed = 1 << 16 if everything else self.rng.randrange(0, 17)
                c = self.ctx[n]
                step = min(consumed, (c["pi"] - c["ci"]) % 65536)
                c["ci"] = (c["ci"] + step) & 0xffff
                self.ref.cq[n]["ci"] = c["ci"]

    def arm(self, n, kind):
        """A CQ_ARM doorbell as the command unit applies it: never weakens an armed CQ."""
        c = self.ctx[n]
        if kind in (ARM_NONE, ARM_ANY) or (kind == ARM_SOLICITED and c["arm"] != ARM_ANY):
            c["arm"] = kind
            self.ref.cq[n]["arm"] = kind

    def check_completions(self):
        assert len(self.writes) == len(self.ref.writes), \
            f"{len(self.writes)} CQEs written, {len(self.ref.writes)} expected"
        for k, ((addr, cqe), (exp_addr, exp)) in enumerate(zip(self.writes, self.ref.writes)):
            assert addr == exp_addr, f"CQE {k} at {addr:#x}, expected {exp_addr:#x}"
            for field, value in exp.items():
                assert cqe[field] == value, f"CQE {k} field {field} = {cqe[field]}, expected {value}"
            assert all(cqe[f] == 0 for f in ("rsvd0", "rsvd1", "rsvd2", "rsvd3", "rsvd4"))
        assert self.err_reqs == self.ref.errors, f"errors {self.err_reqs} vs {self.ref.errors}"
        for n in range(CQ_COUNT):
            for field in ("pi", "in_error", "disc_count", "ci", "base", "log_size", "arm"):
                assert self.ctx[n][field] == self.ref.cq[n][field], \
                    f"CQ {n} {field} {self.ctx[n][field]} vs {self.ref.cq[n][field]}"
        assert self.discards == self.ref.discards, \
            f"{self.discards} discards counted, {self.ref.discards} expected"

    def check_entries(self):
        assert len(self.entries) == len(self.eq_entries), \
            f"{len(self.entries)} event entries written, {len(self.eq_entries)} expected"
        for k, ((addr, entry), (exp_addr, exp, need)) in enumerate(zip(self.entries,
                                                                        self.eq_entries)):
            assert addr == exp_addr, f"entry {k} at {addr:#x}, expected {exp_addr:#x}"
            for field, value in exp.items():
                assert entry[field] == value, \
                    f"entry {k} field {field} = {entry[field]}, expected {value}"
            assert entry["rsvd0"] == 0 and entry["rsvd1"] == 0, f"entry {k} reserved bits set"
            # Software that reads the entry finds every CQE written before the event
            if k < self.entries_checked:
                continue
            late = [i for i in range(need) if self.cqe_done_at.get(i, self.now) >= self.entry_times[k]]
            assert not late, f"entry {k} written before the B response of CQE {late[0]}"
        self.entries_checked = len(self.entries)
        drops = sum(e.drops for e in self.eqs)
        assert self.event_drops == drops, f"{self.event_drops} event drops counted, {drops} expected"


async def start(dut):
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
    dut.dma_cqe_msi_cookie_i.value = 0
    dut.dma_cqe_wr_done_error_i.value = 0
    dut.rsp_cqe_srq_valid_i.value = 0
    dut.rsp_cqe_srq_i.value = 0
    dut.ctx_cqe_err_valid_i.value = 0
    dut.ctx_cqe_err_i.value = 0
    dut.rdr_cqe_ring_err_valid_i.value = 0
    dut.rdr_cqe_ring_err_i.value = 0
    dut.cqe_dbc_err_ready_i.value = 0
    dut.dbc_cqe_flush_valid_i.value = 0
    dut.dbc_cqe_flush_i.value = 0
    dut.sch_cqe_drained_valid_i.value = 0
    dut.sch_cqe_drained_qpn_i.value = 0
    dut.sch_cqe_drained_cqn_i.value = 0
    dut.rsp_cqe_handed_i.value = 0
    dut.rsp_cqe_done_i.value = 0
    dut.rsp_cqe_queued_i.value = 0
    dut.rqc_cqe_queued_i.value = 0
    dut.dbc_cfg_i.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk)
        assert not int(dut.rsp_cqe_req_ready_o.value) and not int(dut.rqc_cqe_req_ready_o.value)
        assert not int(dut.cqe_dbc_flush_ready_o.value)
    dut.rst_n.value = 1


def flush_requests(note):
    """The flush CQE requests a note asks for, in order: the send queue range, then the receive
    queue range, each index modulo 2^16. The first receive request of a note marked recv_failed
    has status 4. The last one carries the last-WQE-reached event."""
    if "sq_from" not in note:
        return []
    reqs = []
    for is_recv, first, end, cqn in ((0, note["sq_from"], note["sq_to"], note["send_cqn"]),
                                    (1, note["rq_from"], note["rq_to"], note["recv_cqn"])):
        for k in range((end - first) % 65536):
            failed = is_recv and k == 0 and note.get("recv_failed", 0)
            reqs.append(dict(qpn=note["qpn"], cqn=cqn, wqe_idx=(first + k) % 65536,
                             status=ST_LOC_PROT if failed else ST_FLUSH, is_recv=is_recv,
                             opcode=OP_RECV if is_recv else OP_SEND, byte_len=0, last=0))
    if reqs and note["last_wqe"]:
        reqs[-1]["last"] = 1
    return reqs


def interleave(actual, stream, fatals):
    """Split the entries of one round between the completion stream and the QP-fatal notes,
    each of which must keep its own order. Streams hold (event, need) pairs."""
    merged = []
    s = f = 0
    for key in actual:
        if key[0] in (EV_QP_FATAL, EV_LAST_WQE, EV_SQ_DRAINED):
            assert f < len(fatals) and fatals[f][0] == key, \
                f"QP-fatal entry {key} out of order, expected {fatals[f:f + 1]}"
            merged.append(fatals[f])
            f += 1
        else:
            assert s < len(stream) and stream[s][0] == key, \
                f"entry {key} out of order, expected {stream[s:s + 1]}"
            merged.append(stream[s])
            s += 1
    assert s == len(stream) and f == len(fatals), "events missing from the round"
    return merged


@cocotb.test()
async def completions(dut):
    """CQE placement and owner bit, overflow to error, discards afterwards; no CQ armed."""
    rng = random.Random(11)
    await start(dut)
    bench = Bench(dut, rng)

    for _ in range(40):
        for _ in range(rng.randrange(4, 20)):
            cqn = BAD_CQN if rng.random() < 0.03 else None
            bench.clients[rng.choice(["rsp", "rqc"])].append(bench.random_request(cqn))
        await bench.settle(watchdog=60000)
        bench.consume_cqes()

    bench.check_completions()
    owners = {cqe["owner"] for _, cqe in bench.writes}
    dut._log.info(f"{len(bench.writes)} CQEs, {len(bench.err_reqs)} overflows, "
                  f"{bench.discards} discards")
    assert owners == {0, 1}, "the ring never wrapped"
    assert bench.ref.cq[3]["in_error"] and bench.err_reqs and bench.discards > 10
    # Overflow raised its CQ error events into the queue
    for event, need in zip(bench.ref.events, bench.ref.event_needs):
        bench.eq.deliver(event, need)
    bench.check_entries()
    assert all(e["event_type"] == EV_CQ_ERROR for _, e in bench.entries)


@cocotb.test()
async def events(dut):
    """Arming for any and for solicited CQEs, one event per arm, QP-fatal notes, event queue
    wrap and owner bit, overflow drops, EQ_EN and MSI_EN, and MSIs behind their entries."""
    rng = random.Random(23)
    await start(dut)
    bench = Bench(dut, rng, eq_log_size=3)
    hits = {ARM_ANY: 0, ARM_SOLICITED: 0}
    modes = []

    for rnd in range(60):
        mode = rng.choice(["concurrent", "sequential", "hold", "hold"])
        if rnd in (20, 21):
            mode = "eq_off"
        elif 40 <= rnd < 50:
            mode = "hold"  # software stops reading the event queue, which overflows
        modes.append(mode)
        # Software side between rounds: EQ_CI, arms, EQ_EN, MSI_EN
        if mode == "concurrent":
            bench.eq.ci = bench.eq.pi  # all consumed, so no drop can depend on the interleaving
        elif mode == "sequential" and rng.random() < 0.6:
            bench.eq.ci = (bench.eq.ci + rng.randrange(0, 9)) & 0xffff
            if (bench.eq.pi - bench.eq.ci) % 65536 > 8:
                bench.eq.ci = bench.eq.pi
        bench.eq.enabled = mode != "eq_off"
        if not bench.eq.enabled:
            bench.eq.pi = 0  # held at zero while EQ_EN is clear, so software restarts at zero
            bench.eq.ci = 0
        bench.msi_enable = int(rnd % 10 != 7)
        bench.drive_cfg()
        for n in range(CQ_COUNT):
            if rng.random() < 0.8:
                bench.arm(n, rng.choice([ARM_NONE, ARM_ANY, ARM_SOLICITED, ARM_SOLICITED]))
        armed_before = {n: bench.ref.cq[n]["arm"] for n in range(CQ_COUNT)}

        first_event = len(bench.ref.events)
        first_entry = len(bench.entries)
        fatals = [dict(qpn=rng.getrandbits(16), cause=rng.choice([1, 2, 3, 4, 5, 6, 7, 8, 9]))
                  for _ in range(rng.randrange(0, 4))]
        if mode == "concurrent":
            bench.fatal_queue.extend(fatals)
        for _ in range(rng.randrange(4, 20)):
            bench.clients[rng.choice(["rsp", "rqc"])].append(bench.random_request())
        await bench.settle(watchdog=200000)
        if mode != "concurrent":
            bench.fatal_queue.extend(fatals)
            await bench.settle(watchdog=200000)
        if fatals:
            assert bench.fatal_taken[-len(fatals):] == fatals

        stream = list(zip(bench.ref.events[first_event:], bench.ref.event_needs[first_event:]))
        fatal_needs = bench.fatal_needs[len(bench.fatal_needs) - len(fatals):]
        fatal_events = [((EV_QP_FATAL, f["qpn"], f["cause"]), need)
                        for f, need in zip(fatals, fatal_needs)]
        if mode == "concurrent":
            written = [(e["event_type"], e["number"], e["cause"])
                       for _, e in bench.entries[first_entry:]]
            order = interleave(written, stream, fatal_events)
            drops = bench.eq.drops
            for event, need in order:
                bench.eq.deliver(event, need)
            assert bench.eq.drops == drops
        else:
            for event, need in stream + fatal_events:
                bench.eq.deliver(event, need)
        bench.check_entries()

        for n in range(CQ_COUNT):
            assert bench.ctx[n]["arm"] == bench.ref.cq[n]["arm"], \
                f"round {rnd}: CQ {n} arm {bench.ctx[n]['arm']}, expected {bench.ref.cq[n]['arm']}"
            if armed_before[n] != ARM_NONE and bench.ref.cq[n]["arm"] == ARM_NONE:
                hits[armed_before[n]] += 1
        if bench.msi_enable and bench.entries[first_entry:]:
            assert bench.entries_since_msi == 0, "entries written with no MSI after them"
        bench.consume_cqes(everything=rng.random() < 0.8)

    bench.check_completions()
    owners = {e["owner"] for _, e in bench.entries}
    kinds = {e["event_type"] for _, e in bench.entries}
    dut._log.info(f"{len(bench.entries)} entries, {bench.event_drops} drops, {bench.msis} MSIs, "
                  f"arm hits {hits}, modes {sorted(set(modes))}")
    assert owners == {0, 1}, "the event queue never wrapped"
    assert kinds == {EV_COMPLETION, EV_CQ_ERROR, EV_QP_FATAL}
    assert bench.event_drops > 0, "the event queue never overflowed"
    assert hits[ARM_ANY] > 3 and hits[ARM_SOLICITED] > 3 and bench.ref.solicited_skips > 3
    assert 0 < bench.msis <= len(bench.entries)


@cocotb.test()
async def flush_stream(dut):
    """Flush notes: a QP-fatal event, flush-error CQEs for the send range and then the receive
    range, in index order across the wrap, then a last-WQE-reached event behind them. A note
    marked recv_failed gives the first receive CQE status 4. Flush CQEs
    meet completions of the two clients, overflow a CQ with an error request for their QP, and are
    discarded and counted on a CQ in error."""
    rng = random.Random(43)
    await start(dut)
    bench = Bench(dut, rng, eq_log_size=6)
    notes_seen = 0
    for rnd in range(48):
        bench.eq.ci = bench.eq.pi
        bench.drive_cfg()
        first_event = len(bench.ref.events)
        first_entry = len(bench.entries)
        first_last = len(bench.last_wqe_needs)
        if rnd % 4 == 3:
            # SQ drained events from the scheduler, among completions of the two clients
            first_drained = len(bench.drained_taken)
            qpns = [rng.getrandbits(16) for _ in range(rng.randrange(1, 4))]
            for qpn in qpns:
                for _ in range(rng.randrange(0, 4)):
                    bench.clients[rng.choice(["rsp", "rqc"])].append(bench.random_request())
                bench.drained_queue.append(qpn)
            await bench.settle(watchdog=bench.now + 50000)
            taken = bench.drained_taken[first_drained:]
            assert [q for q, _ in taken] == qpns
            stream = list(zip(bench.ref.events[first_event:], bench.ref.event_needs[first_event:]))
            written = [(e["event_type"], e["number"], e["cause"])
                       for _, e in bench.entries[first_entry:]]
            drained_events = [((EV_SQ_DRAINED, q, 0), need) for q, need in taken]
            for event, need in interleave(written, stream, drained_events):
                bench.eq.deliver(event, need)
            bench.check_entries()
            bench.consume_cqes(everything=rng.random() < 0.5)
            continue
        notes = []
        for _ in range(rng.randrange(1, 4)):
            sq_from = rng.choice([0, 0xfffe, rng.getrandbits(16)])
            rq_from = rng.choice([0, 0xffff, rng.getrandbits(16)])
            notes.append(dict(qpn=rng.getrandbits(16), fatal=rng.getrandbits(1),
                              cause=rng.randrange(1, 10), sq_from=sq_from,
                              sq_to=(sq_from + rng.randrange(0, 7)) % 65536,
                              send_cqn=rng.randrange(CQ_COUNT), rq_from=rq_from,
                              rq_to=(rq_from + rng.choice([0, 0, 1, 5])) % 65536,
                              recv_cqn=rng.randrange(CQ_COUNT), recv_failed=rng.getrandbits(1),
                              last_wqe=rng.getrandbits(1)))
        for note in notes:
            if not note["fatal"]:
                note["cause"] = 0
        bench.fatal_queue.extend(notes)
        if rnd % 3:
            for _ in range(rng.randrange(2, 12)):
                bench.clients[rng.choice(["rsp", "rqc"])].append(bench.random_request())
        await bench.settle(watchdog=bench.now + 50000)
        notes_seen += len(notes)
        assert bench.fatal_taken[-len(notes):] == notes

        # Events of the notes, in note order, interleaved with the CQ error events
        stream = list(zip(bench.ref.events[first_event:], bench.ref.event_needs[first_event:]))
        flush_events = []
        needs = iter(bench.fatal_needs[-len(notes):])
        last_needs = iter(bench.last_wqe_needs[first_last:])
        for note in notes:
            need = next(needs)
            if note["fatal"]:
                flush_events.append(((EV_QP_FATAL, note["qpn"], note["cause"]), need))
            if note["last_wqe"]:
                flush_events.append(((EV_LAST_WQE, note["qpn"], 0), next(last_needs)))
        written = [(e["event_type"], e["number"], e["cause"]) for _, e in bench.entries[first_entry:]]
        for event, need in interleave(written, stream, flush_events):
            bench.eq.deliver(event, need)
        bench.check_entries()
        bench.consume_cqes(everything=rng.random() < 0.5)

    bench.check_completions()
    flushed = [cqe for _, cqe in bench.writes
               if cqe["status"] in (ST_FLUSH, ST_LOC_PROT) and cqe["byte_len"] == 0]
    failed = [cqe for cqe in flushed if cqe["status"] == ST_LOC_PROT]
    dut._log.info(f"{notes_seen} notes, {len(bench.writes)} CQEs, {len(flushed)} flush CQEs "
                  f"({len(failed)} failed receives), {bench.discards} discards, {len(bench.entries)} entries")
    assert len(flushed) > 50 and bench.ref.cq[3]["in_error"] and bench.discards > 5
    assert failed and all(cqe["opcode"] == OP_RECV for cqe in failed)
    assert bench.ref.flush_overflows > 0, "no flush CQE overflowed its CQ"
    kinds = {e["event_type"] for _, e in bench.entries}
    assert {EV_QP_FATAL, EV_LAST_WQE, EV_CQ_ERROR, EV_SQ_DRAINED} <= kinds


@cocotb.test()
async def flush_waits_for_placement(dut):
    """The receive range of a flush waits until placement has finished every job handed to it
    before the note, and until the receive CQEs those jobs queued have been taken, across the
    wrap of the job counts. The send range does not wait."""
    rng = random.Random(53)
    await start(dut)
    bench = Bench(dut, rng, eq_log_size=6)
    for trial, (handed, done) in enumerate(((3, 1), (1, 254), (9, 9))):
        bench.rsp_progress = (handed, done, 0)
        note = dict(qpn=300 + trial, fatal=0, cause=0, sq_from=10, sq_to=12, send_cqn=0,
                    rq_from=0xFFFF, rq_to=1, recv_cqn=1, last_wqe=0)
        bench.fatal_queue.append(note)
        first = len(bench.flush_taken)
        for _ in range(120):
            await bench.step()
        taken = bench.flush_taken[first:]
        sends = [c for c, recv in taken if not recv]
        recvs = [c for c, recv in taken if recv]
        assert len(sends) == 2, f"trial {trial}: {len(sends)} send flush requests"
        if handed == done:
            assert len(recvs) == 2, f"trial {trial}: the receive range waited with nothing owed"
            await bench.settle(watchdog=bench.now + 20000)
            continue
        assert not recvs, f"trial {trial}: receive flush before placement finished"
        # Placement finishes the owed jobs; the last one queued a receive CQE of the QP
        owed = dict(bench.random_request(1), qpn=note["qpn"], is_recv=1, status=0)
        bench.rsp_progress = (handed, handed, 1)
        for _ in range(40):
            await bench.step()
        assert len(bench.flush_taken) == first + 2, f"trial {trial}: flush passed a queued CQE"
        rsp_first = len(bench.rsp_taken)
        bench.clients["rsp"].append(owed)
        await bench.step()
        await bench.step()
        bench.rsp_progress = (handed, handed, 0)
        await bench.settle(watchdog=bench.now + 20000)
        recvs = [c for c, recv in bench.flush_taken[first:] if recv]
        assert len(recvs) == 2 and bench.rsp_taken[rsp_first] < recvs[0], \
            f"trial {trial}: receive flush {recvs} against the owed CQE {bench.rsp_taken[rsp_first:]}"
    bench.check_completions()


@cocotb.test()
async def msi_per_event(dut):
    """Events raised one at a time, each after the MSI of the one before: one MSI per entry,
    and every completion event stays one per arm."""
    rng = random.Random(5)
    await start(dut)
    bench = Bench(dut, rng, eq_log_size=2)
    for k in range(24):
        n = k % 3
        bench.eq.ci = bench.eq.pi
        bench.drive_cfg()
        bench.arm(n, ARM_ANY)
        first = len(bench.ref.events)
        # Two CQEs: only the first raises an event
        for _ in range(2):
            bench.clients["rsp"].append(bench.random_request(n))
        await bench.settle(watchdog=100000)
        assert bench.ref.events[first:] == [(EV_COMPLETION, n, 0)]
        bench.eq.deliver(bench.ref.events[first], bench.ref.event_needs[first])
        if k % 4 == 3:
            bench.fatal_queue.append(dict(qpn=k, cause=2))
            await bench.settle(watchdog=100000)
            bench.eq.deliver((EV_QP_FATAL, k, 2), bench.fatal_needs[-1])
        bench.check_entries()
        bench.consume_cqes()
        assert bench.msis == len(bench.entries), \
            f"{bench.msis} MSIs for {len(bench.entries)} entries raised one at a time"
    bench.check_completions()
    assert bench.entries_since_msi == 0

    # Four QP-fatal notes back to back: each entry finds the next event queued, so they share
    # the MSIs
    bench.eq.ci = bench.eq.pi
    bench.drive_cfg()
    msis, entries = bench.msis, len(bench.entries)
    bench.fatal_queue.extend(dict(qpn=100 + q, cause=5) for q in range(4))
    await bench.settle(watchdog=bench.now + 20000)
    for q in range(4):
        bench.eq.deliver((EV_QP_FATAL, 100 + q, 5), bench.fatal_needs[q - 4])
    bench.check_entries()
    assert len(bench.entries) - entries == 4
    assert 1 <= bench.msis - msis < 4, f"{bench.msis - msis} MSIs for four back-to-back events"

    # Two armed CQs complete together: the second event is raised before the first entry is
    # written, and it waits for its own CQE's B response, so one MSI follows both entries. The
    # host holds its B responses long enough for both events to be raised.
    for trial in range(4):
        bench.eq.ci = bench.eq.pi
        bench.drive_cfg()
        bench.b_hold_until = bench.now + 150
        msis, first = bench.msis, len(bench.ref.events)
        for n in (0, 1):
            bench.arm(n, ARM_ANY)
            bench.clients["rsp" if n == 0 else "rqc"].append(bench.random_request(n))
        await bench.settle(watchdog=bench.now + 20000)
        for event, need in zip(bench.ref.events[first:], bench.ref.event_needs[first:]):
            bench.eq.deliver(event, need)
        bench.check_entries()
        bench.consume_cqes(everything=True)
        assert len(bench.ref.events) - first == 2
        assert bench.msis - msis == 1, f"trial {trial}: {bench.msis - msis} MSIs for two events"


@cocotb.test()
async def event_queues(dut):
    """Completion and CQ error events go to the event queue of their CQ's eqn, and QP events to
    that of the QP's send CQ, or queue 0 when the CQ cannot be locked. SRQ limit and context
    failures go to queue 0. Each queue keeps its own pi, owner bit, EQ_EN, overflow and MSI."""
    rng = random.Random(61)
    await start(dut)
    bench = Bench(dut, rng)
    queue_of = {0: 2, 1: 1, 2: 3, 3: 0}
    for n, q in queue_of.items():
        # Only the low bits of eqn select the queue
        bench.ctx[n]["eqn"] = bench.ref.cq[n]["eqn"] = q | NUM_EQS * rng.randrange(64)
    for q, size in enumerate([2, 3, 2, 4]):
        bench.eqs[q].log_size = size
    kinds = []
    excess = 0
    for rnd in range(48):
        held = 2 if 12 <= rnd < 24 else None  # software stops reading queue 2, which overflows
        for q, e in enumerate(bench.eqs):
            e.enabled = not (q == 1 and rnd in (30, 31))
            if not e.enabled:
                e.pi = e.ci = 0
            elif q != held:
                e.ci = e.pi
        bench.drive_cfg()
        kind = rng.choice(["cqe", "cqe", "qp", "drained", "side"])
        kinds.append(kind)
        first_event = len(bench.ref.events)
        raised = []  # (event, need, queue) in the order the unit must raise them
        if kind == "cqe":
            for n in range(CQ_COUNT):
                bench.arm(n, rng.choice([ARM_ANY, ARM_ANY, ARM_SOLICITED]))
            for _ in range(rng.randrange(4, 16)):
                bench.clients[rng.choice(["rsp", "rqc"])].append(bench.random_request())
            await bench.settle(watchdog=bench.now + 50000)
            for event, need in zip(bench.ref.events[first_event:], bench.ref.event_needs[first_event:]):
                raised.append((event, need, queue_of[event[1]]))
        elif kind == "qp":
            notes = [dict(qpn=rng.getrandbits(16), fatal=1, cause=rng.randrange(1, 10), sq_from=0,
                          sq_to=0, send_cqn=rng.choice([0, 1, 2, 3, BAD_CQN]), rq_from=0, rq_to=0,
                          recv_cqn=rng.randrange(CQ_COUNT), last_wqe=rng.getrandbits(1))
                     for _ in range(rng.randrange(1, 4))]
            first_last = len(bench.last_wqe_needs)
            bench.fatal_queue.extend(notes)
            await bench.settle(watchdog=bench.now + 50000)
            needs = iter(bench.fatal_needs[-len(notes):])
            last_needs = iter(bench.last_wqe_needs[first_last:])
            for note in notes:
                q = queue_of.get(note["send_cqn"], 0)
                raised.append(((EV_QP_FATAL, note["qpn"], note["cause"]), next(needs), q))
                if note["last_wqe"]:
                    raised.append(((EV_LAST_WQE, note["qpn"], 0), next(last_needs), q))
        elif kind == "drained":
            first_drained = len(bench.drained_taken)
            bench.drained_queue += [(rng.getrandbits(16), rng.randrange(CQ_COUNT))
                                    for _ in range(rng.randrange(1, 4))]
            await bench.settle(watchdog=bench.now + 50000)
            for (qpn, cqn), need in bench.drained_taken[first_drained:]:
                raised.append(((EV_SQ_DRAINED, qpn, 0), need, queue_of[cqn]))
        else:
            srqn, qpn, cqn = rng.getrandbits(16), rng.getrandbits(16), rng.randrange(CQ_COUNT)
            # Context failures skip the intake, so they are raised first to keep the order known
            bench.side_notes += [("ctx_cqe_err", 0 << 16 | qpn), ("ctx_cqe_err", 1 << 16 | cqn),
                                 ("rsp_cqe_srq", srqn)]
            await bench.settle(watchdog=bench.now + 50000)
            raised += [((EV_QP_FATAL, qpn, CAUSE_HOST_BUS), 0, 0),
                       ((EV_CQ_ERROR, cqn, CAUSE_HOST_BUS), 0, 0), ((EV_SRQ_LIMIT, srqn, 0), 0, 0)]
        for event, need, q in raised:
            bench.eqs[q].deliver(event, need)
        # A round can raise more events for a queue that software keeps reading than it holds
        for q, e in enumerate(bench.eqs):
            if q != held and e.enabled:
                excess += max(0, sum(1 for *_, r in raised if r == q) - (1 << e.log_size))
        bench.check_entries()
        assert bench.entries_since_msi == 0, f"round {rnd}: entries {bench.since_msi} with no MSI"
        bench.consume_cqes(everything=True)

    bench.check_completions()
    per_queue = [0] * NUM_EQS
    for addr, entry in bench.entries:
        per_queue[bench.entry_queue(addr)] += 1
    owners = {e["owner"] for addr, e in bench.entries if bench.entry_queue(addr) == 0}
    dut._log.info(f"entries per queue {per_queue}, drops {[e.drops for e in bench.eqs]}, "
                  f"{bench.msis} MSIs, rounds {sorted(set(kinds))}")
    assert all(per_queue), "an event queue got no entry"
    assert owners == {0, 1}, "event queue 0 never wrapped"
    assert bench.eqs[2].drops > 0 and sum(e.drops for e in bench.eqs) == bench.eqs[2].drops + excess
    for q in range(NUM_EQS):
        assert 0 < bench.msi_queues.count(q) <= per_queue[q], f"queue {q}: MSIs and entries"


@cocotb.test()
async def host_failures(dut):
    """A CQE write answered with an error raises CQ_ERROR for its CQ with cause 10, and the CQ
    goes on. A failed QP or CQ context raises QP_FATAL or CQ_ERROR with cause 10, a failed deferred
    request ring read raises DEFER_READ_RING_ERROR with its ring index and cause 10, and an SRQ that
    fell below its limit raises SRQ_LIMIT."""
    rng = random.Random(31)
    await start(dut)
    bench = Bench(dut, rng, eq_log_size=4)
    bench.failing_cqes = {1, 4}
    for k in range(8):
        bench.clients["rsp"].append(bench.random_request(k % 3))
    bench.side_notes += [("ctx_cqe_err", 0 << 16 | 77), ("rsp_cqe_srq", 12),
                         ("ctx_cqe_err", 1 << 16 | 2), ("rdr_cqe_ring_err", 0xFFFF)]
    await bench.settle(watchdog=60000)
    bench.check_completions()
    bases = {(c["base"] << 5): n for n, c in bench.ref.cq.items()}
    failed_cqs = []
    for index in sorted(bench.failing_cqes):
        addr = bench.writes[index][0]
        failed_cqs.append(next(n for base, n in bases.items()
                               if base <= addr < base + 32 * (1 << bench.ref.cq[n]["log_size"])))
    got = sorted((e["event_type"], e["number"], e["cause"]) for _, e in bench.entries)
    want = sorted([(EV_CQ_ERROR, n, CAUSE_HOST_BUS) for n in failed_cqs] +
                  [(EV_QP_FATAL, 77, CAUSE_HOST_BUS), (EV_SRQ_LIMIT, 12, 0),
                   (EV_CQ_ERROR, 2, CAUSE_HOST_BUS), (EV_DEFER_READ_RING_ERROR, 0xFFFF, CAUSE_HOST_BUS)])
    assert got == want, f"event entries {got}, expected {want}"
    assert all(e["owner"] == 1 for _, e in bench.entries)


@cocotb.test()
async def cqe_failures_close_together(dut):
    """Many CQE writes fail with their B responses held back and then answered together: every
    failure raises its own CQ_ERROR for its own CQ, and the CQEs after them are still written."""
    rng = random.Random(43)
    await start(dut)
    bench = Bench(dut, rng, eq_log_size=6)
    for n in range(3):
        bench.ctx[n]["log_size"] = bench.ref.cq[n]["log_size"] = 6
    for rnd in range(3):
        first_write, first_entry = len(bench.ref.writes), len(bench.entries)
        count = 40
        bench.failing_cqes = {first_write + k for k in rng.sample(range(count), 14)}
        bench.b_hold_until = bench.now + 300
        for k in range(count):
            bench.clients[rng.choice(["rsp", "rqc"])].append(bench.random_request(k % 3))
        await bench.settle(watchdog=bench.now + 60000)
        bench.check_completions()
        bases = {(c["base"] << 5): n for n, c in bench.ref.cq.items()}

        def cq_of(addr):
            return next(n for base, n in bases.items()
                        if base <= addr < base + 32 * (1 << bench.ref.cq[n]["log_size"]))

        want = sorted((EV_CQ_ERROR, cq_of(bench.writes[i][0]), CAUSE_HOST_BUS)
                      for i in bench.failing_cqes)
        got = sorted((e["event_type"], e["number"], e["cause"]) for _, e in bench.entries[first_entry:])
        assert got == want, f"round {rnd}: event entries {got}, expected {want}"
        bench.eq.ci = bench.eq.pi = (bench.eq.pi + len(got)) & 0xffff
        bench.drive_cfg()
        bench.consume_cqes(everything=True)
    assert not int(dut.cqe_dbc_eq_err_o.value) and not int(dut.cqe_dbc_msi_err_o.value)


@cocotb.test()
async def eq_and_msi_failures(dut):
    """A failed event entry write sets EQ_ERR of its queue, which then drops and counts every
    event until software clears EQ_EN and sets it again. A failed MSI write sets MSI_ERR and the
    MSIs go on. Both flags read 0 once EQ_EN is cleared, and other queues are not touched."""
    rng = random.Random(47)
    await start(dut)
    bench = Bench(dut, rng, eq_log_size=4)

    async def one_event(srqn):
        bench.side_notes.append(("rsp_cqe_srq", srqn))
        await bench.settle(watchdog=bench.now + 20000)
        bench.eq.deliver((EV_SRQ_LIMIT, srqn, 0))
        bench.check_entries()

    bench.failing_msis = {1}
    bench.failing_entries = {2}
    for k in range(3):
        await one_event(k)
    assert int(dut.cqe_dbc_msi_err_o.value) == 1, "MSI_ERR not set by the failed MSI"
    assert int(dut.cqe_dbc_eq_err_o.value) == 1, "EQ_ERR not set by the failed entry"
    bench.eq.failed = True
    msis = bench.msis
    for k in range(3, 7):
        await one_event(k)
    assert len(bench.entries) == 3 and bench.eq.drops == 4 and bench.msis == msis
    assert int(dut.cqe_dbc_eq_err_o.value) == 1 and int(dut.cqe_dbc_msi_err_o.value) == 1

    # Software clears EQ_EN, which clears both flags, and enables the queue again from pi 0
    bench.eq.enabled = False
    bench.drive_cfg()
    for _ in range(4):
        await bench.step()
    assert not int(dut.cqe_dbc_eq_err_o.value) and not int(dut.cqe_dbc_msi_err_o.value)
    bench.eq.enabled, bench.eq.failed = True, False
    bench.eq.pi = bench.eq.ci = 0
    bench.drive_cfg()
    bench.failing_msis = {3, 4}
    for k in range(7, 12):
        await one_event(k)
        bench.eq.ci = bench.eq.pi
        bench.drive_cfg()
    assert len(bench.entries) == 8 and bench.entries[3][0] == EQ_BASE & ~0xf
    assert bench.msis == len(bench.entries), "MSIs stopped after a failed MSI"
    assert int(dut.cqe_dbc_msi_err_o.value) == 1 and not int(dut.cqe_dbc_eq_err_o.value)
    assert bench.event_drops == 4


@cocotb.test()
async def order_of_events_without_cq(dut):
    """SRQ limit events keep their place among QP events whose send CQ lock is slow, and entries
    are written in the order the intake took them. Context failures are taken at once and written
    ahead of the QP events that still wait for their lock, each exactly once."""
    rng = random.Random(59)
    await start(dut)
    bench = Bench(dut, rng, eq_log_size=6)
    bench.lock_delay = (60, 200)
    for rnd in range(12):
        first = len(bench.entries)
        bench.raised = []
        expect = {}
        for k in range(rng.randrange(3, 7)):
            if rng.random() < 0.5:
                qpn = rng.getrandbits(16)
                bench.fatal_queue.append(dict(qpn=qpn, cause=3, fatal=1, sq_from=0, sq_to=0,
                                              send_cqn=0, rq_from=0, rq_to=0, recv_cqn=0,
                                              last_wqe=0))
                expect[("qp", qpn)] = (EV_QP_FATAL, qpn, 3)
            else:
                number = rng.getrandbits(16)
                note = rng.choice([("rsp_cqe_srq", number), ("ctx_cqe_err", 0 << 16 | number),
                                   ("ctx_cqe_err", 1 << 16 | number % CQ_COUNT),
                                   ("rdr_cqe_ring_err", number)])
                bench.side_notes.append(note)
            # Raise the next one while this one may still wait for its lock
            for _ in range(rng.randrange(0, 40)):
                await bench.step()
        await bench.settle(watchdog=bench.now + 50000)
        order, failures = [], []
        for item in bench.raised:
            if item[0] == "qp":
                order.append(expect[item])
            elif item[0] == "rsp_cqe_srq":
                order.append((EV_SRQ_LIMIT, item[1], 0))
            elif item[0] == "rdr_cqe_ring_err":
                order.append((EV_DEFER_READ_RING_ERROR, item[1], CAUSE_HOST_BUS))
            else:
                kind, number = item[1] >> 16, item[1] & 0xffff
                failures.append((EV_CQ_ERROR if kind else EV_QP_FATAL, number, CAUSE_HOST_BUS))
        got = [(e["event_type"], e["number"], e["cause"]) for _, e in bench.entries[first:]]
        in_order = [e for e in got if not (e[2] == CAUSE_HOST_BUS and e in failures)]
        assert in_order == order, f"round {rnd}: entries {in_order}, raised {order}"
        assert sorted(e for e in got if e not in in_order) == sorted(failures), \
            f"round {rnd}: entries {got}, context failures {failures}"
        for event in got:
            bench.eq.deliver(event)
        bench.check_entries()
        bench.eq.ci = bench.eq.pi
        bench.drive_cfg()


@cocotb.test()
async def context_failures_behind_lock(dut):
    """The context cache keeps a failed fill in its miss entry until we take it, and a CQ lock can
    need one of those entries. Here the lock is answered only once four failures have been taken,
    while the intake is full of completions for that CQ: every failure must be taken and written
    while the lock waits, and the completions follow."""
    rng = random.Random(71)
    await start(dut)
    bench = Bench(dut, rng, eq_log_size=5)
    for rnd in range(4):
        first_entry, first_event = len(bench.entries), len(bench.ref.events)
        bench.raised = []
        cqn = rnd % 3
        bench.arm(cqn, ARM_NONE)
        for _ in range(6):
            bench.clients[rng.choice(["rsp", "rqc"])].append(bench.random_request(cqn))
        taken = lambda: sum(1 for item in bench.raised if item[0] == "ctx_cqe_err")  # noqa: E731
        bench.lock_held = lambda: taken() < 4
        # Let the completions fill the intake and its head's lock be accepted
        while not bench.ctx_outstanding:
            await bench.step()
        failures = [("ctx_cqe_err", rng.randrange(2) << 16 | rng.getrandbits(16)) for _ in range(4)]
        bench.side_notes += failures
        start_cycle = bench.now
        while taken() < 4:
            assert bench.ctx_outstanding, f"round {rnd}: the lock was answered while held"
            await bench.step()
            assert bench.now - start_cycle < 3000, \
                f"round {rnd}: {taken()} of 4 context failures taken while the lock waits"
        bench.lock_held = None
        await bench.settle(watchdog=bench.now + 20000)
        want = [(EV_CQ_ERROR if value >> 16 else EV_QP_FATAL, value & 0xffff, CAUSE_HOST_BUS)
                for _, value in failures]
        # A CQ that software has not read far enough overflows, behind the failures
        want += bench.ref.events[first_event:]
        got = [(e["event_type"], e["number"], e["cause"]) for _, e in bench.entries[first_entry:]]
        assert got == want, f"round {rnd}: entries {got}, expected {want}"
        for event, need in zip(want, [0] * 4 + bench.ref.event_needs[first_event:]):
            bench.eq.deliver(event, need)
        bench.check_entries()
        bench.eq.ci = bench.eq.pi
        bench.drive_cfg()
        bench.consume_cqes(everything=True)
    bench.check_completions()


@cocotb.test()
async def placement_runs_past_long_send_range(dut):
    """Placement finishes the jobs owed to a note while its long send range runs, and then more,
    until the 4-bit counts have run more than half their range past the note's mark. The receive
    range still starts once the send range ends. A note without a receive range never waits for
    placement, so a second note flushes while placement lags."""
    rng = random.Random(71)
    await start(dut)
    bench = Bench(dut, rng, eq_log_size=6)
    for n in range(2):
        bench.ctx[n]["log_size"] = bench.ref.cq[n]["log_size"] = 10
    bench.rsp_progress = (5, 2, 0)
    note = dict(qpn=320, fatal=0, cause=0, sq_from=0, sq_to=300, send_cqn=0,
                rq_from=7, rq_to=10, recv_cqn=1, last_wqe=0)
    first = len(bench.flush_taken)
    bench.fatal_queue.append(note)
    while len(bench.flush_taken) - first < 20:
        await bench.step()
    # done steps one job a cycle from 2 to 14, with handed one ahead
    for done in range(3, 15):
        bench.rsp_progress = (min(done + 1, 14), done, 0)
        await bench.step()
    await bench.settle(watchdog=bench.now + 20000)
    recvs = [c for c, recv in bench.flush_taken[first:] if recv]
    assert len(recvs) == 3, f"receive range of {len(recvs)} requests after placement ran past the mark"

    # Placement lags by two jobs and never catches up during these notes
    bench.rsp_progress = (1, 255, 0)
    first = len(bench.flush_taken)
    for k in range(2):
        bench.fatal_queue.append(dict(qpn=330 + k, fatal=0, cause=0, sq_from=100, sq_to=104, send_cqn=0,
                                      rq_from=k, rq_to=k, recv_cqn=1, last_wqe=0))
    for _ in range(200):
        await bench.step()
    sends = [c for c, recv in bench.flush_taken[first:] if not recv]
    assert len(sends) == 8, f"{len(sends)} send requests of two notes without a receive range"
    bench.rsp_progress = (1, 1, 0)
    await bench.settle(watchdog=bench.now + 20000)
    bench.consume_cqes(everything=True)
    bench.check_completions()


@cocotb.test()
async def drained_during_long_flush(dut):
    """An SQ drained event raised while a long flush runs is written before the flush has
    finished, after the CQEs the unit had taken when it came up, and the flush goes on from the
    WQE it had reached."""
    rng = random.Random(67)
    await start(dut)
    bench = Bench(dut, rng, eq_log_size=4)
    for n in range(2):
        bench.ctx[n]["log_size"] = bench.ref.cq[n]["log_size"] = 10
    for trial in range(3):
        first_taken, first_entry = len(bench.flush_taken), len(bench.entries)
        qpn = 500 + trial
        note = dict(qpn=qpn, fatal=1, cause=2, sq_from=0xFF00, sq_to=0x0100, send_cqn=0,
                    rq_from=40, rq_to=300, recv_cqn=1, last_wqe=0)
        bench.fatal_queue.append(note)
        # Raise the drained event once the flush is under way, in the send or receive range
        while len(bench.flush_taken) - first_taken < (60 if trial != 1 else 600):
            await bench.step()
        bench.drained_queue.append((700 + trial, rng.randrange(2)))
        await bench.settle(watchdog=bench.now + 100000)
        taken = [c for c, _ in bench.flush_taken[first_taken:]]
        assert len(taken) == 0x200 + 260
        written = bench.entries[first_entry:]
        assert [(e["event_type"], e["number"]) for _, e in written] == \
            [(EV_QP_FATAL, qpn), (EV_SQ_DRAINED, 700 + trial)]
        drained_at = bench.entry_times[first_entry + 1]
        assert drained_at < taken[-1] - 100, \
            f"trial {trial}: drained entry at {drained_at}, the flush ended at {taken[-1]}"
        bench.eq.deliver((EV_QP_FATAL, qpn, 2), bench.fatal_needs[-1])
        bench.eq.deliver((EV_SQ_DRAINED, 700 + trial, 0), bench.drained_taken[-1][1])
        bench.check_entries()
        bench.eq.ci = bench.eq.pi
        bench.drive_cfg()
        bench.consume_cqes(everything=True)
    bench.check_completions()


@cocotb.test()
async def ring_error_during_long_flush(dut):
    """A lost ring entry's note that comes while a long flush runs, and while a second long note
    waits, has its DEFER_RING_ERROR entry written before the first flush has finished. Both
    flushes go on from the WQE they had reached."""
    rng = random.Random(73)
    await start(dut)
    bench = Bench(dut, rng, eq_log_size=4)
    for n in range(2):
        bench.ctx[n]["log_size"] = bench.ref.cq[n]["log_size"] = 11
    for trial in range(2):
        first_taken, first_entry = len(bench.flush_taken), len(bench.entries)
        long_notes = [dict(qpn=540 + 2 * trial + k, fatal=1, cause=2, sq_from=0xFF00, sq_to=0x0100,
                           send_cqn=k, rq_from=40, rq_to=300, recv_cqn=k, last_wqe=0) for k in range(2)]
        bench.fatal_queue.extend(long_notes)
        while len(bench.flush_taken) - first_taken < (60 if trial == 0 else 400):
            await bench.step()
        index = 0x1230 + trial
        bench.fatal_queue.append(dict(qpn=index, fatal=1, cause=CAUSE_HOST_BUS, sq_from=0, sq_to=0,
                                      send_cqn=0, rq_from=0, rq_to=0, recv_cqn=0, last_wqe=0,
                                      ring_error=1))
        await bench.settle(watchdog=bench.now + 200000)
        taken = [c for c, _ in bench.flush_taken[first_taken:]]
        assert len(taken) == 2 * (0x200 + 260)
        written = [(e["event_type"], e["number"], e["cause"]) for _, e in bench.entries[first_entry:]]
        assert written == [(EV_QP_FATAL, long_notes[0]["qpn"], 2), (EV_DEFER_RING_ERROR, index, CAUSE_HOST_BUS),
                           (EV_QP_FATAL, long_notes[1]["qpn"], 2)], f"trial {trial}: entries {written}"
        ring_at = bench.entry_times[first_entry + 1]
        assert ring_at < taken[0x200 + 260 - 1] - 100, \
            f"trial {trial}: ring error entry at {ring_at}, the first flush ended at {taken[0x200 + 259]}"
        needs = bench.fatal_needs[-3:]
        for event, need in zip(written, [needs[0], 0, needs[1]]):
            bench.eq.deliver(event, need)
        bench.check_entries()
        bench.eq.ci = bench.eq.pi
        bench.drive_cfg()
        bench.consume_cqes(everything=True)
    bench.check_completions()


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset while CQEs, events and MSIs are in flight: outputs drop in reset, and afterwards the
    unit starts over with pi at zero, taking a request in the first cycle."""
    rng = random.Random(37)
    await start(dut)
    for trial in range(3):
        bench = Bench(dut, rng, eq_log_size=2)
        for n in range(CQ_COUNT):
            bench.arm(n, ARM_ANY)
        bench.fatal_queue.extend(dict(qpn=q, cause=3) for q in range(3))
        for _ in range(30):
            bench.clients[rng.choice(["rsp", "rqc"])].append(bench.random_request())
        for _ in range(rng.randrange(20, 200)):
            await bench.step()
        assert not bench.errors, "\n".join(bench.errors[:10])
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(3):
            await ReadOnly()
            for name in ("rsp_cqe_req_ready_o", "rqc_cqe_req_ready_o", "cqe_ctx_req_valid_o",
                         "cqe_dma_wr_req_valid_o", "cqe_dma_wr_beat_valid_o", "cqe_dbc_err_valid_o",
                         "cqe_dbc_flush_ready_o"):
                assert not int(getattr(dut, name).value), f"{name} high in reset"
            await FallingEdge(dut.clk)
            for name in ("rsp", "rqc"):
                getattr(dut, f"{name}_cqe_req_valid_i").value = 0
            dut.dbc_cqe_flush_valid_i.value = 0
            dut.ctx_cqe_rsp_valid_i.value = 0
            dut.dma_cqe_wr_done_i.value = 0
        dut.rst_n.value = 1

        # A fresh engine: new contexts, an empty event queue, one request from the first cycle
        bench = Bench(dut, rng, eq_log_size=2)
        bench.arm(trial, ARM_ANY)
        bench.clients["rsp"].append(bench.random_request(trial))
        await bench.settle(watchdog=bench.now + 20000)
        assert bench.ref.events == [(EV_COMPLETION, trial, 0)]
        bench.eq.deliver(bench.ref.events[0], bench.ref.event_needs[0])
        bench.check_entries()
        bench.check_completions()
        assert bench.entries[0][0] == EQ_BASE & ~0xf and bench.entries[0][1]["owner"] == 1
        assert bench.msis == 1


@cocotb.test()
async def placement_count_jumps(dut):
    """Placement's finished count names the oldest job not finished, so it jumps when an older job
    finishes after younger ones and can pass the note's mark without meeting it, across the wrap
    too. The receive range starts once the count is at or past the mark, and not while it is up to
    five jobs behind. A jump during a long send range, after which the count runs on more than half
    its range past the mark, still lets the receive range start."""
    rng = random.Random(83)
    await start(dut)
    bench = Bench(dut, rng, eq_log_size=6)
    for n in range(2):
        bench.ctx[n]["log_size"] = bench.ref.cq[n]["log_size"] = 10
    for trial, (mark, behind, jump) in enumerate(((9, 7, 10), (255, 253, 1), (2, 253, 4), (4, 0, 6))):
        bench.rsp_progress = (mark, behind, 0)
        note = dict(qpn=340 + trial, fatal=0, cause=0, sq_from=20, sq_to=22, send_cqn=0,
                    rq_from=5, rq_to=7, recv_cqn=1, last_wqe=0)
        first = len(bench.flush_taken)
        bench.fatal_queue.append(note)
        for _ in range(120):
            await bench.step()
        taken = [recv for _, recv in bench.flush_taken[first:]]
        assert taken == [0, 0], f"trial {trial}: requests {taken} with placement {mark - behind & 255} behind"
        bench.rsp_progress = ((jump + 1) % 256, jump, 0)
        await bench.settle(watchdog=bench.now + 20000)
        recvs = [c for c, recv in bench.flush_taken[first:] if recv]
        assert len(recvs) == 2, f"trial {trial}: {len(recvs)} receive requests after the count went {behind} to {jump}"

    bench.rsp_progress = (11, 9, 0)
    first = len(bench.flush_taken)
    bench.fatal_queue.append(dict(qpn=350, fatal=0, cause=0, sq_from=0, sq_to=300, send_cqn=0,
                                  rq_from=30, rq_to=33, recv_cqn=1, last_wqe=0))
    while len(bench.flush_taken) - first < 20:
        await bench.step()
    # past half the count range, so only the flag taken at the mark lets the range start
    for done in [14] + list(range(15, 160)):
        bench.rsp_progress = ((done + 1) % 256, done % 256, 0)
        await bench.step()
    assert len(bench.flush_taken) - first < 300, "the send range ended before the count ran on"
    await bench.settle(watchdog=bench.now + 20000)
    recvs = [c for c, recv in bench.flush_taken[first:] if recv]
    assert len(recvs) == 3, f"{len(recvs)} receive requests after a jump in a long send range"
    bench.check_completions()


@cocotb.test()
async def msi_waits_for_entry_response(dut):
    """An MSI is issued only after the B response of the entry it follows, with the registers of
    that moment. Software that writes a new MSI_DATA while the host holds the entry's B gets the
    new value, and clearing MSI_EN or EQ_EN meanwhile cancels the MSI owed."""
    rng = random.Random(79)
    await start(dut)
    bench = Bench(dut, rng, eq_log_size=3)

    def new_data():
        bench.msi_datas[0] ^= 0x0055_AA00

    def msi_off():
        bench.msi_enable = 0

    def eq_off():
        bench.eq.enabled = False
        bench.eq.pi = bench.eq.ci = 0

    for k, change in enumerate([None, new_data, msi_off, None, eq_off, None, new_data]):
        n = k % 3
        bench.eq.ci = bench.eq.pi
        bench.drive_cfg()
        bench.arm(n, ARM_ANY)
        first, entries, msis = len(bench.ref.events), len(bench.entries), bench.msis
        bench.clients["rsp"].append(bench.random_request(n))
        while len(bench.entries) == entries:
            await bench.step()
            assert bench.now < 100000, "watchdog: no entry written"
        bench.eq.deliver(bench.ref.events[first], bench.ref.event_needs[first])
        # The host holds the entry's B for 200 cycles, and software writes meanwhile
        bench.b_hold_until = bench.now + 200
        if change is not None:
            change()
            bench.drive_cfg()
        await bench.settle(watchdog=bench.now + 20000)
        bench.check_entries()
        want = 0 if change in (msi_off, eq_off) else 1
        assert bench.msis - msis == want, f"event {k}: {bench.msis - msis} MSIs, expected {want}"
        bench.msi_enable = 1
        bench.eq.enabled = True
        bench.consume_cqes(everything=True)
    bench.check_completions()


@cocotb.test()
async def msi_values_at_dma_issue(dut):
    """The DMA holds each MSI 120 cycles behind placement writes, and software clears MSI_EN, or
    EQ_EN, or writes MSI_DATA 0 to 156 cycles after the unit handed the MSI over, one try each 12
    cycles. The unit answers the DMA's lookup at AW with the registers of that cycle, so the MSI is
    cancelled, or carries the new value, exactly when the change came first."""
    rng = random.Random(83)
    await start(dut)
    bench = Bench(dut, rng, eq_log_size=3)
    bench.msi_hold = (120, 121)
    seen = {}
    for kind in ("MSI_EN", "EQ_EN", "MSI_DATA"):
        for offset in range(0, 157, 12):
            n = offset % 3
            bench.eq.ci = bench.eq.pi
            bench.drive_cfg()
            bench.arm(n, ARM_ANY)
            first, handed, msis = len(bench.ref.events), len(bench.msi_handed), bench.msis
            cancelled = bench.msi_cancelled
            bench.clients["rsp"].append(bench.random_request(n))
            while len(bench.msi_handed) == handed:
                await bench.step()
                assert bench.now < 100000, "watchdog: no MSI handed to the DMA"
            bench.eq.deliver(bench.ref.events[first], bench.ref.event_needs[first])
            for _ in range(offset):
                await bench.step()
            if kind == "MSI_EN":
                bench.msi_enable = 0
            elif kind == "EQ_EN":
                bench.eq.enabled = False
            else:
                bench.msi_datas[0] ^= 0x0077_0000
            bench.drive_cfg()
            await bench.settle(watchdog=bench.now + 20000)
            bench.check_entries()
            # The change is driven from the step after the offset, so the MSI sees it from 120 on
            before = offset >= 120
            if kind == "MSI_DATA":
                assert (bench.msis - msis, bench.msi_cancelled - cancelled) == (1, 0), f"{kind} at {offset}"
            else:
                assert (bench.msis - msis, bench.msi_cancelled - cancelled) == (int(before), int(not before)), \
                    f"{kind} cleared {offset} cycles after the handover: {bench.msis - msis} MSIs"
            seen.setdefault(kind, set()).add(before)
            bench.msi_enable = 1
            if not bench.eq.enabled:
                bench.eq.enabled = True
                bench.eq.pi = bench.eq.ci = 0
            bench.drive_cfg()
            bench.consume_cqes(everything=True)
    assert all(seen[kind] == {True, False} for kind in seen)
    bench.check_completions()


def test_cqe():
    from runner import RTL, read_filelist, run

    run(
        toplevel="cps_cqe",
        sources=read_filelist("cqe/cqe.f") + [RTL / "chk" / "cps_cqe_chk.sv"],
        test_module="test_cqe",
        test_dir=Path(__file__).resolve().parent,
        build_name="cps_cqe",
    )
