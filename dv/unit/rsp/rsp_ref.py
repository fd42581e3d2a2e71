"""Responder reference: the rules for SEND and WRITE requests, packet by packet."""

from dataclasses import dataclass, field

from pkgdefs import PKG_DEFS as P

PSN_MOD = 1 << 24
IDX_MOD = 1 << 16
HALF = 1 << 23

PLACE_IDLE, PLACE_SEND, PLACE_WRITE = 0, 1, 2
SVC_RC, SVC_UC, SVC_UD = P.SvcRc, P.SvcUc, P.SvcUd
RECV_OK_STATES = (P.QpsRtr, P.QpsRts, P.QpsSqd, P.QpsSqe)

SEND_FIRST = {P.OpSendFirst}
SEND_MIDDLE = {P.OpSendMiddle}
SEND_LAST = {P.OpSendLast, P.OpSendLastImm, P.OpSendLastInv}
SEND_ONLY = {P.OpSendOnly, P.OpSendOnlyImm, P.OpSendOnlyInv}
WRITE_FIRST = {P.OpWriteFirst}
WRITE_MIDDLE = {P.OpWriteMiddle}
WRITE_LAST = {P.OpWriteLast, P.OpWriteLastImm}
WRITE_ONLY = {P.OpWriteOnly, P.OpWriteOnlyImm}
WITH_IMM = {P.OpSendLastImm, P.OpSendOnlyImm, P.OpWriteLastImm, P.OpWriteOnlyImm}
WITH_INV = {P.OpSendLastInv, P.OpSendOnlyInv}

ACK_SYNDROME = (P.AethAck << 5) | P.CreditInvalid


def mtu_bytes(code):
    return 256 << (code - 1) if 1 <= code <= 5 else 4096


@dataclass
class QpState:
    qpn: int
    svc: int
    mtu: int
    rq_base: int = 0
    rq_log_size: int = 4
    rq_pi: int = 0
    rq_ci: int = 0
    use_srq: int = 0
    srqn: int = 0
    recv_cqn: int = 0
    remote_qpn: int = 0
    ahn: int = 0
    pd: int = 0
    epoch: int = 0
    pkey_index: int = 0
    min_rnr_timer: int = 0
    state: int = P.QpsRts
    epsn: int = 0
    msn: int = 0
    nak_suppress: int = 0
    rnr_suppress: int = 0
    place_kind: int = PLACE_IDLE
    place_va: int = 0
    place_key: int = 0
    place_remain: int = 0
    recv_bytes: int = 0
    wqe_index: int = 0


@dataclass
class SrqState:
    srqn: int
    base: int
    log_size: int
    pi: int = 0
    ci: int = 0
    pd: int = 0
    valid: int = 1


@dataclass
class Result:
    acks: list = field(default_factory=list)
    cqes: list = field(default_factory=list)
    errs: list = field(default_factory=list)
    writes: list = field(default_factory=list)
    counters: dict = field(default_factory=dict)
    abandoned: bool = False


class Reference:
    """Applies each request packet to its QP and lists what must come out."""

    def __init__(self, mem, translate, may_invalidate):
        self.mem = mem
        self.translate = translate
        self.may_invalidate = may_invalidate
        self.qps = {}
        self.srqs = {}

    # Receive queues
    def _queue(self, qp):
        if qp.use_srq:
            s = self.srqs[qp.srqn]
            return s.base, s.log_size, s.pi, s.ci
        return qp.rq_base, qp.rq_log_size, qp.rq_pi, qp.rq_ci

    def _empty(self, qp, ci_adjust=0):
        _, _, pi, ci = self._queue(qp)
        ci = (ci + ci_adjust) % IDX_MOD
        return pi == ci

    def _wqe(self, qp, index):
        base, log_size, _, _ = self._queue(qp)
        addr = base + (index % (1 << log_size)) * 32
        raw = self.mem.read(addr, 16)
        laddr = int.from_bytes(raw[0:8], "little")
        lkey = int.from_bytes(raw[8:12], "little")
        length = int.from_bytes(raw[12:16], "little")
        return laddr, lkey, length

    def _claim(self, qp):
        if qp.use_srq:
            s = self.srqs[qp.srqn]
            index = s.ci
            s.ci = (s.ci + 1) % IDX_MOD
        else:
            index = qp.rq_ci
            qp.rq_ci = (qp.rq_ci + 1) % IDX_MOD
        return index

    # Outputs
    def _ack(self, res, qp, syndrome, psn, msn):
        res.acks.append(dict(qpn=qp.qpn, syndrome=syndrome, psn=psn % PSN_MOD, msn=msn))

    def _cqe(self, res, qp, pkt, index, opcode, status, byte_len, imm=False, inv=False):
        res.cqes.append(dict(
            cqn=qp.recv_cqn, qpn=qp.qpn, wqe_idx=index, opcode=opcode, status=status,
            byte_len=byte_len, imm_valid=int(imm), inv_valid=int(inv),
            imm_inv=pkt["imm"] if (imm or inv) else None, is_recv=1,
            solicited=pkt["se"] if status == P.StSuccess else None,
            src_qp=pkt["src_qp"] if qp.svc == SVC_UD else qp.remote_qpn, slid=pkt["slid"]))

    def _count(self, res, name):
        res.counters[name] = res.counters.get(name, 0) + 1

    # One packet
    def process(self, pkt):
        res = Result()
        qp = self.qps.get(pkt["qpn"])
        if qp is None or qp.state not in RECV_OK_STATES:
            return res
        op = pkt["opcode"] & 0x1F
        pay = pkt["payload"]
        n = len(pay)
        mtu = mtu_bytes(qp.mtu)
        is_send = op in SEND_FIRST | SEND_MIDDLE | SEND_LAST | SEND_ONLY
        is_write = op in WRITE_FIRST | WRITE_MIDDLE | WRITE_LAST | WRITE_ONLY
        starts = op in SEND_FIRST | SEND_ONLY | WRITE_FIRST | WRITE_ONLY
        ends = op in SEND_LAST | SEND_ONLY | WRITE_LAST | WRITE_ONLY
        imm = op in WITH_IMM
        inv = op in WITH_INV
        claims = op in SEND_FIRST | SEND_ONLY | {P.OpWriteLastImm, P.OpWriteOnlyImm}

        def kind_ok(kind):
            if not (is_send or is_write):
                return False
            if starts:
                return kind == PLACE_IDLE
            return kind == (PLACE_SEND if is_send else PLACE_WRITE)

        full = op in SEND_FIRST | SEND_MIDDLE | WRITE_FIRST | WRITE_MIDDLE
        len_ok = (n == mtu) if full else (n <= mtu)
        wlen_ok = True
        if op in WRITE_FIRST:
            wlen_ok = pkt["dma_len"] > n
        elif op in WRITE_ONLY:
            wlen_ok = pkt["dma_len"] == n
        elif op in WRITE_MIDDLE:
            wlen_ok = qp.place_remain > n
        elif op in WRITE_LAST:
            wlen_ok = qp.place_remain == n
        rc, uc, ud = qp.svc == SVC_RC, qp.svc == SVC_UC, qp.svc == SVC_UD
        psn = pkt["psn"]
        ci_adjust = 0

        def fail_nak(code):
            self._ack(res, qp, (P.AethNak << 5) | code, psn, qp.msn)

        if rc:
            ahead = (psn - qp.epsn) % PSN_MOD
            if ahead != 0 and ahead < HALF:
                if not (qp.nak_suppress or qp.rnr_suppress):
                    self._ack(res, qp, (P.AethNak << 5) | P.NakPsnSeqError, qp.epsn, qp.msn)
                    qp.nak_suppress = 1
                    self._count(res, "seq")
                return res
            if ahead != 0:
                self._ack(res, qp, ACK_SYNDROME, qp.epsn - 1, qp.msn)
                self._count(res, "dup")
                return res
            # The message in progress stays as it was, so that the flush completes the
            # receive WQE of a SEND
            if not (kind_ok(qp.place_kind) and len_ok and wlen_ok):
                fail_nak(P.NakInvalidRequest)
                res.errs.append(dict(qpn=qp.qpn, cause=P.ErrRespInvalid))
                qp.nak_suppress = 1
                return res
        elif uc:
            in_seq = psn == qp.epsn and kind_ok(qp.place_kind) and len_ok and wlen_ok
            qp.epsn = (psn + 1) % PSN_MOD
            if not in_seq and qp.place_kind != PLACE_IDLE:
                # The message in progress is dropped
                res.abandoned = True
                if qp.place_kind == PLACE_SEND:
                    if qp.use_srq:
                        self._cqe(res, qp, pkt, qp.wqe_index, P.CqeOpRecv, P.StWrFlushErr, 0)
                        qp.place_kind = PLACE_IDLE
                        qp.recv_bytes = 0
                        return res
                    qp.rq_ci = (qp.rq_ci - 1) % IDX_MOD
                qp.place_kind = PLACE_IDLE
                qp.recv_bytes = 0
            if not (kind_ok(qp.place_kind) and len_ok and wlen_ok):
                qp.place_kind = PLACE_IDLE
                qp.recv_bytes = 0
                return res
        else:
            if op not in SEND_ONLY or n > mtu:
                return res

        def local_error(status, cause, index, give_err=True):
            self._cqe(res, qp, pkt, index, P.CqeOpRecv, status,
                      (0 if starts else qp.recv_bytes) + n)
            if give_err:
                res.errs.append(dict(qpn=qp.qpn, cause=cause))
            if rc:
                code = P.NakInvalidRequest if status == P.StLocLenErr else P.NakRemoteOperational
                fail_nak(code)
                qp.nak_suppress = 1
            if not ud:
                qp.place_kind = PLACE_IDLE
                qp.recv_bytes = 0

        # SEND Middle and Last must fit what is left of the receive buffer
        if op in SEND_MIDDLE | SEND_LAST and n > qp.place_remain:
            local_error(P.StLocLenErr, P.ErrLocalLen, qp.wqe_index)
            return res

        # A receive WQE is needed
        wqe = None
        index = None
        if claims:
            if self._empty(qp, ci_adjust):
                if rc:
                    self._ack(res, qp, (P.AethRnrNak << 5) | qp.min_rnr_timer, psn, qp.msn)
                    qp.rnr_suppress = 1
                    qp.nak_suppress = 0
                    self._count(res, "rnr")
                elif uc:
                    qp.place_kind = PLACE_IDLE
                    qp.recv_bytes = 0
                return res
            _, _, _, ci = self._queue(qp)
            index = ci
            if is_send:
                wqe = self._wqe(qp, index)
                if wqe[2] < n:
                    self._claim(qp)
                    local_error(P.StLocLenErr, P.ErrLocalLen, index, give_err=not ud)
                    return res

        # Key check and translation
        if starts and is_send:
            va, key = wqe[0], wqe[1]
        elif starts:
            va, key = pkt["va"], pkt["rkey"]
        else:
            va, key = qp.place_va, qp.place_key
        segments = []
        if n:
            ok, segments = self.translate(key, va, n, qp.pd, remote_write=is_write)
            if not ok:
                if is_send:
                    if claims:
                        self._claim(qp)
                    local_error(P.StLocProtErr, P.ErrLocalProt,
                                index if claims else qp.wqe_index)
                elif rc:
                    fail_nak(P.NakRemoteAccess)
                    res.errs.append(dict(qpn=qp.qpn, cause=P.ErrRespAccess))
                    qp.nak_suppress = 1
                else:
                    qp.place_kind = PLACE_IDLE
                    qp.recv_bytes = 0
                return res

        # Accepted
        if claims:
            self._claim(qp)
        pos = 0
        for addr, length in segments:
            res.writes.append((addr, bytes(pay[pos:pos + length])))
            pos += length
        total = (0 if starts else qp.recv_bytes) + n
        if rc:
            qp.epsn = (qp.epsn + 1) % PSN_MOD
            qp.nak_suppress = 0
            qp.rnr_suppress = 0
        if not ud:
            if starts and not ends:
                qp.place_kind = PLACE_SEND if is_send else PLACE_WRITE
                qp.place_va = va + n
                qp.place_key = key
                room = wqe[2] if is_send else pkt["dma_len"]
                qp.place_remain = min(room, (1 << 31) - 1) - n
                qp.recv_bytes = n
                if is_send:
                    qp.wqe_index = index
            elif not starts and not ends:
                qp.place_va += n
                qp.place_remain -= n
                qp.recv_bytes += n
            elif not starts and ends:
                qp.place_kind = PLACE_IDLE
                qp.recv_bytes = 0
            if ends:
                qp.msn = (qp.msn + 1) % PSN_MOD
        if ends and is_send and inv and not self.may_invalidate(pkt["imm"], qp.pd):
            # A failed invalidation: the data stays placed, the receive fails and the QP errs
            self._cqe(res, qp, pkt, index if starts else qp.wqe_index, P.CqeOpRecv,
                      P.StRemInvReqErr, total)
            res.errs.append(dict(qpn=qp.qpn, cause=P.ErrRespInvalid))
        elif ends and is_send:
            self._cqe(res, qp, pkt, index if starts else qp.wqe_index, P.CqeOpRecv,
                      P.StSuccess, total, imm=imm, inv=inv)
        elif ends and imm:
            self._cqe(res, qp, pkt, index, P.CqeOpRecvWriteImm, P.StSuccess, total, imm=True)
        if rc and pkt["ack_req"]:
            self._ack(res, qp, ACK_SYNDROME, psn, qp.msn)
        res.message_done = ends
        return res
