"""RDMA READ and 64-bit atomics, requester and responder sides of the endpoint model."""

from dataclasses import dataclass

from . import packet as pk
from .events import CAUSE_LOCAL_LEN

W_READ, W_CMP_SWAP, W_FETCH_ADD = 5, 6, 7
RD_WQE_OPS = (W_READ, W_CMP_SWAP, W_FETCH_ADD)
CQE_READ, CQE_CMP_SWAP, CQE_FETCH_ADD = 2, 3, 4
CQE_OF_WQE = {W_READ: CQE_READ, W_CMP_SWAP: CQE_CMP_SWAP, W_FETCH_ADD: CQE_FETCH_ADD}
RD_REQUEST_OPS = (pk.READ_REQUEST, pk.CMP_SWAP, pk.FETCH_ADD)
READ_RESPONSE_OPS = (pk.READ_RESP_FIRST, pk.READ_RESP_MIDDLE, pk.READ_RESP_LAST, pk.READ_RESP_ONLY)

RIGHT_LOCAL_WRITE, RIGHT_REMOTE_READ, RIGHT_REMOTE_ATOMIC = 1, 4, 8
ATOMIC_BYTES = 8
MAX_MESSAGE = 1 << 31
ST_LOC_LEN, ST_LOC_PROT, ST_BAD_RESP = 1, 4, 7
ACK_SYNDROME = (pk.AETH_ACK << 5) | pk.CREDIT_INVALID
MASK64 = (1 << 64) - 1


def packets_of(length, mtu):
    return max(1, -(-length // mtu))


@dataclass
class OwedResponse:
    """A READ or atomic response that the QP's later ACKs and NAKs wait for while holds is set.

    A duplicate READ's entry holds only from its first response packet on. Before that it holds
    the ACKs and NAKs beyond after, the expected PSN less one when it arrived, and those at after
    once more of them have left than were made before it arrived (spare)."""

    first: int
    last: int
    read: bool
    holds: bool = True
    after: int = None
    spare: int = 0


class ServedRead:
    """A READ as the responder executed it: the response packets it owes, one per PSN."""

    def __init__(self, psn, va, rkey, length, data, mtu, msn):
        self.psn = psn
        self.va = va
        self.rkey = rkey
        self.length = length
        self.data = data
        self.mtu = mtu
        self.msn = msn
        self.count = packets_of(length, mtu)

    def holds(self, psn):
        return 0 <= pk.psn_diff(psn, self.psn) < self.count

    def opcode(self, index):
        if self.count == 1:
            return pk.READ_RESP_ONLY
        if index == 0:
            return pk.READ_RESP_FIRST
        return pk.READ_RESP_LAST if index == self.count - 1 else pk.READ_RESP_MIDDLE

    def chunk(self, index):
        return self.data[index * self.mtu:(index + 1) * self.mtu]


class ReadAtomic:
    """Mixed into Endpoint. The requester keeps one flag per QP, implicit_nak, set by an implicit
    NAK and cleared by progress, so that each gap is taken once."""

    # ------------------------------------------------------------ requester
    @staticmethod
    def is_rd(w):
        return w.wqe["opcode"] in RD_WQE_OPS

    def rd_span(self, qp, wqe):
        if wqe["opcode"] == W_READ:
            return packets_of(wqe["length"], self.mtu_of(qp))
        return 1

    def rd_oldest(self, qp):
        """The oldest READ or atomic that has been sent and is not retired, or None."""
        for w in qp.outstanding:
            if self.is_rd(w):
                return w if pk.psn_diff(w.first_psn, qp.sent_end) < 0 else None
        return None

    def rd_gate(self, qp):
        """True while the next WQE must wait: a fence behind outstanding READs or atomics, or a
        READ or atomic beyond the QP's initiator depth. Shadows never wait, because their engine
        keeps its own time."""
        if self.window is None or qp.send_idx == qp.r["sq_pi"]:
            return False
        wqe = self._read_wqe(qp, qp.send_idx)
        pending = sum(1 for w in qp.outstanding if self.is_rd(w))
        if wqe["fence"] and pending:
            return True
        return wqe["opcode"] in RD_WQE_OPS and pending >= max(1, qp.r["max_rd_atomic"])

    def rd_emit(self, qp):
        """The request packet of the READ or atomic under the cursor, from its PSN index on. A READ
        resumed part way asks for the rest, with its RETH moved on by the offset."""
        cur = qp.cursor
        w = cur["w"]
        wqe = w.wqe
        psn = qp.r["next_psn"]
        p = pk.Packet(opcode=pk.RC, psn=psn, dest_qp=qp.c["remote_qpn"], ack_req=1,
                      **self._path(self._ah(qp.c["ahn"]), qp))
        if wqe["opcode"] == W_READ:
            offset = cur["index"] * self.mtu_of(qp)
            p.opcode |= pk.READ_REQUEST
            p.reth = (wqe["raddr"] + offset, wqe["rkey"], wqe["length"] - offset)
            span = w.span - cur["index"]
        else:
            p.opcode |= pk.CMP_SWAP if wqe["opcode"] == W_CMP_SWAP else pk.FETCH_ADD
            p.atomic_eth = (wqe["raddr"], wqe["rkey"], wqe["swap_add"], wqe["compare"])
            span = 1
        retransmission = pk.psn_diff(psn, qp.sent_end) < 0
        qp.r["next_psn"] = pk.psn_add(psn, span)
        if not retransmission:
            qp.sent_end = qp.r["next_psn"]
        qp.cursor = None
        self._restart_timer(qp)
        self.transmit(p, qp)

    def rd_beyond(self, qp, psn, kind):
        """The READ or atomic that an ACK or NAK at psn is an implicit NAK for, or None."""
        w = self.rd_oldest(qp)
        if w is None:
            return None
        ahead = pk.psn_diff(psn, w.first_psn)
        return w if ahead > 0 or (ahead == 0 and kind == pk.AETH_ACK) else None

    @staticmethod
    def rd_cut(w, psn, kind, syndrome):
        """True for an error NAK after the first PSN of READ w and at or before its last, which
        fails the READ instead of being an implicit NAK."""
        return (kind == pk.AETH_NAK and syndrome & 0x1F != pk.NAK_PSN_SEQ and w.wqe["opcode"] == W_READ
                and pk.psn_diff(psn, w.first_psn) > 0 and pk.psn_diff(psn, w.last_psn) <= 0)

    def rd_implicit_nak(self, qp, w, kind=None, syndrome=0):
        """Retire what comes before w, then rewind to its resume PSN, which is una_psn by then.
        A sequence-error or RNR NAK rewinds there and spends its own count. Any other event
        rewinds without a retry, once per gap."""
        self._retire(qp, pk.psn_add(w.first_psn, -1))
        resume = qp.r["una_psn"]
        if kind == pk.AETH_NAK and syndrome & 0x1F == pk.NAK_PSN_SEQ or kind == pk.AETH_RNR:
            qp.nak_rewinds.append((resume, self._now()))
            if kind == pk.AETH_RNR:
                self._rnr_nak(qp, resume, syndrome & 0x1F)
            else:
                self._retry(qp, resume)
            if qp.state != 6:
                qp.implicit_nak = True
            return
        if getattr(qp, "implicit_nak", False):
            self.count("CntAckDrops")
            self._pump(qp)
            return
        qp.implicit_nak = True
        qp.nak_rewinds.append((resume, self._now()))
        self.count("CntRewinds")
        self._cancel_timer(qp)
        self._start_retransmission(qp, resume)
        self._set_send_point(qp, resume)
        self._pump(qp)

    def rd_response(self, qp, p):
        """A READ response or an atomic ACK for the requester."""
        ahead = pk.psn_diff(p.psn, qp.r["una_psn"])
        top = qp.r["next_psn"] if self.timers else qp.sent_end
        sent = 0 if qp.rnr_wait else pk.psn_diff(top, qp.r["una_psn"])
        if qp.c["svc"] != 0 or qp.state not in (3, 4) or not 0 <= ahead < sent:
            self.count("CntAckDrops")
            return
        oldest = self.rd_oldest(qp)
        limit = pk.psn_add(p.psn, -1)
        if oldest is not None and pk.psn_diff(oldest.first_psn, p.psn) < 0:
            limit = pk.psn_add(oldest.first_psn, -1)
        # the checks look at the WQE that heads the queue once the response has retired what
        # comes before it, and a response they drop retires nothing
        head = next((w for w in qp.outstanding if pk.psn_diff(w.last_psn, limit) > 0
                     or pk.psn_diff(w.last_psn, qp.sent_end) >= 0), None)
        if head is None or not self.is_rd(head):
            self.count("CntAckDrops")
            self._pump(qp)
            return
        una = qp.r["una_psn"]
        if pk.psn_diff(pk.psn_add(limit, 1), una) > 0:
            una = pk.psn_add(limit, 1)
        resume = una if pk.psn_diff(una, head.first_psn) > 0 else head.first_psn
        if pk.psn_diff(resume, p.psn) < 0:
            self.rd_implicit_nak(qp, head)
            return
        opcode = head.wqe["opcode"]
        ends = p.op in (pk.READ_RESP_LAST, pk.READ_RESP_ONLY, pk.ATOMIC_ACK)
        if (p.psn != resume or (p.op == pk.ATOMIC_ACK) != (opcode != W_READ)
                or ends != (p.psn == head.last_psn)):
            self.count("CntAckDrops")
            self._pump(qp)
            return
        self._retire(qp, limit)
        self._retire(qp, pk.psn_add(p.psn, -1) if ends else p.psn)
        wqe = head.wqe
        offset = pk.psn_diff(p.psn, head.first_psn) * self.mtu_of(qp)
        if opcode == W_READ:
            data = p.payload
            if len(data) != (head.length - offset if ends else self.mtu_of(qp)):
                self._fail_head(qp, ST_BAD_RESP)
                return
        else:
            data = (p.atomic_ack & MASK64).to_bytes(ATOMIC_BYTES, "little")
            if (wqe["laddr"] & 0xFFF) > 0x1000 - ATOMIC_BYTES:
                self._fail_head(qp, ST_LOC_PROT)
                return
        if data:
            entry = self.check_key(wqe["lkey"], wqe["laddr"] + offset, len(data), qp.c["pd"], RIGHT_LOCAL_WRITE)
            if entry is None:
                self._fail_head(qp, ST_LOC_PROT)
                return
            if self.place_response(entry, wqe["laddr"] + offset, data):
                head.write_failed = True
        if ends:
            # a failed write of any response of the WQE fails it once the last one is placed
            if head.write_failed:
                self._fail_head(qp, ST_LOC_PROT)
                return
            self._retire(qp, p.psn)
        self._pump(qp)

    # ------------------------------------------------------------ responder
    def rd_new(self, qp, p):
        """A new READ or atomic at the expected PSN. Returns a NAK code, or None."""
        if p.op == pk.READ_REQUEST:
            va, rkey, length = p.reth
            if length > MAX_MESSAGE:
                return pk.NAK_INVALID_REQ
            data = b""
            if length:
                entry = self.check_key(rkey, va, length, qp.c["pd"], RIGHT_REMOTE_READ)
                if entry is None:
                    return pk.NAK_REMOTE_ACCESS
                data = self.vread(entry, va, length)
            qp.s["msn"] = (qp.s["msn"] + 1) & 0xFFFFFF
            served = ServedRead(p.psn, va, rkey, length, data, self.mtu_of(qp), qp.s["msn"])
            qp.s["epsn"] = pk.psn_add(p.psn, served.count)
            qp.msn_after[pk.psn_add(p.psn, served.count - 1)] = qp.s["msn"]
            self.rd_owe(qp, p.psn, pk.psn_add(p.psn, served.count - 1), True)
            self.rd_send_read(qp, served)
            return None
        va, rkey, swap_add, compare = p.atomic_eth
        if va % ATOMIC_BYTES:
            return pk.NAK_INVALID_REQ
        entry = self.check_key(rkey, va, ATOMIC_BYTES, qp.c["pd"], RIGHT_REMOTE_ATOMIC)
        if entry is None:
            return pk.NAK_REMOTE_ACCESS
        original = int.from_bytes(self.vread(entry, va, ATOMIC_BYTES), "little")
        if p.op == pk.FETCH_ADD:
            result = (original + swap_add) & MASK64
        else:
            result = swap_add if original == compare else original
        self.vwrite(entry, va, result.to_bytes(ATOMIC_BYTES, "little"))
        qp.s["msn"] = (qp.s["msn"] + 1) & 0xFFFFFF
        qp.s["epsn"] = pk.psn_add(p.psn, 1)
        qp.msn_after[p.psn] = qp.s["msn"]
        self.replay.setdefault(qp.qpn, {})[p.psn] = (original, qp.s["msn"])
        self.executed_atomics.append((qp.qpn, p.psn, va, original, result))
        self.rd_owe(qp, p.psn, p.psn, False)
        self.rd_send_atomic_ack(qp, p.psn, original, qp.s["msn"])
        return None

    def rd_duplicate(self, qp, p):
        """A duplicate READ runs again from its own RETH at its own PSN. A duplicate atomic is
        answered with its first execution's original value and is never executed again."""
        if p.op == pk.READ_REQUEST:
            va, rkey, length = p.reth
            data = b""
            if length:
                entry = self.check_key(rkey, va, length, qp.c["pd"], RIGHT_REMOTE_READ)
                if entry is None:
                    self._send_ack(qp, p.psn, (pk.AETH_NAK << 5) | pk.NAK_REMOTE_ACCESS)
                    self.responder_error(qp, pk.NAK_REMOTE_ACCESS)
                    return
                data = self.vread(entry, va, length)
            served = ServedRead(p.psn, va, rkey, length, data, self.mtu_of(qp), qp.s["msn"])
            # a response still queued from this PSN on may be dropped, because the requester asks for
            # everything behind the duplicate again
            qp.rd_owed = [o for o in getattr(qp, "rd_owed", []) if not (o.read and pk.psn_diff(o.first, p.psn) >= 0)]
            # ACKs queued before the duplicate arrived may still leave ahead of its responses. Those
            # carry at most the expected PSN less one, and no more of them leave than were made.
            after = pk.psn_add(qp.s["epsn"], -1)
            spare = max(0, qp.acks_made.get(after, 0) - qp.acks_seen.get(after, 0))
            qp.rd_owed = qp.rd_owed[-63:] + [OwedResponse(p.psn, pk.psn_add(p.psn, served.count - 1), True, False,
                                                          after, spare)]
            self.rd_send_read(qp, served)
            return
        done = self.replay.get(qp.qpn, {}).get(p.psn)
        if done is not None:
            self.rd_send_atomic_ack(qp, p.psn, *done)

    @staticmethod
    def rd_owe(qp, first, last, read):
        """A response that every later ACK or NAK of the QP must follow on the link, kept as its
        first and last PSN. The wire checker takes an entry off when the last packet leaves."""
        qp.rd_owed = getattr(qp, "rd_owed", [])[-63:] + [OwedResponse(first, last, read)]

    def rd_send_read(self, qp, served):
        qp.served_reads = getattr(qp, "served_reads", [])[-63:] + [served]
        path = self._path(self._ah(qp.c["ahn"]), qp)
        for index in range(served.count):
            op = served.opcode(index)
            p = pk.Packet(opcode=pk.RC | op, psn=pk.psn_add(served.psn, index), dest_qp=qp.c["remote_qpn"],
                          payload=served.chunk(index), **path)
            if op in pk.AETH_OPS:
                p.aeth = (ACK_SYNDROME, served.msn)
            self.transmit(p, qp)

    def rd_send_atomic_ack(self, qp, psn, original, msn):
        p = pk.Packet(opcode=pk.RC | pk.ATOMIC_ACK, psn=psn, dest_qp=qp.c["remote_qpn"], aeth=(ACK_SYNDROME, msn),
                      atomic_ack=original, **self._path(self._ah(qp.c["ahn"]), qp))
        self.transmit(p, qp)
