"""Models around cps_sch: context port, address handles, translation, DMA, builder and requester
completion, plus the segmentation reference the jobs are checked against."""

import os
import random
import sys
from collections import deque
from pathlib import Path

from cocotb.triggers import FallingEdge, ReadOnly

REPO = Path(__file__).resolve().parents[3]
if str(REPO) not in sys.path:
    sys.path.insert(0, str(REPO))

from dv.model.pkgdefs import PKG_DEFS as P, Struct  # noqa: E402

# Package layouts
QPC = P.struct("qpc_t")
COMMON = P.struct("qpc_common_t")
REQ = P.struct("qpc_req_t")
WQE = P.struct("send_wqe_t")
AH = P.struct("ah_t")
AH_RSP = P.struct("ah_rsp_t")
CTX_REQ = P.struct("ctx_req_t")
CTX_RSP = P.struct("ctx_rsp_t")
MTT_REQ = P.struct("mtt_req_t")
MTT_RSP = P.struct("mtt_rsp_t")
RD_REQ = P.struct("dma_rd_req_t")
RD_RSP = P.struct("dma_rd_rsp_t")
PAY_REQ = P.struct("dma_pay_req_t")
JOB = P.struct("tx_job_t")
NOTE = P.struct("sq_note_t")
EPOCH = P.struct("epoch_note_t")
RETIRED = P.struct("sq_retire_note_t")
RETIRE = P.struct("sch_retire_req_t")
STOP = P.struct("sch_retire_stop_t")
REC = P.struct("sch_retire_rec_t")
SENT = P.struct("sch_sent_note_t")
INV_REQ = P.struct("mtt_inv_req_t")
# The scheduler's completion request (rtl/sch/cps_sch_pkg.sv), most significant field first
CPL = Struct(
    "sch_cpl_req_t",
    [("qpn", 16, None), ("sq_idx", 16, None), ("opcode", 4, None), ("signaled", 1, None),
     ("byte_len", 32, None), ("status", 8, None), ("early", 1, None)],
)

# Encodings
RC, UC, UD = 0, 1, 2
TRANSPORT = {RC: 0x00, UC: 0x20, UD: 0x60}
SEND, SEND_IMM, SEND_INV, WRITE, WRITE_IMM, READ, CMP_SWAP, FETCH_ADD, LOCAL_INV = range(9)
QPS_RTS = 3
QPS_SQD = 4
OP_LOCK, OP_WRITE_UNLOCK, OP_UNLOCK, OP_PEEK, OP_PIN, OP_UNPIN = range(6)
RSP_OK, RSP_NOPIN, RSP_BADNUM = range(3)
CLIENT_WQE = 1
ST_SUCCESS, ST_LOC_LEN, ST_LOC_QP_OP, ST_LOC_PROT = 0, 1, 2, 4
KEY_OK, KEY_ERR_PD = 0, 3
ACK_KIND, NAK_KIND, RNR_KIND, TIMEOUT_KIND = range(4)
NAK_PSN_SEQ = 0
PAY_TICKETS = 128
TXB_REQ_DEPTH, TXB_RETX_DEPTH = 4, 2     # the builder queue depths that cps_sch takes by default
PSN_MASK = (1 << 24) - 1
PHYS_BASE = 0x40_0000_0000
TRACE = bool(os.environ.get("SCH_TRACE"))


def mtu_bytes(code):
    return 256 << (code - 1)


def psn_le(a, b):
    """a is at or before b with 24-bit wrap."""
    return ((b - a) & PSN_MASK) < (1 << 23)


def psn_before(a, b):
    """a is strictly before b with 24-bit wrap."""
    return a != b and psn_le(a, b)


def phys(va):
    """Translation used by the model: 4 KB pages spread two apart."""
    return PHYS_BASE + ((va >> 12) << 13) + (va & 0xFFF)


def translate(va, length):
    seg0 = min(length, 4096 - (va & 0xFFF))
    seg1 = length - seg0
    return (phys(va), seg0, phys(va + seg0) if seg1 else 0, seg1)


OPS = {
    # (first, middle, last, only) low five bits of the opcode
    SEND: (0x00, 0x01, 0x02, 0x04),
    SEND_IMM: (0x00, 0x01, 0x03, 0x05),
    SEND_INV: (0x00, 0x01, 0x16, 0x17),
    WRITE: (0x06, 0x07, 0x08, 0x0A),
    WRITE_IMM: (0x06, 0x07, 0x09, 0x0B),
}


def segment(qp, w, psn):
    """Packets of one WQE as the segmentation rules give them; returns (packets, next psn)."""
    op, length = w["opcode"], w["length"]
    mtu = mtu_bytes(qp.mtu)
    base = dict(qpn=qp.qpn, pkey_index=qp.pkey_index,
                dest_qp=w["ud_remote_qpn"] if qp.svc == UD else qp.remote_qpn,
                ahn=w["ud_ahn"] if qp.svc == UD else qp.ahn, uid=w["uid"])
    if op == READ:
        npk = max(1, -(-length // mtu))
        pkt = dict(base, opcode=0x0C, psn=psn, ack_req=1, pay_len=0, se=0, first=True, last=True,
                   reth=(w["raddr"], w["rkey"], length), imm=0, offset=0, atomic=None)
        return [pkt], (psn + npk) & PSN_MASK
    if op in (CMP_SWAP, FETCH_ADD):
        pkt = dict(base, opcode=0x13 if op == CMP_SWAP else 0x14, psn=psn, ack_req=1, pay_len=0,
                   se=0, first=True, last=True, reth=None, imm=0, offset=0,
                   atomic=(w["raddr"], w["rkey"], w["swap_add"], w["compare"]))
        return [pkt], (psn + 1) & PSN_MASK
    npk = max(1, -(-length // mtu))
    pkts = []
    for i in range(npk):
        first, last = i == 0, i == npk - 1
        codes = OPS[op]
        low = codes[3] if first and last else codes[0] if first else codes[2] if last else codes[1]
        pay = length - mtu * i if last else mtu
        is_write = op in (WRITE, WRITE_IMM)
        pkts.append(dict(
            base, opcode=TRANSPORT[qp.svc] | low, psn=psn,
            ack_req=int(qp.svc == RC and (last or i % 64 == 63)), pay_len=pay,
            se=int(bool(w["solicited"]) and last and op in (SEND, SEND_IMM, SEND_INV, WRITE_IMM)),
            first=first, last=last,
            reth=(w["raddr"], w["rkey"], length) if is_write and first else None,
            imm=w["imm_inv"] if last and op in (SEND_IMM, SEND_INV, WRITE_IMM) else 0,
            offset=mtu * i, atomic=None))
        psn = (psn + 1) & PSN_MASK
    return pkts, psn


class Qp:
    def __init__(self, qpn, svc=RC, mtu=1, psn=0, log_size=6, ahn=None, pd=None, max_rd=4):
        self.qpn = qpn
        self.svc = svc
        self.mtu = mtu
        self.pkey_index = qpn % 16
        self.remote_qpn = 0x800000 | qpn
        self.ahn = ahn if ahn is not None else qpn % 8
        self.pd = pd if pd is not None else 0x100 + qpn
        self.epoch = qpn & 0xFF
        self.log_size = log_size
        self.sq_base = 0x1000 + qpn * 0x40    # in 128 B units
        self.common = dict(state=QPS_RTS, svc=svc, mtu=mtu, pkey_index=self.pkey_index,
                           remote_qpn=self.remote_qpn, ahn=self.ahn, pd=self.pd,
                           epoch=self.epoch, send_cqn=7, recv_cqn=8, rq_base=0x55,
                           min_rnr_timer=3)
        self.req = dict(sq_base=self.sq_base, sq_log_size=log_size, sq_pi=0, sq_ci=0,
                        next_psn=psn, una_psn=psn, send_idx=0, send_offset=0, active=0,
                        act_idx=0, max_rd_atomic=max_rd, retry_init=5, timeout=qpn % 32,
                        expiry_tick=0x1234, rnr_wait=0)
        self.ring = {}
        self.posted = []        # WQEs in SQ order
        self.exp_psn = psn      # PSN the reference has reached
        self.exp_pkts = deque()
        self.seen = []          # jobs observed, in order: (psn, ack_req)
        self.retire_ptr = 0     # next WQE index expected to retire
        self.acked = (psn - 1) & PSN_MASK
        self.exp_cpls = deque()
        self.halted = False
        self.ignore_jobs = False
        self.pinned = False
        self.bad_key = False
        self.old_epochs = set()
        self.no_ack = False
        self.retx_end = None
        self.cur_high = None    # newest PSN sent in the current epoch
        self.stale = 0          # jobs of an old epoch that reached the builder
        self.retired_drops = 0  # offered jobs of retired WQEs that the builder dropped
        self.retx_seen = 0


class Env:
    def __init__(self, dut, seed=1, ah_lat=2, ctx_lat=3, mtt_lat=3, wqe_lat=40, txb_ready=1.0,
                 pay_ready=1.0, retx_ready=1.0, pay_lead=0, pay_reject=0.0, inv_lat=(5, 40),
                 cpl_lat=(2, 20), ring_lat=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.ah_lat, self.ctx_lat, self.mtt_lat, self.wqe_lat = ah_lat, ctx_lat, mtt_lat, wqe_lat
        self.txb_ready, self.pay_ready = txb_ready, pay_ready
        self.qps = {}
        self.by_sq_base = {}
        self.ahs = {}
        for ahn in range(40):
            self.ahs[ahn] = dict(dlid=0x100 + ahn, src_path_bits=ahn % 128, sl=ahn % 16,
                                 grh=ahn & 1, sgid_index=ahn % 16,
                                 dgid=(0xFE80 << 112) | (ahn * 0x1111), flow_label=ahn * 3,
                                 tclass=ahn * 5 % 256, hop_limit=64)
        self.nopin = set()
        self.uid = 0
        self.errors = []
        # driven inputs
        self.cache = {}
        self.notes = deque()
        self.defer_pending = 0
        self.deferred = []
        # With ring_lat set, deferred QPs come back as ring notes that many cycles later, in
        # order and each at most once, while the scheduler has room
        self.ring_lat = ring_lat
        self.ring = deque()         # (due, QPN)
        self.cpl_lat = cpl_lat
        self.epoch_notes = deque()
        self.ctx_rsps = deque()        # (due, rsp int)
        self.ctx_log = []
        self.ah_rsps = deque()
        # Per translation port (packets, retransmissions): (due, rsp int), in request order
        self.mtt_rsps = {"": deque(), "retx_": deque()}
        self.mtt_log = []
        self.mtt_cancels = 0
        self.pay_only_retx = False
        # Cycles between the DMA's capture of a payload request and its ready, a capture that
        # ends without a ready, and a hook called at each capture
        self.pay_lead, self.pay_reject = pay_lead, pay_reject
        self.pay_check = None
        self.pay_refuse = False
        self.on_pay_take = None
        self.pay_takes = 0
        self.pay_given = []         # (cycle, ticket) of each payload request answered
        self.pay_offered = False
        self.pay_offer_retx = False
        self.wqe_reads = deque()       # (due, [beats])
        self.wqe_beats = deque()
        self.tickets_free = list(range(PAY_TICKETS))
        self.ticket_owner = {}
        self.pay_log = {}
        self.inline_uid = {}
        self.jobs = []
        self.freed = []
        self.freed_at = []
        self.retire_q = deque()
        self.retire_busy = None
        self.records = []
        self.rec_log = []
        self.cpls = []
        self.psn_idx = 0
        self.auto_ack = True
        self.ack_delay = 10
        self.pending_acks = deque()
        self.stopped = False
        self.rqc_notes = deque()
        self.tick = 0
        self.retx_ready = retx_ready
        self.txb_cpls = deque()
        self.txb_cpl_drops = 0
        self.inv_due = None
        self.inv_lat = inv_lat
        self.inv_reqs = []
        self.inv_answers = []       # cycles of the invalidation answers
        self.cpl_at = []            # (cycle, completion) as requester completion takes them
        self.taken = []             # jobs the builder took this cycle, for the sent notes
        self.offer_retired = {False: False, True: False}  # offered job named by a retire note
        self.notes_seen = 0
        self.rewind_start = None
        self.recovery = []          # cycles from a rewind's retire request to its payload read
        self.drained_events = []    # QPNs of SQ drained events
        self.park_reqs = []         # (cycle, entry) of requests to park on the transport timer
        self.nak_pulses = []        # (cycle, entry, QPN) of held error NAKs for requester completion
        self.retire_notes = []      # (QPN, PSN) of the walker's retire notes
        self.wqe_fetched = {}       # WQEs read per QPN
        self.raw_walks = []         # records of walks that the test judges itself
        self.early_wakes = deque()  # QPNs that requester completion wakes early
        # The completion unit's queue of drained events, which only our events fill, and the
        # chance that it takes one in a cycle
        self.drained_room = 4
        self.drained_take = 1.0
        self.drained_queued = 0
        # Builder queues (request, retransmission) as (cycle taken, dropped) of each job, and the
        # cycles at which picked jobs entered the header stage and beat engine, which hold two.
        # A job is picked two cycles after it was taken at the earliest and built two cycles
        # after its pick, retransmissions first. While txb_hold is set nothing is built, as
        # behind a held link, and the picks stop once the two are full.
        self.txb_queue = {False: deque(), True: deque()}
        self.txb_depth = {False: TXB_REQ_DEPTH, True: TXB_RETX_DEPTH}
        self.txb_pipe = deque()
        self.txb_hold = False
        self.txb_left = []          # cycles at which a job was dropped at its pick or built
        self.txb_reports = hasattr(dut, "txb_sch_req_pop_i")

    # ------------------------------------------------------------------ helpers
    def drive(self, name, value):
        if self.cache.get(name) != value:
            getattr(self.dut, name).value = value
            self.cache[name] = value

    def get(self, name):
        obj = self.dut
        for part in name.split("."):
            obj = getattr(obj, part)
        return int(obj.value)

    def get_free(self, name, struct, defined):
        """A word whose other fields the interface leaves free. The fields named in defined must
        carry known bits; undefined bits elsewhere read as 0."""
        text = str(getattr(self.dut, name).value).lower()
        for field in defined:
            pos, width, _ = struct.fields[field]
            bits = text[len(text) - pos - width:len(text) - pos]
            self.check(set(bits) <= {"0", "1"}, f"{name}.{field} undefined ({bits})")
        return int(text.translate(str.maketrans("xzuwl-", "000000")), 2)

    def fail(self, msg):
        self.errors.append(f"cycle {self.cycle}: {msg}")

    def check(self, cond, msg):
        if not cond:
            self.fail(msg)

    def add_qp(self, qp):
        self.qps[qp.qpn] = qp
        self.by_sq_base[qp.sq_base] = qp
        return qp

    def post(self, qp, opcode, length, inline=0, signaled=1, solicited=0, fence=0, imm=None,
             laddr=None, ud_ahn=None):
        """Write one WQE into the QP's ring and extend the reference packet list."""
        self.uid += 1
        idx = qp.req["sq_pi"]
        w = dict(opcode=opcode, length=length, inline_data=inline, signaled=signaled,
                 solicited=solicited, fence=fence,
                 imm_inv=imm if imm is not None else self.rng.getrandbits(32),
                 lkey=((qp.qpn << 8) | 0x5A) ^ (0xFF if qp.bad_key else 0),
                 laddr=laddr if laddr is not None else 0x7000_0000 + self.rng.randrange(0, 1 << 20),
                 rkey=self.rng.getrandbits(32), raddr=self.rng.getrandbits(48),
                 swap_add=self.rng.getrandbits(64), compare=self.rng.getrandbits(64),
                 ud_remote_qpn=self.rng.getrandbits(24), ud_qkey=self.rng.getrandbits(32),
                 ud_ahn=ud_ahn if ud_ahn is not None else self.rng.randrange(8, 40),
                 uid=self.uid, idx=idx)
        fields = {k: v for k, v in w.items() if k not in ("uid", "idx")}
        word = WQE.pack(**fields)
        qp.ring[idx % (1 << qp.log_size)] = (word, self.uid)
        qp.req["sq_pi"] = (idx + 1) & 0xFFFF
        w["error"] = self.local_error(qp, w)
        w["li"] = opcode == LOCAL_INV and w["error"] is None
        if w["li"] and not qp.halted:
            # A local invalidate takes no PSN and completes through the scheduler
            qp.exp_cpls.append((idx, opcode, signaled, 0, ST_SUCCESS))
        elif w["error"] is None and not qp.halted:
            pkts, nxt = segment(qp, w, qp.exp_psn)
            w["first_psn"], w["last_psn"] = qp.exp_psn, (nxt - 1) & PSN_MASK
            w["npkts"] = len(pkts)
            qp.exp_psn = nxt
            qp.exp_pkts.extend(pkts)
            if qp.svc != RC:
                qp.exp_cpls.append((idx, opcode, signaled, length, ST_SUCCESS))
        elif not qp.halted:
            qp.halted = True
            qp.exp_cpls.append((idx, opcode, signaled, length, w["error"]))
        qp.posted.append(w)
        return w

    @staticmethod
    def local_error(qp, w):
        op, length = w["opcode"], w["length"]
        allowed = {RC: {SEND, SEND_IMM, SEND_INV, WRITE, WRITE_IMM, READ, CMP_SWAP, FETCH_ADD, LOCAL_INV},
                   UC: {SEND, SEND_IMM, WRITE, WRITE_IMM, LOCAL_INV}, UD: {SEND, SEND_IMM}}[qp.svc]
        if op not in allowed:
            return ST_LOC_QP_OP
        if qp.svc == UD and length > mtu_bytes(qp.mtu):
            return ST_LOC_LEN
        if w["inline_data"] and op in (SEND, SEND_IMM, SEND_INV, WRITE, WRITE_IMM) and length > 64:
            return ST_LOC_LEN
        if length > 1 << 31:
            return ST_LOC_LEN
        return None

    def ring_doorbell(self, qp, from_ring=0, drain=0):
        self.notes.append(NOTE.pack(qpn=qp.qpn, sq_pi=qp.req["sq_pi"], from_ring=from_ring,
                                    drain=drain))

    # --------------------------------------------------------------- main loop
    async def run(self):
        dut = self.dut
        while not self.stopped:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.drive_inputs()
            await ReadOnly()
            self.sample()

    def drive_inputs(self):
        cyc = self.cycle
        # doorbell unit
        if self.ring and self.ring[0][0] <= cyc and self.get("sch_dbc_room_o"):
            qp = self.qps[self.ring.popleft()[1]]
            self.ring_doorbell(qp, from_ring=1)
        self.drive("dbc_sch_note_valid_i", int(bool(self.notes)))
        if self.notes:
            self.drive("dbc_sch_note_i", self.notes[0])
        self.drive("sch_dbc_defer_ready_i", 1)
        self.drive("dbc_sch_defer_pending_i", int(bool(self.defer_pending or self.ring)))
        if self.epoch_notes:
            self.drive("dbc_epoch_note_valid_i", 1)
            self.drive("dbc_epoch_note_i", self.epoch_notes.popleft())
        else:
            self.drive("dbc_epoch_note_valid_i", 0)
        if self.rqc_notes:
            self.drive("rqc_epoch_note_valid_i", 1)
            self.drive("rqc_epoch_note_i", self.rqc_notes.popleft())
        else:
            self.drive("rqc_epoch_note_valid_i", 0)
        self.drive("rqc_sch_tick_i", self.tick & ((1 << 33) - 1))
        # context
        self.drive("sch_ctx_req_ready_i", 1)
        if self.ctx_rsps and self.ctx_rsps[0][0] <= cyc:
            self.drive("ctx_sch_rsp_valid_i", 1)
            self.drive("ctx_sch_rsp_i", self.ctx_rsps.popleft()[1])
        else:
            self.drive("ctx_sch_rsp_valid_i", 0)
        self.drive("sch_ctx_ah_req_ready_i", 1)
        if self.ah_rsps and self.ah_rsps[0][0] <= cyc:
            self.drive("ctx_sch_ah_rsp_valid_i", 1)
            self.drive("ctx_sch_ah_rsp_i", self.ah_rsps.popleft()[1])
        else:
            self.drive("ctx_sch_ah_rsp_valid_i", 0)
        # translation
        for port, rsps in self.mtt_rsps.items():
            self.drive(f"sch_mtt_{port}req_ready_i", 1)
            mtt_valid = bool(rsps) and rsps[0][0] <= cyc
            self.drive(f"mtt_sch_{port}rsp_valid_i", int(mtt_valid))
            if mtt_valid:
                self.drive(f"mtt_sch_{port}rsp_i", rsps[0][1])
        # DMA
        self.drive("sch_dma_rd_req_ready_i", 1)
        while self.wqe_reads and self.wqe_reads[0][0] <= cyc:
            self.wqe_beats.extend(self.wqe_reads.popleft()[1])
        if self.wqe_beats and self.tickets_free:
            beat = self.wqe_beats.popleft()
            ticket = self.tickets_free.pop(0)
            self.ticket_owner[ticket] = ("inline", beat["uid"])
            self.inline_uid[ticket] = beat["uid"]
            self.drive("dma_rd_rsp_valid_i", 1)
            if TRACE:
                print(f"cycle {cyc}: WQE beat {beat['beat']} cookie {beat['cookie']:#x}")
            self.drive("dma_rd_rsp_i", RD_RSP.pack(
                client=CLIENT_WQE, cookie=beat["cookie"], beat=beat["beat"], last=0,
                ticket_valid=1, ticket=ticket, data=beat["data"]))
        else:
            self.drive("dma_rd_rsp_valid_i", 0)
        # As in the DMA, a request is taken, and then answered, only after it has been offered for
        # a cycle, and until it is taken the scheduler may offer another in its place. With a
        # lead, the capture comes first and the ready pay_lead cycles later. A ready is never
        # followed by another in the next cycle, because the request offered in the cycle of a
        # ready belongs to the next item and has not been captured.
        if self.pay_check is None:
            fresh = self.pay_offered and not self.cache.get("sch_dma_pay_req_ready_i")
            pay_ok = bool(self.tickets_free) and fresh and self.rng.random() < self.pay_ready
            if self.pay_only_retx:
                # Landing room for retransmissions only, which may use the reserve
                pay_ok = bool(self.tickets_free) and fresh and self.pay_offer_retx
            pay_taken = pay_ok
            if pay_ok and self.pay_lead:
                self.pay_check = self.pay_lead
                self.pay_refuse = self.rng.random() < self.pay_reject
                self.pay_takes += 1
                pay_ok = False
                if self.on_pay_take is not None:
                    self.on_pay_take(self.pay_refuse)
        else:
            self.pay_check -= 1
            pay_taken = True
            pay_ok = self.pay_check == 0
            if pay_ok:
                self.pay_check = None
                if self.pay_refuse:
                    # Refused at the check, so the scheduler may withdraw it from here on
                    pay_ok = pay_taken = False
        self.drive("sch_dma_pay_req_ready_i", int(pay_ok))
        self.drive("dma_sch_pay_taken_i", int(pay_taken))
        self.drive("dma_sch_pay_ticket_i", self.tickets_free[0] if self.tickets_free else 0)
        self.drive("sch_dma_free_ready_i", int(self.rng.random() < 0.8))
        # builder
        sent = bool(self.txb_pipe) and not self.txb_hold and self.txb_pipe[0] <= cyc - 2
        if sent:
            self.txb_pipe.popleft()
            self.txb_left.append(cyc)
        pick = None
        for retx in (True, False):
            queue = self.txb_queue[retx]
            if pick is None and queue and queue[0][0] <= cyc - 2 and len(self.txb_pipe) < 2:
                pick = (retx, queue.popleft()[1])
                if pick[1]:
                    self.txb_left.append(cyc)
                else:
                    self.txb_pipe.append(cyc)
        if self.txb_reports:
            self.drive("txb_sch_req_pop_i", int(pick is not None and not pick[0]))
            self.drive("txb_sch_retx_pop_i", int(pick is not None and pick[0]))
            self.drive("txb_sch_drop_i", int(pick is not None and pick[1]))
            self.drive("txb_sch_sent_i", int(sent))
        for retx, port in ((False, "req"), (True, "retx")):
            room = len(self.txb_queue[retx]) < self.txb_depth[retx]
            ready = self.txb_ready if not retx else self.retx_ready
            self.drive(f"sch_txb_{port}_ready_i", int(room and self.rng.random() < ready))
        self.drive("txb_sch_cpl_drop_i", int(self.txb_cpl_drops > 0))
        self.txb_cpl_drops -= int(self.txb_cpl_drops > 0)
        cpl_due = bool(self.txb_cpls) and self.txb_cpls[0][0] <= self.cycle
        self.drive("txb_sch_cpl_valid_i", int(cpl_due))
        if cpl_due:
            self.drive("txb_sch_cpl_i", CPL.pack(**self.txb_cpls[0][1]))
        # requester completion
        if self.retire_busy is None and self.retire_q:
            self.retire_busy = self.retire_q.popleft()
            self.drive("rqc_sch_retire_i", self.retire_busy["word"])
        self.drive("rqc_sch_retire_valid_i", int(self.retire_busy is not None and
                                                 not self.retire_busy.get("sent")))
        self.drive("sch_rqc_rec_ready_i", int(self.rng.random() < 0.9))
        self.drive("sch_rqc_cpl_ready_i", int(self.rng.random() < 0.9))
        # Local invalidations are answered ok after a while
        self.drive("sch_mtt_inv_req_ready_i", int(self.inv_due is None))
        answer = self.inv_due is not None and self.inv_due <= self.cycle
        self.drive("mtt_sch_inv_rsp_valid_i", int(answer))
        self.drive("mtt_sch_inv_rsp_i", 1)
        if answer:
            self.inv_due = None
            self.inv_answers.append(cyc)
        self.drive("rqc_sch_psn_idx_i", self.psn_idx)
        # An early wake is a QPN, or (QPN, entry) for a QP still in the table
        self.drive("rqc_sch_wake_valid_i", int(bool(self.early_wakes)))
        if self.early_wakes:
            wake = self.early_wakes.popleft()
            qpn, idx = (wake, None) if isinstance(wake, int) else wake
            self.drive("rqc_sch_wake_qpn_i", qpn)
            self.drive("rqc_sch_wake_held_i", int(idx is not None))
            self.drive("rqc_sch_wake_idx_i", idx or 0)
        # completion unit, with one draw a cycle so that other tests keep their random stream
        take = self.rng.random() < self.drained_take
        if self.drained_queued and take:
            self.drained_queued -= 1
        self.drive("sch_cqe_drained_ready_i", int(self.drained_queued < self.drained_room))

    def sample(self):
        cyc = self.cycle
        g = self.get
        if self.notes and g("dbc_sch_note_ready_o"):
            self.notes.popleft()
        if g("sch_dbc_defer_valid_o"):
            qpn = g("sch_dbc_defer_o")
            self.deferred.append(qpn)
            if self.ring_lat is not None and all(q != qpn for _, q in self.ring):
                self.ring.append((cyc + self.ring_lat, qpn))
        if g("sch_rqc_park_valid_o"):
            self.park_reqs.append((cyc, g("sch_rqc_park_idx_o")))
        if g("sch_rqc_nak_valid_o"):
            self.nak_pulses.append((cyc, g("sch_rqc_nak_idx_o"), g("sch_rqc_nak_qpn_o")))
        if g("sch_ctx_req_valid_o"):
            word = self.get_free("sch_ctx_req_o", CTX_REQ, ("op", "kind", "num"))
            req = CTX_REQ.unpack(word)
            if req["op"] == OP_WRITE_UNLOCK:
                self.get_free("sch_ctx_req_o", CTX_REQ, ("line", "wr_banks", "wdata"))
            self.ctx_request(req)
        if g("sch_ctx_ah_req_valid_o"):
            ahn = g("sch_ctx_ah_req_o")
            ah = self.ahs.get(ahn)
            word = AH_RSP.pack(bad=0, ah=ah) if ah else AH_RSP.pack(bad=1)
            self.ah_rsps.append((cyc + self.ah_lat, word))
        for port, rsps in self.mtt_rsps.items():
            answered = self.cache.get(f"mtt_sch_{port}rsp_valid_i")
            if answered and g(f"mtt_sch_{port}rsp_ready_o"):
                rsps.popleft()
            if g(f"sch_mtt_{port}cancel_o"):
                self.check(bool(rsps) and not answered, f"cancel on {port or 'packet '}port without a lookup")
                if rsps:
                    rsps.popleft()
                self.mtt_cancels += 1
            if g(f"sch_mtt_{port}req_valid_o"):
                self.mtt_request(MTT_REQ.unpack(g(f"sch_mtt_{port}req_o")), rsps)
        if g("sch_dma_rd_req_valid_o"):
            self.wqe_request(RD_REQ.unpack(g("sch_dma_rd_req_o")))
        self.pay_offered = bool(g("sch_dma_pay_req_valid_o"))
        self.check(self.pay_offered or not self.cache.get("dma_sch_pay_taken_i"),
                   "payload request withdrawn after the DMA took it")
        self.pay_offer_retx = self.pay_offered and bool(PAY_REQ.unpack(g("sch_dma_pay_req_o"))["retx"])
        if self.cache.get("sch_dma_pay_req_ready_i") and g("sch_dma_pay_req_valid_o"):
            ticket = self.tickets_free.pop(0)
            req = PAY_REQ.unpack(g("sch_dma_pay_req_o"))
            self.ticket_owner[ticket] = ("pay", req)
            self.pay_log[ticket] = req
            self.pay_given.append((cyc, ticket))
            if req["retx"] and self.rewind_start is not None:
                self.recovery.append(cyc - self.rewind_start)
                self.rewind_start = None
        if self.cache.get("sch_dma_free_ready_i") and g("sch_dma_free_valid_o"):
            ticket = g("sch_dma_free_ticket_o")
            self.freed.append(ticket)
            self.freed_at.append((cyc, ticket))
            self.release_ticket(ticket, "free port")
        # The builder marks an offered job that a retire note names, and drops it when taken
        if g("sch_txb_retire_note_valid_o"):
            note = RETIRED.unpack(g("sch_txb_retire_note_o"))
            self.retire_notes.append((note["qpn"], note["psn"]))
            for retx, port in ((False, "sch_txb_req"), (True, "sch_txb_retx")):
                if g(f"{port}_valid_o"):
                    offered = JOB.unpack(g(f"{port}_o"))
                    if offered["qpn"] == note["qpn"] and psn_before(offered["psn"], note["psn"]):
                        self.offer_retired[retx] = True
        self.taken = []
        if self.cache.get("sch_txb_req_ready_i") and g("sch_txb_req_valid_o"):
            self.job(JOB.unpack(g("sch_txb_req_o")), retx=False)
        if self.cache.get("sch_txb_retx_ready_i") and g("sch_txb_retx_valid_o"):
            self.job(JOB.unpack(g("sch_txb_retx_o")), retx=True)
        self.check(len(self.taken) <= 1, "two jobs taken in one cycle")
        # The note's fields are only defined while it is valid
        sent_valid = g("sch_rqc_sent_valid_o")
        self.sent_note(sent_valid, SENT.unpack(g("sch_rqc_sent_o")) if sent_valid else None)
        if self.retire_busy is not None and not self.retire_busy.get("sent") and \
                g("rqc_sch_retire_ready_o"):
            self.retire_busy["sent"] = True
            if RETIRE.unpack(self.retire_busy["word"])["rewind"]:
                self.rewind_start = cyc
        if self.cache.get("sch_rqc_rec_ready_i") and g("sch_rqc_rec_valid_o"):
            self.record(REC.unpack(g("sch_rqc_rec_o")))
        if self.cache.get("sch_rqc_cpl_ready_i") and g("sch_rqc_cpl_valid_o"):
            self.completion(CPL.unpack(g("sch_rqc_cpl_o")))
        if g("sch_cqe_drained_valid_o"):
            self.check(self.cache.get("sch_cqe_drained_ready_i"), "drained event with no room")
            self.drained_queued += 1
            self.drained_events.append(g("sch_cqe_drained_qpn_o"))
        if self.cache.get("txb_sch_cpl_valid_i") and g("txb_sch_cpl_ready_o"):
            self.txb_cpls.popleft()
        if self.cache.get("sch_mtt_inv_req_ready_i") and g("sch_mtt_inv_req_valid_o"):
            self.inv_reqs.append((self.cycle, INV_REQ.unpack(g("sch_mtt_inv_req_o")),
                                  len(self.rec_log), len(self.jobs)))
            self.inv_due = self.cycle + self.rng.randrange(*self.inv_lat)
        if self.auto_ack:
            self.ack_policy()

    # ---------------------------------------------------------------- context
    def ctx_request(self, r):
        qp = self.qps.get(r["num"])
        rsp = dict(status=RSP_OK, line=r["num"] % 1024, rdata=0)
        self.ctx_log.append((self.cycle, r["op"], r["num"]))
        if qp is None:
            rsp["status"] = RSP_BADNUM
        elif r["op"] == OP_PIN:
            if qp.qpn in self.nopin:
                rsp["status"] = RSP_NOPIN
            else:
                self.check(not qp.pinned, f"QP {qp.qpn} pinned twice")
                qp.pinned = True
        elif r["op"] == OP_UNPIN:
            self.check(qp.pinned, f"QP {qp.qpn} unpinned while not pinned")
            qp.pinned = False
        elif r["op"] == OP_LOCK:
            rsp["rdata"] = QPC.pack(common=qp.common, req=qp.req)
        elif r["op"] == OP_WRITE_UNLOCK:
            self.check(r["wr_banks"] == 0b010, f"write banks {r['wr_banks']:03b}")
            self.check(r["line"] == qp.qpn % 1024, "write-back line")
            new = REQ.unpack((r["wdata"] >> 256) & ((1 << 256) - 1))
            moved = ("active", "act_idx", "next_psn", "send_idx", "send_offset", "rnr_wait",
                     "expiry_tick", "park_started", "timer_park")
            for key, value in qp.req.items():
                if key not in moved + ("sq_ci", "una_psn"):
                    self.check(new[key] == value, f"QP {qp.qpn} req.{key} changed by write-back")
            for key in moved:
                qp.req[key] = new[key]
        elif r["op"] == OP_UNLOCK:
            pass
        else:
            self.fail(f"unexpected context op {r['op']}")
        self.ctx_rsps.append((self.cycle + self.ctx_lat, CTX_RSP.pack(**rsp)))

    # ------------------------------------------------------------ translation
    def mtt_request(self, r, rsps):
        owner = self.qps.get(r["key"] >> 8)
        status = KEY_OK
        if owner is None or (r["key"] & 0xFF) != 0x5A:
            status = KEY_ERR_PD
        else:
            self.check(r["pd"] == owner.pd, "translation PD")
        need = r["need"]
        need = sum(need.values()) if isinstance(need, dict) else need
        self.check(need == 0 and r["remote"] == 0, "translation rights")
        self.check(0 < r["len"] <= 4096, f"translation length {r['len']}")
        s0a, s0l, s1a, s1l = translate(r["va"], r["len"])
        word = MTT_RSP.pack(status=status, seg0_addr=s0a, seg0_len=s0l, seg1_addr=s1a,
                            seg1_len=s1l)
        self.mtt_log.append(r)
        rsps.append((self.cycle + self.mtt_lat, word))

    # -------------------------------------------------------------------- DMA
    def wqe_request(self, r):
        line = r["addr"] >> 7
        self.check(r["addr"] & 0x7F == 0, "WQE read alignment")
        self.check(r["land_odd"] == 1, "WQE read without inline landing")
        self.check(r["len"] in (128, 256), f"WQE read length {r['len']}")
        qp = None
        for base, cand in self.by_sq_base.items():
            if base <= line < base + (1 << cand.log_size):
                qp = cand
        if qp is None:
            self.fail(f"WQE read outside every ring {r['addr']:#x}")
            return
        slot = line - qp.sq_base
        count = r["len"] // 128
        self.wqe_fetched[qp.qpn] = self.wqe_fetched.get(qp.qpn, 0) + count
        self.check(slot + count <= 1 << qp.log_size, "WQE read crosses the ring end")
        beats = []
        for k in range(count):
            word, uid = qp.ring.get(slot + k, (0, 0))
            beats.append(dict(cookie=r["cookie"], beat=2 * k, data=word, uid=uid))
        self.wqe_reads.append((self.cycle + self.wqe_lat, beats))

    def release_ticket(self, ticket, why):
        if ticket not in self.ticket_owner:
            self.fail(f"ticket {ticket} released twice ({why})")
            return
        del self.ticket_owner[ticket]
        self.tickets_free.append(ticket)

    # ---------------------------------------------------------------- builder
    def job(self, j, retx):
        self.taken.append((j, retx))
        entry = [self.cycle, False]
        self.txb_queue[retx].append(entry)
        if TRACE:
            print(f"cycle {self.cycle}: job QP {j['qpn']} psn {j['psn']:#x} op {j['opcode']:#x}"
                  f"{' retx' if retx else ''} epoch {j['epoch']}")
        qp = self.qps.get(j["qpn"])
        if qp is None:
            self.fail(f"job for unknown QP {j['qpn']}")
            return
        if j["pay_src"] == 1:
            self.release_ticket(j["pay_ticket"], "job")
        retired, self.offer_retired[retx] = self.offer_retired[retx], False
        # The builder drops a job of an old epoch
        if j["epoch"] in qp.old_epochs and j["epoch"] != qp.common["epoch"]:
            qp.stale += 1
            self.txb_cpl_drops += j["cpl_valid"]
            entry[1] = True
            return
        if retired:
            qp.retired_drops += 1
            entry[1] = True
            return
        self.jobs.append((self.cycle, j))
        # The builder posts a UC or UD send's completion once the packet is out
        if j["cpl_valid"]:
            self.txb_cpls.append((self.cycle + self.rng.randrange(*self.cpl_lat), j["cpl"]))
        if qp.ignore_jobs:
            return
        if not qp.exp_pkts:
            self.fail(f"QP {qp.qpn}: unexpected job psn {j['psn']:#x} opcode {j['opcode']:#x}")
            return
        e = qp.exp_pkts.popleft()
        tag = f"QP {qp.qpn} psn {e['psn']:#x}"
        self.check(retx == e.get("retx", False),
                   f"{tag}: on the {'retransmission' if retx else 'request'} queue")
        qp.retx_seen += int(retx)
        self.check(j["opcode"] == e["opcode"],
                   f"{tag}: opcode {j['opcode']:#x} != {e['opcode']:#x}")
        self.check(j["psn"] == e["psn"], f"{tag}: psn {j['psn']:#x}")
        self.check(j["ack_req"] == e["ack_req"], f"{tag}: ack_req {j['ack_req']}")
        self.check(j["pay_len"] == e["pay_len"], f"{tag}: pay_len {j['pay_len']} != {e['pay_len']}")
        self.check(j["se"] == e["se"], f"{tag}: se")
        self.check(j["epoch"] == qp.common["epoch"], f"{tag}: epoch")
        self.check(j["pkey_index"] == e["pkey_index"], f"{tag}: pkey_index")
        self.check(j["dest_qp"] == e["dest_qp"], f"{tag}: dest_qp {j['dest_qp']:#x}")
        ah = self.ahs[e["ahn"]]
        for key, value in ah.items():
            self.check(j[key] == value, f"{tag}: path {key}")
        reth = (j["reth"]["va"], j["reth"]["rkey"], j["reth"]["dma_len"])
        self.check(reth == (e["reth"] or (0, 0, 0)), f"{tag}: RETH {reth}")
        self.check(j["imm_ieth"] == e["imm"], f"{tag}: ImmDt/IETH")
        if qp.svc == UD:
            self.check(j["deth"]["src_qp"] == qp.qpn, f"{tag}: DETH src_qp")
            w = next(x for x in qp.posted if x["uid"] == e["uid"])
            self.check(j["deth"]["qkey"] == w["ud_qkey"], f"{tag}: DETH qkey")
        else:
            self.check(j["deth"]["qkey"] == 0 and j["deth"]["src_qp"] == 0, f"{tag}: DETH")
        a = j["atomic_eth"]
        got_atomic = (a["va"], a["rkey"], a["swap_add"], a["compare"])
        self.check(got_atomic == (e["atomic"] or (0, 0, 0, 0)), f"{tag}: AtomicETH")
        w = next(x for x in qp.posted if x["uid"] == e["uid"])
        if e["pay_len"] == 0:
            self.check(j["pay_src"] == 0, f"{tag}: payload source for an empty packet")
        elif w["inline_data"] and e.get("reread"):
            # The inline payload is read again from the WQE's ring slot
            req = self.pay_log.get(j["pay_ticket"])
            slot = w["idx"] % (1 << qp.log_size)
            addr = ((qp.sq_base + slot) << 7) + 64
            self.check(j["pay_src"] == 1 and j["pay_offset"] == 0, f"{tag}: inline payload")
            self.check(req is not None and req["retx"] == 1 and req["seg0_addr"] == addr and
                       req["seg0_len"] == e["pay_len"] and req["seg1_len"] == 0,
                       f"{tag}: inline payload read again {req}")
        elif w["inline_data"]:
            self.check(j["pay_src"] == 1 and j["pay_offset"] == 0, f"{tag}: inline payload")
            self.check(self.inline_uid.get(j["pay_ticket"]) == e["uid"],
                       f"{tag}: inline ticket {j['pay_ticket']} is not this WQE's slot")
        else:
            req = self.pay_log.get(j["pay_ticket"])
            va = w["laddr"] + e["offset"]
            s0a, s0l, s1a, s1l = translate(va, e["pay_len"])
            self.check(req is not None and req["retx"] == int(e.get("retx", False)),
                       f"{tag}: payload request {req}")
            if req is not None:
                got = (req["seg0_addr"], req["seg0_len"], req["seg1_addr"], req["seg1_len"])
                self.check(got == (s0a, s0l, s1a, s1l) if s1l else got[:2] == (s0a, s0l) and
                           got[3] == 0, f"{tag}: segments {got}")
            self.check(j["pay_offset"] == s0a & 63, f"{tag}: payload offset")
        qp.seen.append((j["psn"], j["ack_req"], e))
        qp.cur_high = j["psn"]
        if e["last"]:
            w["sent"] = True
        if qp.svc == RC and j["ack_req"] and self.auto_ack and not qp.no_ack:
            self.schedule_ack(qp, j["psn"])

    # ------------------------------------------------------ requester completion
    def ack_policy(self):
        """Acknowledge each QP up to its newest observed AckReq packet, a few cycles late."""
        if self.pending_acks and self.pending_acks[0][0] <= self.cycle and \
                self.retire_busy is None and not self.retire_q:
            _, qp, psn, epoch = self.pending_acks.popleft()
            if epoch == qp.common["epoch"] and not qp.no_ack:
                self.send_ack(qp, psn)

    def send_ack(self, qp, psn):
        word = RETIRE.pack(act_idx=qp.req["act_idx"], qpn=qp.qpn, psn=psn, kind=ACK_KIND, code=0)
        expect = []
        i = qp.retire_ptr
        while i < len(qp.posted):
            w = qp.posted[i]
            if w.get("li"):
                i += 1
                continue
            if w.get("error") is not None or w["opcode"] in (READ, CMP_SWAP, FETCH_ADD):
                break
            if not w.get("sent") or not psn_le(w["last_psn"], psn):
                break
            expect.append(w)
            i += 1
        qp.retire_ptr = i
        qp.acked = psn
        self.retire_q.append(dict(word=word, qp=qp, psn=psn, expect=expect, got=[]))

    def record(self, rec):
        cur = self.retire_busy
        if cur is None or not cur.get("sent"):
            self.fail(f"record without a retire request {rec}")
            return
        cur["got"].append(rec)
        if not rec["last"]:
            return
        if cur.get("raw"):
            self.raw_walks.append(cur["got"])
            self.retire_busy = None
            return
        qp = cur["qp"]
        exp = cur["expect"]
        got = cur["got"]
        tag = f"QP {qp.qpn} ack {cur['psn']:#x}"
        # A walk that peeks at a READ or atomic after retiring ends with an empty record
        if exp and len(got) == len(exp) + 1 and got[-1]["empty"] and \
                RETIRE.unpack(cur["word"])["peek"]:
            got = got[:-1]
        if not exp:
            self.check(len(got) == 1 and got[0]["empty"] == 1, f"{tag}: expected one empty record")
        else:
            self.check(len(got) == len(exp), f"{tag}: {len(got)} records, expected {len(exp)}")
            for r, w in zip(got, exp):
                self.check(r["empty"] == 0 and r["qpn"] == qp.qpn, f"{tag}: record {r}")
                self.check(r["sq_idx"] == w["idx"], f"{tag}: sq_idx {r['sq_idx']} != {w['idx']}")
                self.check(r["opcode"] == w["opcode"] and r["signaled"] == w["signaled"] and
                           r["byte_len"] == w["length"], f"{tag}: record fields {r}")
        # Requester completion moves the consumer index in the context
        if exp:
            qp.req["sq_ci"] = (exp[-1]["idx"] + 1) & 0xFFFF
        if cur.get("kind", ACK_KIND) == ACK_KIND:
            qp.req["una_psn"] = (cur["psn"] + 1) & PSN_MASK
        elif RETIRE.unpack(cur["word"])["rewind"]:
            # Requester completion takes the PSN the walker rewound to
            qp.req["una_psn"] = STOP.unpack(int(self.dut.sch_rqc_stop_o.value))["rewind_psn"]
        elif cur.get("kind") != TIMEOUT_KIND:
            qp.req["una_psn"] = cur["psn"]
        self.rec_log.append((qp.qpn, cur["psn"], len(exp)))
        self.retire_busy = None

    def completion(self, c):
        self.cpls.append(c)
        self.cpl_at.append((self.cycle, c))
        qp = self.qps.get(c["qpn"])
        if qp is None or not qp.exp_cpls:
            self.fail(f"unexpected completion {c}")
            return
        idx, op, sig, length, status = qp.exp_cpls.popleft()
        qp.req["sq_ci"] = (c["sq_idx"] + 1) & 0xFFFF
        got = (c["sq_idx"], c["opcode"], c["signaled"], c["byte_len"], c["status"])
        self.check(got == (idx, op, sig, length, status),
                   f"QP {qp.qpn}: completion {got} != {(idx, op, sig, length, status)}")

    # Called when a job has been seen, to schedule the acknowledgement
    def schedule_ack(self, qp, psn):
        self.pending_acks.append((self.cycle + self.ack_delay, qp, psn, qp.common["epoch"]))

    # ------------------------------------------------------------- sent notes
    def sent_note(self, valid, note):
        """Each request packet job of an RC QP taken by the builder gives one note that cycle."""
        want = [(j, retx) for j, retx in self.taken
                if j["qpn"] in self.qps and self.qps[j["qpn"]].svc == RC]
        if not want:
            self.check(not valid, f"sent note without an RC job {note}")
            return
        j, retx = want[0]
        qp = self.qps[j["qpn"]]
        self.notes_seen += int(bool(valid))
        self.check(valid and note["qpn"] == qp.qpn and note["act_idx"] == qp.req["act_idx"] and
                   note["timeout"] == qp.req["timeout"] and note["retx"] == int(retx),
                   f"QP {qp.qpn}: sent note {note if valid else None} for psn {j['psn']:#x}")

    # ----------------------------------------------------------------- rewinds
    def retire_req(self, qp, psn, kind, rewind=0, park=0, wake_tick=0, code=NAK_PSN_SEQ,
                   peek=0, answer=0, resume_psn=None):
        """Queue a retire request and the records the scheduler owes for it. A READ or atomic
        stops the walk unless the request answers it."""
        word = RETIRE.pack(act_idx=qp.req["act_idx"], qpn=qp.qpn, psn=psn, kind=kind, code=code,
                           rewind=rewind, epoch=qp.common["epoch"], park=park,
                           wake_tick=wake_tick & ((1 << 33) - 1), peek=peek, answer=answer,
                           resume_psn=psn if resume_psn is None else resume_psn)
        expect = []
        i = qp.retire_ptr
        while kind != TIMEOUT_KIND and i < len(qp.posted):
            w = qp.posted[i]
            if w.get("li"):
                i += 1
                continue
            if w.get("error") is not None or \
                    (w["opcode"] in (READ, CMP_SWAP, FETCH_ADD) and not answer):
                break
            done = psn_le(w["last_psn"], psn) if kind == ACK_KIND else \
                psn_before(w["last_psn"], psn)
            # A rewind also retires WQEs sent before an earlier rewind and not sent again yet
            once = rewind and w.get("was_sent") and psn_before(w["first_psn"], psn)
            if not (w.get("sent") or once) or not done:
                break
            expect.append(w)
            i += 1
        qp.retire_ptr = i
        self.retire_q.append(dict(word=word, qp=qp, psn=psn, kind=kind, expect=expect, got=[]))

    def retire_raw(self, qp, psn, code, ahead=1, exhausted=0):
        """Queue an error NAK's retire request whose records the test checks itself."""
        word = RETIRE.pack(act_idx=qp.req["act_idx"], qpn=qp.qpn, psn=psn, kind=NAK_KIND,
                           code=code, epoch=qp.common["epoch"], ahead=ahead, exhausted=exhausted,
                           resume_psn=psn)
        self.retire_q.append(dict(word=word, qp=qp, psn=psn, kind=NAK_KIND, raw=True, got=[]))

    def new_epoch(self, qp):
        """Requester completion writes a new epoch and tells the scheduler."""
        qp.old_epochs.add(qp.common["epoch"])
        qp.cur_high = None
        qp.common["epoch"] = (qp.common["epoch"] + 1) & 0xFF
        self.rqc_notes.append(EPOCH.pack(qpn=qp.qpn, epoch=qp.common["epoch"]))

    def rewind_model(self, qp, psn, boundary, retx=True):
        """Reference packets after a rewind to psn: every unretired WQE from the one holding psn,
        cut again from its first PSN; packets before boundary are retransmissions."""
        pkts = []
        for w in qp.posted[qp.retire_ptr:]:
            if w.get("error") is not None:
                break
            seg, _ = segment(qp, w, w["first_psn"])
            kept = [p for p in seg if psn_le(psn, p["psn"])]
            if w["opcode"] == READ and not kept and psn_le(psn, w["last_psn"]):
                # A READ resumed part way asks for the rest of its data
                skip = ((psn - w["first_psn"]) & PSN_MASK) * mtu_bytes(qp.mtu)
                kept = [dict(seg[0], psn=psn, reth=(w["raddr"] + skip, w["rkey"],
                                                      w["length"] - skip))]
            if kept:
                w["was_sent"] = w.get("was_sent") or w.get("sent")
                w["sent"] = False
            for p in kept:
                p["retx"] = retx and psn_before(p["psn"], boundary)
                p["reread"] = retx and bool(w["inline_data"]) and p["pay_len"] > 0 and \
                    psn_before(w["first_psn"], boundary)
            pkts.extend(kept)
        qp.exp_pkts = deque(pkts)
