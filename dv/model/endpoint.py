"""Transaction-level model of one cps_engine endpoint, written from the interface specification.

Software drives it through the same register writes and host-memory layouts as the engine. Packets
come in through rx() and leave through the tx callback. Timers run on the simulation clock that the
environment supplies, and can be switched off when the model only shadows an engine.
"""

from dataclasses import dataclass, field

from . import packet as pk
from .events import CAUSE_CQ_OVERFLOW, EV_CQ_ERROR, REG_SRQ_ARM, STATUS_CAUSE, EventUnit
from .invalidation import Invalidation
from .hosterr import CAUSE_HOST_BUS, HostErrors
from .qpstate import QpStates
from .pkgdefs import PKG_DEFS as P
from .read_atomic import RD_REQUEST_OPS, RD_WQE_OPS, READ_RESPONSE_OPS, ReadAtomic

S_QPC = P.struct("qpc_t")
S_COMMON = P.struct("qpc_common_t")
S_MODIFY = P.struct("modify_qp_param_t")
S_CQC = P.struct("cqc_t")
S_SRQC = P.struct("srqc_t")
S_AH = P.struct("ah_t")
S_SWQE = P.struct("send_wqe_t")
S_RWQE = P.struct("recv_wqe_t")
S_CQE = P.struct("cqe_t")
S_KEY = P.struct("key_entry_t")

RESET, INIT, RTR, RTS, SQD, SQE, ERR = range(7)
SVC_RC, SVC_UC, SVC_UD = 0, 1, 2
SVC_PREFIX = {SVC_RC: pk.RC, SVC_UC: pk.UC, SVC_UD: pk.UD}

W_SEND, W_SEND_IMM, W_SEND_INV, W_WRITE, W_WRITE_IMM = 0, 1, 2, 3, 4
W_LOCAL_INV = 8

CQE_SEND, CQE_WRITE, CQE_RECV, CQE_RECV_WRITE_IMM = 0, 1, 0x80, 0x81
CQE_LOCAL_INV = 5
# send opcode to CQE opcode
CQE_OPCODE = {W_SEND: CQE_SEND, W_SEND_IMM: CQE_SEND, W_SEND_INV: CQE_SEND, W_WRITE: CQE_WRITE,
              W_WRITE_IMM: CQE_WRITE, 5: 2, 6: 3, 7: 4, W_LOCAL_INV: CQE_LOCAL_INV}
ST_SUCCESS = 0
ST_LOC_LEN = 1
ST_LOC_QP_OP = 2
ST_LOC_PROT = 4
ST_FLUSH = 5
ST_REM_INV_REQ = 9
ST_REM_ACCESS = 10
ST_REM_OP = 11
ST_RETRY_EXC = 12
ST_RNR_RETRY_EXC = 13

CNT = P.enums["counter_e"]
RIGHT_LOCAL_WRITE, RIGHT_REMOTE_WRITE, RIGHT_REMOTE_READ = 1, 2, 4

# IBA RNR NAK timer codes in microseconds
RNR_US = [655360, 10, 20, 30, 40, 60, 80, 120, 160, 240, 320, 480, 640, 960, 1280, 1920, 2560,
          3840, 5120, 7680, 10240, 15360, 20480, 30720, 40960, 61440, 81920, 122880, 163840,
          245760, 327680, 491520]

TIMER_TICK_RESET = 1365
RECOVERY_LEAD_RESET = 400
CLOCK_NS = 3.0
MAX_TIMEOUT_CODE = 31

# Run-time fields that CREATE_QP clears, whatever the parameter block holds. The consumer
# indices and send_idx are set from the producer indices below instead.
ENGINE_FIELDS = {
    "common": ("in_defer_ring", "resp_res_used", "resp_res_tail", "flush_cause", "flush_owed", "flush_claim",
               "flush_failed"),
    "req": ("send_offset", "active", "act_idx", "rnr_wait", "timer_armed", "expiry_tick", "implicit_nak",
            "timer_park", "park_started"),
    "resp": ("msn", "place_va", "place_key", "place_remain", "recv_bytes", "place_kind", "rnr_suppress",
             "nak_suppress"),
}
LEGAL = {(RESET, INIT), (INIT, INIT), (INIT, RTR), (RTR, RTS), (RTS, RTS), (RTS, SQD),
         (SQD, RTS), (SQD, SQD), (SQE, RTS)}


def mtu_bytes(code):
    return 1 << (code + 7)


def timeout_ns(code):
    """The IBA local ACK timeout, 4.096 us x 2^code; code 0 is no timeout."""
    return 4096.0 * (1 << code) if code else None


def rnr_ticks(code):
    """RNR NAK delay in ticks of 4.096 us, rounded up."""
    return -(-RNR_US[code] * 1000 // 4096)


@dataclass
class SentWqe:
    idx: int
    wqe: dict
    first_psn: int
    last_psn: int = None
    length: int = 0
    signaled: bool = False
    done: bool = False
    # a READ response or atomic result write of this WQE failed at the host
    write_failed: bool = False
    # a UC or UD packet before the last one failed its payload read
    read_failed: bool = False


@dataclass
class Qp:
    qpn: int
    c: dict
    r: dict
    s: dict
    state: int = RESET
    epoch: int = 0
    send_idx: int = 0
    cursor: object = None
    outstanding: list = field(default_factory=list)
    sent_end: int = 0
    nak_suppress: bool = False
    rnr_suppress: bool = False
    rnr_wait: bool = False
    nak_rewinds: list = field(default_factory=list)
    una_history: list = field(default_factory=list)
    engine_next: int = None
    retx_end: int = None
    retx_from: int = None
    retx_started: bool = False
    repeat_naks: list = field(default_factory=list)
    engine_last_request_ns: float = None
    # the earliest time the engine can have restarted the timer for its last request, and when
    # this model last rewound the QP
    timer_floor_ns: float = None
    rewound_ns: float = None
    acks_made: dict = field(default_factory=dict)
    acks_seen: dict = field(default_factory=dict)
    rnr_since: float = 0.0
    rnr_ticks: int = 0
    rnr_timer: object = None
    retry_left: int = 0
    rnr_left: int = 0
    timer: object = None
    rx_msg: dict = None
    msn_after: dict = field(default_factory=dict)
    held_recv: tuple = None
    drain_reported: bool = False
    local_error: tuple = None


class Endpoint(QpStates, HostErrors, EventUnit, Invalidation, ReadAtomic):
    ERR_STATE = ERR
    SQE_STATE = SQE
    RESET_STATE = RESET
    KEY_STRUCT = S_KEY

    def __init__(self, name, mem, sim=None, tx=None, max_qps=65536, timers=True, window=256):
        self.name = name
        self.mem = mem
        self.sim = sim
        self.tx_cb = tx
        self.max_qps = max_qps
        self.timers = timers and sim is not None
        self.window = window
        self.log = []
        self.reset()

    # ------------------------------------------------------------------ state
    def reset(self):
        self.regs = {P.RegTimerTick: TIMER_TICK_RESET, P.RegRecoveryLead: RECOVERY_LEAD_RESET}
        self.lid = 0
        self.lmc = 0
        self.enable = False
        self.qp_limit = self.max_qps
        self.bases = [0] * 10
        self.gids = [[0] * 4 for _ in range(P.GidEntries)]
        self.pkeys = [0] * P.PkeyEntries
        self.counters = [0] * P.NumCounters
        self.qps = {}
        self.cqs = {}
        self.srqs = {}
        self.cmd = dict(opcode=0, obj=0, param=0, status=0)
        self.cqes = []  # (cqn, cqe dict) in the order written
        self.sent = []  # every packet sent
        self.sent_index = {}
        self.replay = {}  # QPN -> {PSN: (original value, MSN)} of every atomic executed
        self.executed_atomics = []
        self.reset_events()
        self.reset_host_errors()

    def mtu_of(self, qp):
        return mtu_bytes(qp.c["mtu"])

    def count(self, name, n=1):
        self.counters[CNT[name]] = min(self.counters[CNT[name]] + n, 0xFFFFFFFF)

    @property
    def qpc_base(self):
        return self.bases[0]

    @property
    def cqc_base(self):
        return self.bases[1]

    @property
    def srqc_base(self):
        return self.bases[2]

    @property
    def ah_base(self):
        return self.bases[3]

    @property
    def key_base(self):
        return self.bases[4]

    def gid(self, index):
        value = 0
        for word in self.gids[index]:
            value = (value << 32) | word
        return value

    # -------------------------------------------------------------- registers
    def reg_write(self, addr, value):
        value &= 0xFFFFFFFF
        if addr == P.RegCtrl:
            self.enable = bool(value & 1)
            self.regs[addr] = value & 1
        elif addr == P.RegPortLid:
            self.lid = value & 0xFFFF
            self.lmc = (value >> 16) & 7
            self.regs[addr] = value & 0x7FFFF
        elif addr == P.RegQpLimit:
            self.qp_limit = min(value, self.max_qps)
            self.regs[addr] = self.qp_limit
        elif addr in (P.RegTimerTick, P.RegRecoveryLead):
            self.regs[addr] = value & 0xFFFF
        elif addr == P.RegDeferReadLogSize:
            self.regs[addr] = min(value, P.DeferReadLogMax)
        elif P.RegQpcBaseLo <= addr <= P.RegDeferReadBaseHi:
            slot, high = divmod((addr - P.RegQpcBaseLo) // 4, 2)
            if high:
                self.bases[slot] = (self.bases[slot] & 0xFFFFFFFF) | (value << 32)
            else:
                self.bases[slot] = (self.bases[slot] & ~0xFFFFFFFF) | value
            self.regs[addr] = value
        elif P.RegGidBase <= addr < P.RegGidBase + 16 * P.GidEntries:
            index, word = divmod((addr - P.RegGidBase) // 4, 4)
            self.gids[index][word] = value
        elif self.event_reg_write(addr, value):
            pass
        elif P.RegPkeyBase <= addr < P.RegPkeyBase + 4 * P.PkeyEntries:
            self.pkeys[(addr - P.RegPkeyBase) // 4] = value & 0xFFFF
        elif addr == P.RegSqDoorbell:
            self.sq_doorbell(value & 0xFFFF, value >> 16)
        elif addr == P.RegRqDoorbell:
            qpn = value & 0xFFFF
            qp = self.qps.get(qpn)
            if qpn < self.qp_limit and qp is not None and qp.state != RESET:
                qp.c["rq_pi"] = value >> 16
                self.rq_posted_in_error(qp)
            else:
                self.count("CntDoorbellDrops")
        elif addr == P.RegSrqDoorbell:
            srq = self.srqs.get(value & 0xFFFF)
            if srq is not None and srq["valid"]:
                srq["pi"] = value >> 16
            else:
                self.count("CntDoorbellDrops")
        elif addr == P.RegCqDoorbell:
            cq = self.cqs.get(value & 0xFFFF)
            if cq is not None:
                cq["ci"] = value >> 16
            else:
                self.count("CntDoorbellDrops")
        elif addr == REG_SRQ_ARM:
            srq = self.srqs.get(value & 0xFFFF)
            if srq is not None and srq["valid"]:
                srq["limit"] = value >> 16
        elif addr == P.RegCqArm:
            cq = self.cqs.get(value & 0xFFFF)
            if cq is not None:
                self.cq_arm(cq, (value >> 16) & 3)
        elif addr == P.RegCmdObject:
            self.cmd["obj"] = value
        elif addr == P.RegCmdParamLo:
            self.cmd["param"] = (self.cmd["param"] & ~0xFFFFFFFF) | value
        elif addr == P.RegCmdParamHi:
            self.cmd["param"] = (self.cmd["param"] & 0xFFFFFFFF) | (value << 32)
        elif addr == P.RegCmdOpcode:
            self.cmd["status"] = self.command(value & 0xFF, self.cmd["obj"], self.cmd["param"])
        elif P.RegCounterBase <= addr < P.RegCounterBase + 4 * P.NumCounters:
            self.counters[(addr - P.RegCounterBase) // 4] = 0

    def reg_read(self, addr):
        if addr == P.RegId:
            return P.EngineId
        if addr == P.RegStatus:
            return 0
        if addr == P.RegCmdStatus:
            return self.cmd["status"]
        if P.RegCounterBase <= addr < P.RegCounterBase + 4 * P.NumCounters:
            return self.counters[(addr - P.RegCounterBase) // 4]
        if P.RegPkeyBase <= addr < P.RegPkeyBase + 4 * P.PkeyEntries:
            return self.pkeys[(addr - P.RegPkeyBase) // 4]
        if P.RegGidBase <= addr < P.RegGidBase + 16 * P.GidEntries:
            index, word = divmod((addr - P.RegGidBase) // 4, 4)
            return self.gids[index][word]
        if addr == P.RegQpLimit:
            return self.qp_limit
        ctrl = self.event_reg_read(addr)
        if ctrl is not None:
            return ctrl
        return self.regs.get(addr, 0)

    # --------------------------------------------------------------- commands
    def command(self, opcode, obj, param):
        ok = P.CmdStOk
        if opcode == P.CmdCreateQp:
            if obj >= self.qp_limit:
                return P.CmdStBadObject
            # The block has the MODIFY_QP layout: a 32 B mask, then the three banks.
            fields = S_MODIFY.unpack(S_MODIFY.from_bytes(self.mem.read(param, 128)))
            if not 1 <= fields["common"]["mtu"] <= 5:
                return P.CmdStBadParam
            for bank, names in ENGINE_FIELDS.items():
                fields[bank].update(dict.fromkeys(names, 0))
            qp = Qp(obj, fields["common"], fields["req"], fields["resp"])
            qp.c["state"] = RESET
            qp.c["epoch"] = 0
            qp.send_idx = qp.r["sq_pi"]
            qp.r["sq_ci"] = qp.r["sq_pi"]
            qp.c["rq_ci"] = qp.c["rq_pi"]
            self.qps[obj] = qp
        elif opcode == P.CmdModifyQp:
            qp = self.qps.get(obj)
            if qp is None:
                return P.CmdStBadObject
            raw = S_MODIFY.from_bytes(self.mem.read(param, 128))
            mask = S_MODIFY.get(raw, "mask")
            new_common = S_COMMON.pack(**qp.c)
            upd = S_MODIFY.get(raw, "common")
            new_common = (new_common & ~mask) | (upd & mask)
            fields = S_COMMON.unpack(new_common)
            new_state = fields["state"]
            if mask & 7 and new_state not in (ERR, RESET) and (qp.state, new_state) not in LEGAL:
                return P.CmdStBadState
            for name in fields:
                if name not in ("epoch", "rq_ci", "rq_pi", "in_defer_ring", "resp_res_used"):
                    qp.c[name] = fields[name]
            self.set_state(qp, new_state)
        elif opcode == P.CmdDestroyQp:
            qp = self.qps.get(obj)
            if qp is None:
                return P.CmdStBadObject
            self.set_state(qp, RESET)
        elif opcode == P.CmdCreateCq:
            self.cqs[obj] = S_CQC.unpack(S_CQC.from_bytes(self.mem.read(param, 32)))
        elif opcode == P.CmdDestroyCq:
            self.cqs.pop(obj, None)
        elif opcode == P.CmdCreateSrq:
            self.srqs[obj] = S_SRQC.unpack(S_SRQC.from_bytes(self.mem.read(param, 32)))
        elif opcode == P.CmdDestroySrq:
            self.srqs.pop(obj, None)
        elif opcode in (P.CmdCreateAh, P.CmdDestroyAh, P.CmdNop):
            pass
        elif opcode == P.CmdDeregMr:
            ok = self.dereg_key(obj)
        elif opcode == P.CmdRequeueQp:
            # The model keeps no deferred ring, so no entry of it is ever lost
            if obj >= self.qp_limit:
                return P.CmdStBadObject
        else:
            ok = P.CmdStBadOpcode
        return ok

    # ------------------------------------------------------------ memory keys
    def key_entry(self, key):
        addr = self.key_base + (key >> 8) * 64
        word = S_KEY.from_bytes(self.mem.read(addr, 64))
        entry = S_KEY.unpack(word)
        entry["rights"] = S_KEY.get(word, "rights")
        return entry, addr

    def check_key(self, key, va, length, pd, need):
        entry, _ = self.key_entry(key)
        if entry["state"] != 1 or entry["key_byte"] != key & 0xFF or entry["pd"] != pd:
            return None
        if need & ~entry["rights"] & 0xF:
            return None
        if length and (va < entry["base_va"] or va + length > entry["base_va"] + entry["length"]):
            return None
        return entry

    def translate(self, entry, va, length):
        """Physical (address, length) pieces of a virtual range."""
        shift = 21 if entry["page_2m"] else 12
        page_base = entry["base_va"] >> shift << shift
        pieces = []
        while length > 0:
            page = (va - page_base) >> shift
            off = (va - page_base) & ((1 << shift) - 1)
            n = min(length, (1 << shift) - off)
            pa = int.from_bytes(self.mem.read(entry["pt_addr"] + 8 * page, 8), "little")
            pieces.append((pa + off, n))
            va += n
            length -= n
        return pieces

    def vread(self, entry, va, length):
        return b"".join(self.mem.read(a, n) for a, n in self.translate(entry, va, length))

    def vwrite(self, entry, va, data):
        pos = 0
        for a, n in self.translate(entry, va, len(data)):
            self.mem.write(a, data[pos:pos + n])
            pos += n

    def invalidate_key(self, key):
        entry, addr = self.key_entry(key)
        if entry["key_byte"] != key & 0xFF or entry["state"] != 1:
            return False
        entry["state"] = 2
        entry["generation"] = (entry["generation"] + 1) & 0xFF
        self.mem.write(addr, S_KEY.to_bytes(S_KEY.pack(**entry)))
        return True

    # -------------------------------------------------------------- requester
    def _read_wqe(self, qp, idx):
        slot = idx & ((1 << qp.r["sq_log_size"]) - 1)
        raw = self.mem.read((qp.r["sq_base"] << 7) + 128 * slot, 128)
        wqe = S_SWQE.unpack(S_SWQE.from_bytes(raw[:64]))
        wqe["inline_bytes"] = raw[64:128]
        return wqe

    def _ah(self, ahn):
        return S_AH.unpack(S_AH.from_bytes(self.mem.read(self.ah_base + 32 * ahn, 32)))

    def _path(self, ah, qp):
        mask = (1 << self.lmc) - 1
        fields = dict(dlid=ah["dlid"], sl=ah["sl"], slid=(self.lid & ~mask) | (ah["src_path_bits"] & mask),
                      pkey=self.pkeys[qp.c["pkey_index"]])
        if ah["grh"]:
            fields["grh"] = dict(ipver=6, tclass=ah["tclass"], flow_label=ah["flow_label"], next_hdr=0x1B,
                                 hop_limit=ah["hop_limit"], sgid=self.gid(ah["sgid_index"]), dgid=ah["dgid"])
        return fields

    def sq_doorbell(self, qpn, pi):
        qp = self.qps.get(qpn)
        if qpn >= self.qp_limit or qp is None or qp.state == RESET:
            self.count("CntDoorbellDrops")
            return
        qp.r["sq_pi"] = pi
        if not self.sq_posted_in_error(qp):
            self._pump(qp)

    def _window_full(self, qp):
        if qp.c["svc"] != SVC_RC or self.window is None:
            return False
        return pk.psn_diff(qp.r["next_psn"], qp.r["una_psn"]) >= self.window

    def _store_full(self, qp):
        return qp.c["svc"] == SVC_RC and self.window is not None and len(qp.outstanding) >= P.SentWqeLimit

    def _pump(self, qp):
        # SQD finishes the WQEs already started, rewinds included, and starts no new one
        while qp.state in (RTS, SQD) and not qp.rnr_wait:
            if qp.cursor is None:
                if qp.r["next_psn"] != qp.sent_end:
                    self._resume(qp)
                    continue
                if (qp.state == SQD or qp.send_idx == qp.r["sq_pi"] or self._store_full(qp)
                        or self.rd_gate(qp) or qp.local_error is not None):
                    break
                if not self._start_wqe(qp):
                    break
                continue
            if self._window_full(qp):
                break
            self._emit_next(qp)
        self.check_drained(qp)

    def _payload(self, qp, wqe):
        """(status, bytes) of a WQE's message, read from host memory as the engine reads it."""
        length = wqe["length"]
        if wqe["inline_data"] and length <= P.MaxInlineBytes:
            return ST_SUCCESS, wqe["inline_bytes"][:length]
        if not length:
            return ST_SUCCESS, b""
        entry = self.check_key(wqe["lkey"], wqe["laddr"], length, qp.c["pd"], 0)
        if entry is None:
            return ST_LOC_PROT, b""
        return ST_SUCCESS, self.vread(entry, wqe["laddr"], length)

    def _packets(self, qp, length):
        mtu = mtu_bytes(qp.c["mtu"])
        return max(1, (length + mtu - 1) // mtu)

    def _start_wqe(self, qp):
        idx = qp.send_idx
        wqe = self._read_wqe(qp, idx)
        svc = qp.c["svc"]
        op = wqe["opcode"]
        length = wqe["length"]
        allowed = {SVC_RC: {0, 1, 2, 3, 4, W_LOCAL_INV, *RD_WQE_OPS}, SVC_UC: {0, 1, 3, 4, W_LOCAL_INV},
                   SVC_UD: {0, 1}}[svc]
        if op == W_LOCAL_INV and op in allowed:
            return self.local_invalidate(qp, idx, wqe)
        first = qp.r["next_psn"]
        w = SentWqe(idx, wqe, first, pk.psn_add(first, self._packets(qp, length) - 1), length=length,
                    signaled=bool(wqe["signaled"] or qp.c["sig_all"]))
        status = ST_SUCCESS
        data = b""
        if op not in allowed:
            status = ST_LOC_QP_OP
        elif svc == SVC_UD and length > mtu_bytes(qp.c["mtu"]):
            status = ST_LOC_LEN
        elif op in RD_WQE_OPS:
            w.span = self.rd_span(qp, wqe)
        else:
            status, data = self._payload(qp, wqe)
        qp.send_idx = (idx + 1) & 0xFFFF
        if status != ST_SUCCESS and svc == SVC_RC and qp.outstanding:
            # the earlier WQEs complete as their ACKs come, and this one after them
            qp.local_error = (w, status)
            return False
        if status != ST_SUCCESS:
            w.done = True
            self._send_cqe(qp, w, status, force=True)
            if svc == SVC_RC or op in RD_WQE_OPS:
                self.qp_fatal(qp, STATUS_CAUSE[status])
            else:
                self.set_state(qp, SQE)
            return False
        qp.outstanding.append(w)
        qp.cursor = dict(w=w, data=data, offset=0, index=0)
        return True

    def _resume(self, qp):
        """Segmentation after a rewind: the WQE holding next_psn, at (PSN - first PSN) x MTU."""
        psn = qp.r["next_psn"]
        w = next((w for w in qp.outstanding if pk.psn_diff(w.last_psn, psn) >= 0), None)
        if w is None:
            qp.r["next_psn"] = qp.sent_end
            return
        w.wqe = self._read_wqe(qp, w.idx)
        data = b"" if self.is_rd(w) else self._payload(qp, w.wqe)[1]
        index = pk.psn_diff(psn, w.first_psn)
        qp.cursor = dict(w=w, data=data, offset=index * mtu_bytes(qp.c["mtu"]), index=index)

    def _emit_next(self, qp):
        cur = qp.cursor
        w = cur["w"]
        wqe = w.wqe
        if wqe["opcode"] in RD_WQE_OPS:
            self.rd_emit(qp)
            return
        svc = qp.c["svc"]
        mtu = mtu_bytes(qp.c["mtu"])
        op = wqe["opcode"]
        total = w.length
        chunk = cur["data"][cur["offset"]:cur["offset"] + mtu]
        first = cur["offset"] == 0
        last = cur["offset"] + mtu >= total
        is_send = op in (W_SEND, W_SEND_IMM, W_SEND_INV)
        if first and last:
            code = {W_SEND: pk.SEND_ONLY, W_SEND_IMM: pk.SEND_ONLY_IMM, W_SEND_INV: pk.SEND_ONLY_INV,
                    W_WRITE: pk.WRITE_ONLY, W_WRITE_IMM: pk.WRITE_ONLY_IMM}[op]
        elif first:
            code = pk.SEND_FIRST if is_send else pk.WRITE_FIRST
        elif last:
            code = {W_SEND: pk.SEND_LAST, W_SEND_IMM: pk.SEND_LAST_IMM, W_SEND_INV: pk.SEND_LAST_INV,
                    W_WRITE: pk.WRITE_LAST, W_WRITE_IMM: pk.WRITE_LAST_IMM}[op]
        else:
            code = pk.SEND_MIDDLE if is_send else pk.WRITE_MIDDLE
        if svc == SVC_UD:
            ah = self._ah(wqe["ud_ahn"])
            dest = wqe["ud_remote_qpn"]
        else:
            ah = self._ah(qp.c["ahn"])
            dest = qp.c["remote_qpn"]
        psn = qp.r["next_psn"]
        ack_req = int(svc == SVC_RC and (last or cur["index"] % P.AckReqInterval == P.AckReqInterval - 1))
        p = pk.Packet(opcode=SVC_PREFIX[svc] | code, psn=psn, dest_qp=dest, ack_req=ack_req,
                      se=int(last and bool(wqe["solicited"]) and op != W_WRITE), payload=bytes(chunk),
                      **self._path(ah, qp))
        if code in pk.RETH_OPS:
            p.reth = (wqe["raddr"], wqe["rkey"], total)
        if code in pk.IMM_OPS:
            p.imm = wqe["imm_inv"]
        if code in pk.IETH_OPS:
            p.ieth = wqe["imm_inv"]
        if svc == SVC_UD:
            p.deth = (wqe["ud_qkey"], qp.qpn)
        failed = self.spoil_request(qp, wqe, cur["offset"], p)
        cur["offset"] += mtu
        cur["index"] += 1
        retransmission = pk.psn_diff(psn, qp.sent_end) < 0
        qp.r["next_psn"] = pk.psn_add(psn, 1)
        if not retransmission:
            qp.sent_end = qp.r["next_psn"]
        if last:
            qp.cursor = None
        if svc == SVC_RC:
            self._restart_timer(qp)
        self.transmit(p, qp)
        if failed or (last and w.read_failed):
            self.request_payload_failed(qp, w, last)
        elif last and svc != SVC_RC:
            w.done = True
            qp.outstanding.remove(w)
            qp.r["sq_ci"] = qp.send_idx
            self._send_cqe(qp, w, ST_SUCCESS)

    def transmit(self, p, qp=None):
        self.count("CntTxPackets")
        p.made_ns = self._now()
        self.sent.append(p)
        if p.op == pk.ACKNOWLEDGE and qp is not None:
            qp.acks_made[p.psn] = qp.acks_made.get(p.psn, 0) + 1
        if p.op not in pk.RESPONSE_OPS:
            self.sent_index[(p.dest_qp, p.psn, p.deth[1] if p.deth else None)] = p
        if self.tx_cb is not None:
            self.tx_cb(p)

    def _send_cqe(self, qp, w, status, force=False):
        if not (w.signaled or force or status != ST_SUCCESS):
            return
        cqe = dict(opcode=CQE_OPCODE.get(w.wqe["opcode"], CQE_WRITE), status=status, qpn=qp.qpn, wqe_idx=w.idx,
                   byte_len=w.length)
        if status == ST_FLUSH:
            # a flush-error CQE names the WQE only
            cqe.update(opcode=CQE_SEND, byte_len=0)
        self._post_cqe(qp.c["send_cqn"], qp, cqe)

    # requester: responses
    def _on_response(self, qp, p):
        if p.op in READ_RESPONSE_OPS or p.op == pk.ATOMIC_ACK:
            self.rd_response(qp, p)
            return
        if p.op != pk.ACKNOWLEDGE:
            return
        syndrome, _ = p.aeth
        kind = syndrome >> 5
        psn = p.psn
        # An ACK may repeat the last acknowledged PSN; a NAK names an unacknowledged one
        low = -1 if kind == pk.AETH_ACK else 0
        ahead = pk.psn_diff(psn, qp.r["una_psn"])
        # Every ACK and NAK may reach the highest PSN sent, also while a rewind has moved the send
        # point back. A QP parked for an RNR wait has nothing outstanding for the range check, except
        # for an error NAK. The model takes every waiting QP as parked, as the engine does while its
        # wake list has room.
        code = syndrome & 0x1F
        error = kind == pk.AETH_NAK and code != pk.NAK_PSN_SEQ
        sent = 0 if qp.rnr_wait and not error else pk.psn_diff(qp.sent_end, qp.r["una_psn"])
        if (qp.c["svc"] != SVC_RC or qp.state not in (RTS, SQD) or kind not in (pk.AETH_ACK, pk.AETH_RNR, pk.AETH_NAK)
                or not low <= ahead < sent):
            self.count("CntAckDrops")
            return
        if kind == pk.AETH_NAK and syndrome == pk.AETH_NAK << 5 and qp.rnr_wait and psn == qp.r["una_psn"]:
            self.count("CntAckDrops")
            return
        # The same NAK again while its retransmission is under way is not a new loss
        if (kind == pk.AETH_NAK and syndrome == pk.AETH_NAK << 5 and psn == qp.r["una_psn"]
                and self._retransmitting(qp)):
            self.count("CntAckDrops")
            if not self.timers:
                qp.repeat_naks.append((psn, self._now()))
            return
        # a response beyond an unanswered READ or atomic is an implicit NAK for it, but an error NAK
        # inside a READ's own responses stands in for the response the responder could not send
        unanswered = self.rd_beyond(qp, psn, kind)
        if unanswered is not None and not self.rd_cut(unanswered, psn, kind, syndrome):
            self.rd_implicit_nak(qp, unanswered, kind, syndrome)
            return
        if kind == pk.AETH_ACK:
            self._retire(qp, psn)
            self._pump(qp)
            return
        self._retire(qp, pk.psn_add(psn, -1))
        code = syndrome & 0x1F
        if kind == pk.AETH_RNR or code == pk.NAK_PSN_SEQ:
            qp.nak_rewinds.append((psn, self._now()))
        if kind == pk.AETH_RNR:
            self._rnr_nak(qp, psn, code)
        elif code == pk.NAK_PSN_SEQ:
            self._retry(qp, psn)
        else:
            self._fail_head(qp, {pk.NAK_INVALID_REQ: ST_REM_INV_REQ, pk.NAK_REMOTE_ACCESS: ST_REM_ACCESS,
                                 4: ST_REM_INV_REQ}.get(code, ST_REM_OP))

    def _rnr_nak(self, qp, psn, code):
        if qp.r["rnr_retry_init"] != 7:
            if qp.rnr_left == 0:
                self._fail_head(qp, ST_RNR_RETRY_EXC)
                return
            qp.rnr_left -= 1
        self.count("CntRnrWaits")
        self._cancel_timer(qp)
        # the wait keeps the highest PSN sent, so a NAK at una_psn after it is still a repeat
        # until the retransmission has resent that PSN
        self._start_retransmission(qp, psn)
        self._set_send_point(qp, psn)
        self._end_rnr_wait(qp)
        qp.rnr_wait = True
        qp.rnr_since = self.sim.now() if self.sim is not None else 0.0
        qp.rnr_ticks = rnr_ticks(code)
        if self.timers:
            delay = qp.rnr_ticks * self.tick_ns()
            qp.rnr_timer = self.sim.call_later(delay, lambda: self._rnr_expire(qp))

    def _now(self):
        return self.sim.now() if self.sim is not None else 0.0

    def tick_ns(self):
        return max(1, self.regs[P.RegTimerTick]) * CLOCK_NS

    def _retry(self, qp, psn):
        """Spend one transport retry and rewind to psn, or fail the WQE that holds psn."""
        if qp.retry_left == 0:
            self._fail_head(qp, ST_RETRY_EXC)
            return False
        qp.retry_left -= 1
        self.count("CntRewinds")
        self._cancel_timer(qp)
        self._start_retransmission(qp, psn)
        self._set_send_point(qp, psn)
        self._pump(qp)
        return True

    def _start_retransmission(self, qp, psn):
        """A shadow cannot see its engine's send point, so it keeps the end of the retransmission
        until the engine, having gone back, has sent up to it (engine_sent) or an ACK has covered
        it. A second rewind keeps the first one's end."""
        if pk.psn_diff(psn, qp.sent_end) < 0:
            if qp.retx_end is None:
                qp.retx_end = qp.sent_end
            qp.retx_from, qp.retx_started = psn, False

    def retake_repeat_nak(self, qp, psn):
        """A shadowed engine went back to psn after the shadow had dropped a sequence NAK there as
        a repeat. The engine's retransmission had ended when it took the NAK, although its last
        packets had not left yet, so the shadow takes the NAK after all."""
        entry = next((e for e in qp.repeat_naks if e[0] == psn), None)
        if entry is None or psn != qp.r["una_psn"] or self._timer_ran_out(qp):
            return False
        qp.repeat_naks.remove(entry)
        self.count("CntAckDrops", -1)
        self._retry(qp, psn)
        return True

    def _timer_ran_out(self, qp):
        """An engine that took the NAK goes back right behind its last request. After a quiet spell
        of a whole timer period the step back is a timeout, also when the retransmission ran on
        after the NAK, as it does after an RNR wait that kept its end."""
        code = min(qp.r["timeout"], MAX_TIMEOUT_CODE)
        last = qp.engine_last_request_ns
        if not code or last is None:
            return False
        return self._now() - last >= ((1 << code) + 1) * self.tick_ns()

    def _retransmitting(self, qp):
        if self.timers:
            return pk.psn_diff(qp.sent_end, qp.r["next_psn"]) > 0
        return qp.retx_end is not None

    def _set_send_point(self, qp, psn):
        """Go-back-N: segmentation restarts at psn, and packets queued under the old epoch are dropped."""
        qp.r["next_psn"] = psn
        qp.cursor = None
        qp.epoch = (qp.epoch + 1) & 0xFF
        qp.c["epoch"] = qp.epoch
        qp.rewound_ns = self._now()

    def timeout(self, qpn):
        """The transport timer of a QP expired. Tests call it on a shadow model, whose engine keeps
        the time."""
        qp = self.qps[qpn]
        if (qp.c["svc"] != SVC_RC or qp.state not in (RTS, SQD) or qp.rnr_wait
                or qp.r["una_psn"] == qp.sent_end):
            return
        una = qp.r["una_psn"]
        if qp.retry_left:
            self.count("CntTimeouts")
        self._retry(qp, una)

    def park_wake(self, qpn, naked, dropped):
        """A shadowed engine had parked this QP on its transport timer, and a response at or after
        its una_psn, which the shadow took, woke it. The park counted a timeout and a rewind and
        spent a retry. The engine dropped the waking response, whose progress reloaded the count,
        and every response the shadow took after it until the resend, which makes dropped in all.
        A NAK among them has already rewound the shadow, so no second rewind is counted."""
        qp = self.qps[qpn]
        self.count("CntTimeouts")
        self.count("CntAckDrops", dropped)
        if qp.rnr_wait:
            # an RNR NAK that wakes a parked QP starts no RNR wait
            self._end_rnr_wait(qp)
            self.count("CntRnrWaits", -1)
            qp.rnr_left = qp.r["rnr_retry_init"]
        if not naked:
            self.count("CntRewinds")
            if qp.r["una_psn"] != qp.sent_end:
                self._cancel_timer(qp)
                self._set_send_point(qp, qp.r["una_psn"])
                self._pump(qp)
        qp.retry_left = qp.r["retry_init"]

    def engine_sent(self, qp, psn, left_ns):
        """A shadowed engine sent the request at psn of this QP. If it resends una_psn, a wait that
        the engine kept has ended. Returns the time waited since the RNR NAK and the least wait its
        delay allows, or None."""
        # requests of the first pass may still leave after the shadow took the NAK
        if qp.retx_end is not None:
            qp.retx_started |= pk.psn_diff(psn, qp.retx_from) <= 0
            if qp.retx_started and pk.psn_diff(pk.psn_add(psn, 1), qp.retx_end) >= 0:
                qp.retx_end = None
        if not qp.rnr_wait or self.timers or psn != qp.r["una_psn"]:
            return None
        waited = left_ns - qp.rnr_since
        least = (qp.rnr_ticks - 1) * self.tick_ns()
        self._end_rnr_wait(qp)
        self._pump(qp)
        return waited, least

    def _fail_head(self, qp, status):
        if qp.outstanding:
            w = qp.outstanding.pop(0)
            w.done = True
            qp.r["sq_ci"] = (w.idx + 1) & 0xFFFF
            self._send_cqe(qp, w, status, force=True)
        self.qp_fatal(qp, STATUS_CAUSE[status])

    def _retire(self, qp, limit):
        """Retire every WQE whose last PSN is at or before limit, and acknowledge up to limit."""
        while qp.outstanding:
            w = qp.outstanding[0]
            if pk.psn_diff(w.last_psn, limit) > 0 or pk.psn_diff(w.last_psn, qp.sent_end) >= 0:
                break
            qp.outstanding.pop(0)
            w.done = True
            qp.r["sq_ci"] = (w.idx + 1) & 0xFFFF
            if qp.cursor is not None and qp.cursor["w"] is w:
                qp.cursor = None
            self._send_cqe(qp, w, ST_SUCCESS)
        if qp.local_error is not None and not qp.outstanding:
            self.complete_local_error(qp)
            return True
        new_una = pk.psn_add(limit, 1)
        if pk.psn_diff(new_una, qp.r["una_psn"]) <= 0:
            return False
        qp.una_history = qp.una_history[-7:] + [(qp.r["una_psn"], self._now(), qp.retry_left)]
        qp.r["una_psn"] = new_una
        if qp.retx_end is not None and pk.psn_diff(new_una, qp.retx_end) >= 0:
            qp.retx_end = None
        qp.implicit_nak = False
        qp.retry_left = qp.r["retry_init"]
        qp.rnr_left = qp.r["rnr_retry_init"]
        self._end_rnr_wait(qp)
        # an ACK past the send point of a rewind moves the send point with it
        if pk.psn_diff(new_una, qp.r["next_psn"]) > 0:
            qp.r["next_psn"] = new_una
            qp.cursor = None
        self._restart_timer(qp)
        return True

    def complete_local_error(self, qp):
        """The WQE that failed its local checks behind outstanding ones completes once they have."""
        w, status = qp.local_error
        qp.local_error = None
        w.done = True
        self._send_cqe(qp, w, status, force=True)
        self.qp_fatal(qp, STATUS_CAUSE[status])

    def _end_rnr_wait(self, qp):
        qp.rnr_wait = False
        if qp.rnr_timer is not None:
            qp.rnr_timer.cancel()
            qp.rnr_timer = None

    def _rnr_expire(self, qp):
        qp.rnr_timer = None
        if not qp.rnr_wait:
            return
        qp.rnr_wait = False
        self._pump(qp)

    def _arm_timer(self, qp):
        if not self.timers or qp.timer is not None:
            return
        code = min(qp.r["timeout"], MAX_TIMEOUT_CODE)
        if not code:
            return

        def expire():
            qp.timer = None
            self.timeout(qp.qpn)

        qp.timer = self.sim.call_later(((1 << code) + 1) * self.tick_ns(), expire)

    def _restart_timer(self, qp):
        self._cancel_timer(qp)
        if qp.r["una_psn"] != qp.sent_end:
            self._arm_timer(qp)

    def _cancel_timer(self, qp):
        if qp.timer is not None:
            qp.timer.cancel()
            qp.timer = None

    # -------------------------------------------------------------- completion
    def _post_cqe(self, cqn, qp, fields):
        cq = self.cqs.get(cqn)
        if cq is None:
            return
        if cq["in_error"]:
            self.count("CntCqDiscards")
            return
        size = 1 << cq["log_size"]
        if ((cq["pi"] - cq["ci"]) & 0xFFFF) >= size:
            cq["in_error"] = 1
            self.count("CntCqDiscards")
            self.raise_event(EV_CQ_ERROR, cqn)
            # a flush CQE of a QP in SQE moves it to ERR once the flush in progress is done
            if qp is not None and qp.state != ERR:
                if fields.get("status") == ST_FLUSH:
                    qp.overflow_in_flush = True
                else:
                    self.qp_fatal(qp, CAUSE_CQ_OVERFLOW)
            return
        pi = cq["pi"]
        if self.cqe_write_fails((cq["base"] << 5) + 32 * (pi & (size - 1))):
            # the CQE is lost, and the CQ stays as it was
            cq["pi"] = (pi + 1) & 0xFFFF
            self.raise_event(EV_CQ_ERROR, cqn, CAUSE_HOST_BUS)
            return
        full = dict(fields)
        full["owner"] = 0 if (pi >> cq["log_size"]) & 1 else 1
        word = S_CQE.pack(**full)
        full = S_CQE.unpack(word)
        self.mem.write((cq["base"] << 5) + 32 * (pi & (size - 1)), S_CQE.to_bytes(word))
        cq["pi"] = (pi + 1) & 0xFFFF
        self.cqes.append((cqn, full))
        self.cqe_written(cqn, cq, full)

    # ---------------------------------------------------------------- receive
    def rx(self, data: bytes, link_bad=False):
        """One packet from the link, LRH through ICRC."""
        if not self.enable:
            return "disabled"
        if link_bad:
            self.count("CntDropLinkBad")
            return "link_bad"
        try:
            p = pk.decode(data)
        except pk.DecodeError:
            self.count("CntDropHeader")
            return "header"
        if not p.icrc_ok:
            self.count("CntDropIcrc")
            return "icrc"
        if pk.header_errors(p) or p.service not in SVC_PREFIX.values():
            self.count("CntDropHeader")
            return "header"
        if (p.dlid >> self.lmc) != (self.lid >> self.lmc):
            self.count("CntDropDlid")
            return "dlid"
        if p.grh is not None and p.grh["dgid"] not in [self.gid(i) for i in range(P.GidEntries)]:
            self.count("CntDropDgid")
            return "dgid"
        if p.dest_qp >= self.qp_limit:
            self.count("CntDropDestQp")
            return "dest_qp"
        qp = self.qps.get(p.dest_qp)
        response = p.op in pk.RESPONSE_OPS
        states = (RTS, SQD, SQE) if response else (RTR, RTS, SQD, SQE)
        if qp is None or qp.state not in states:
            self.count("CntDropQpState")
            return "qp_state"
        svc = qp.c["svc"]
        if p.service != SVC_PREFIX[svc] or p.op not in pk.ALLOWED[SVC_PREFIX[svc]]:
            self.count("CntDropOpcode")
            return "opcode"
        mine = self.pkeys[qp.c["pkey_index"]]
        if (mine & 0x7FFF) != (p.pkey & 0x7FFF) or not mine & 0x7FFF or not ((mine | p.pkey) & 0x8000):
            self.count("CntDropPkey")
            return "pkey"
        if svc == SVC_UD and p.deth[0] != qp.s["qkey"]:
            self.count("CntDropQkey")
            return "qkey"
        self.count("CntRxPackets")
        if response:
            self._on_response(qp, p)
        elif svc == SVC_RC:
            self._rc_request(qp, p)
        elif svc == SVC_UC:
            self._uc_request(qp, p)
        else:
            self._ud_request(qp, p)
        return "ok"

    def _send_ack(self, qp, psn, syndrome):
        ah = self._ah(qp.c["ahn"])
        p = pk.Packet(opcode=pk.RC | pk.ACKNOWLEDGE, psn=psn, dest_qp=qp.c["remote_qpn"],
                      aeth=(syndrome, qp.s["msn"]), **self._path(ah, qp))
        self.transmit(p, qp)

    def _take_recv(self, qp, peek=False):
        """Next receive WQE (index, fields) or None."""
        if qp.c["use_srq"]:
            srq = self.srqs.get(qp.c["srqn"])
            if srq is None or srq["ci"] == srq["pi"]:
                return None
            idx = srq["ci"]
            addr = (srq["base"] << 5) + 32 * (idx & ((1 << srq["log_size"]) - 1))
            if not peek:
                srq["ci"] = (idx + 1) & 0xFFFF
                self.srq_taken(qp.c["srqn"], srq)
        else:
            if qp.c["rq_ci"] == qp.c["rq_pi"]:
                return None
            idx = qp.c["rq_ci"]
            addr = (qp.c["rq_base"] << 5) + 32 * (idx & ((1 << qp.c["rq_log_size"]) - 1))
            if not peek:
                qp.c["rq_ci"] = (idx + 1) & 0xFFFF
        return idx, S_RWQE.unpack(S_RWQE.from_bytes(self.mem.read(addr, 32)))

    def _rc_request(self, qp, p):
        d = pk.psn_diff(p.psn, qp.s["epsn"])
        if d < 0:
            self.count("CntDupRequests")
            if p.op in RD_REQUEST_OPS:
                self.rd_duplicate(qp, p)
                return
            self._send_ack(qp, pk.psn_add(qp.s["epsn"], -1), (pk.AETH_ACK << 5) | pk.CREDIT_INVALID)
            return
        if d > 0:
            if not (qp.nak_suppress or qp.rnr_suppress):
                qp.nak_suppress = True
                self.count("CntSeqNaks")
                self._send_ack(qp, qp.s["epsn"], (pk.AETH_NAK << 5) | pk.NAK_PSN_SEQ)
            return
        if p.op in RD_REQUEST_OPS:
            status = pk.NAK_INVALID_REQ if qp.rx_msg is not None else self.rd_new(qp, p)
            if status is None:
                qp.nak_suppress = qp.rnr_suppress = False
                self.after_request(qp)
                return
        else:
            status = self._place(qp, p)
        if status == "rnr":
            qp.rnr_suppress = True
            self.count("CntRnrNaks")
            self._send_ack(qp, p.psn, (pk.AETH_RNR << 5) | qp.c["min_rnr_timer"])
            return
        if status is not None:
            self._send_ack(qp, p.psn, (pk.AETH_NAK << 5) | status)
            self.responder_error(qp, status)
            return
        qp.s["epsn"] = pk.psn_add(p.psn, 1)
        qp.nak_suppress = qp.rnr_suppress = False
        qp.msn_after[p.psn] = qp.s["msn"]
        if p.ack_req:
            self._send_ack(qp, p.psn, (pk.AETH_ACK << 5) | pk.CREDIT_INVALID)
        self.after_request(qp)

    def _uc_abandon(self, qp):
        if qp.rx_msg is not None and qp.rx_msg.get("recv") is not None:
            qp.held_recv = qp.rx_msg["recv"]
        qp.rx_msg = None

    def _uc_request(self, qp, p):
        if p.psn != qp.s["epsn"]:
            self._uc_abandon(qp)
        qp.s["epsn"] = pk.psn_add(p.psn, 1)
        if qp.rx_msg is None and p.op not in pk.FIRST_OPS | pk.ONLY_OPS:
            return
        if p.op in pk.FIRST_OPS | pk.ONLY_OPS:
            self._uc_abandon(qp)
        status = self._place(qp, p)
        if status is not None:
            self._uc_abandon(qp)

    def _ud_request(self, qp, p):
        taken = self._take_recv(qp)
        if taken is None:
            return
        idx, rwqe = taken
        # A GRH takes the first 40 bytes of the buffer and the payload follows it
        placed = (pk.grh_bytes(p.grh) if p.grh is not None else b"") + p.payload
        if len(placed) > rwqe["length"]:
            self._post_cqe(qp.c["recv_cqn"], qp, dict(opcode=CQE_RECV, status=ST_LOC_LEN, is_recv=1,
                                                      qpn=qp.qpn, wqe_idx=idx))
            return
        if placed:
            entry = self.check_key(rwqe["lkey"], rwqe["laddr"], len(placed), qp.c["pd"], RIGHT_LOCAL_WRITE)
            if entry is None:
                self._post_cqe(qp.c["recv_cqn"], qp, dict(opcode=CQE_RECV, status=ST_LOC_PROT, is_recv=1,
                                                          qpn=qp.qpn, wqe_idx=idx))
                return
            self.vwrite(entry, rwqe["laddr"], placed)
        cqe = dict(opcode=CQE_RECV, status=ST_SUCCESS, is_recv=1, qpn=qp.qpn, wqe_idx=idx,
                   byte_len=len(placed), solicited=p.se, src_qp=p.deth[1], slid=p.slid, sl=p.sl,
                   pkey_index=qp.c["pkey_index"], grh=int(p.grh is not None))
        if p.imm is not None:
            cqe.update(imm_valid=1, imm_inv=p.imm)
        self._post_cqe(qp.c["recv_cqn"], qp, cqe)

    def _place(self, qp, p):
        """Place one in-sequence request packet. Returns None, 'rnr' or a NAK code."""
        op = p.op
        first = op in pk.FIRST_OPS | pk.ONLY_OPS
        last = op in pk.LAST_OPS | pk.ONLY_OPS
        mtu = mtu_bytes(qp.c["mtu"])
        if (not last and len(p.payload) != mtu) or len(p.payload) > mtu:
            return pk.NAK_INVALID_REQ
        if first:
            if qp.rx_msg is not None and qp.c["svc"] == SVC_RC:
                return pk.NAK_INVALID_REQ
            msg = dict(kind="send" if op in pk.SEND_OPS else "write", offset=0, recv=None)
            if msg["kind"] == "send":
                taken = qp.held_recv or self._take_recv(qp)
                qp.held_recv = None
                if taken is None:
                    return "rnr" if qp.c["svc"] == SVC_RC else pk.NAK_INVALID_REQ
                msg["recv"] = taken
            else:
                va, rkey, dma_len = p.reth
                entry = self.check_key(rkey, va, dma_len, qp.c["pd"], RIGHT_REMOTE_WRITE) if dma_len else {}
                if entry is None:
                    return pk.NAK_REMOTE_ACCESS
                msg.update(va=va, entry=entry, length=dma_len, key=rkey, key_checked=bool(dma_len))
            qp.rx_msg = msg
        msg = qp.rx_msg
        if msg is None or (msg["kind"] == "send") != (op in pk.SEND_OPS):
            return pk.NAK_INVALID_REQ
        data = p.payload
        if msg["kind"] == "send":
            idx, rwqe = msg["recv"]
            if msg["offset"] + len(data) > rwqe["length"]:
                qp.rx_msg = None
                if qp.c["svc"] == SVC_RC:
                    self.receive_buffer_failed(qp, idx, ST_LOC_LEN)
                return pk.NAK_INVALID_REQ
            if data:
                entry = self.check_key(rwqe["lkey"], rwqe["laddr"] + msg["offset"], len(data), qp.c["pd"],
                                       RIGHT_LOCAL_WRITE)
                if entry is None:
                    qp.rx_msg = None
                    self.receive_buffer_failed(qp, idx, ST_LOC_PROT)
                    return pk.NAK_REMOTE_OP
                if self.place_request(entry, rwqe["laddr"] + msg["offset"], data):
                    msg["failed"] = True
        else:
            if msg["offset"] + len(data) > msg["length"]:
                qp.rx_msg = None
                return pk.NAK_INVALID_REQ
            if not self.write_packet_allowed(msg):
                qp.rx_msg = None
                return pk.NAK_REMOTE_ACCESS
            if data and self.place_request(msg["entry"], msg["va"] + msg["offset"], data):
                msg["failed"] = True
        msg["offset"] += len(data)
        if last:
            qp.rx_msg = None
            if qp.c["svc"] == SVC_RC:
                qp.s["msn"] = (qp.s["msn"] + 1) & 0xFFFFFF
            needs_recv = msg["kind"] == "send" or p.imm is not None
            if needs_recv:
                if msg["kind"] == "send":
                    idx = msg["recv"][0]
                else:
                    taken = self._take_recv(qp)
                    if taken is None:
                        return None
                    idx = taken[0]
                cqe = dict(opcode=CQE_RECV if msg["kind"] == "send" else CQE_RECV_WRITE_IMM,
                           status=ST_SUCCESS, is_recv=1, qpn=qp.qpn, wqe_idx=idx,
                           byte_len=msg["offset"] if msg["kind"] == "send" else msg["length"],
                           solicited=p.se)
                if p.imm is not None:
                    cqe.update(imm_valid=1, imm_inv=p.imm)
                if p.ieth is not None:
                    cqe.update(self.send_invalidate(qp, p.ieth))
                # A failed placement write gives the message a local protection error
                if msg.get("failed") and cqe["status"] == ST_SUCCESS:
                    cqe.update(status=ST_LOC_PROT, inv_valid=0)
                self._post_cqe(qp.c["recv_cqn"], qp, cqe)
            # The packet is acknowledged before the QP moves
            if msg.get("failed"):
                qp.fatal_after_request = CAUSE_HOST_BUS
        return None
