"""RDMA READ and 64-bit atomics, requester and responder sides of the endpoint model."""

from . import packet as pk

W_READ, W_CMP_SWAP, W_FETCH_ADD = 5, 6, 7
RD_WQE_OPS = (W_READ, W_CMP_SWAP, W_FETCH_ADD)
CQE_READ, CQE_CMP_SWAP, CQE_FETCH_ADD = 2, 3, 4
CQE_OF_WQE = {W_READ: CQE_READ, W_CMP_SWAP: CQE_CMP_SWAP, W_FETCH_ADD: CQE_FETCH_ADD}
RD_REQUEST_OPS = (pk.READ_REQUEST, pk.CMP_SWAP, pk.FETCH_ADD)
READ_RESPONSE_OPS = (pk.READ_RESP_FIRST, pk.READ_RESP_MIDDLE, pk.READ_RESP_LAST, pk.READ_RESP_ONLY)

RIGHT_LOCAL_WRITE, RIGHT_REMOTE_READ, RIGHT_REMOTE_ATOMIC = 1, 4, 8
ATOMIC_BYTES = 8
MAX_MESSAGE = 1 << 31
ST_SUCCESS, ST_LOC_LEN, ST_LOC_PROT = 0, 1, 4
ACK_SYNDROME = (pk.AETH_ACK << 5) | pk.CREDIT_INVALID
MASK64 = (1 << 64) - 1


def packets_of(length, mtu):
    return max(1, -(-length // mtu))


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
    """Mixed into Endpoint. Requester state lives on the SentWqe of each READ or atomic:
    resp_next is the next response PSN it waits for, and retrying is set by a rewind to it until a
    response at that PSN comes (an implicit NAK is taken once per gap)."""

    # ------------------------------------------------------------ requester
    @staticmethod
    def is_rd(w):
        return w.wqe["opcode"] in RD_WQE_OPS

    def rd_local_check(self, qp, wqe):
        """Local checks of a READ or atomic WQE before it is sent: a status, or None."""
        length = wqe["length"]
        if wqe["opcode"] == W_READ:
            if length > MAX_MESSAGE:
                return ST_LOC_LEN
        elif length != ATOMIC_BYTES:
            return ST_LOC_LEN
        if length and self.check_key(wqe["lkey"], wqe["laddr"], length, qp.c["pd"], RIGHT_LOCAL_WRITE) is None:
            return ST_LOC_PROT
        return None

    def rd_span(self, qp, wqe):
        if wqe["opcode"] == W_READ:
            return packets_of(wqe["length"], self.mtu_of(qp))
        return 1

    def rd_unanswered(self, qp):
        return [w for w in qp.outstanding if self.is_rd(w) and not getattr(w, "answered", False)]

    def rd_gate(self, qp):
        """True while the next WQE must wait: a fence behind unanswered READs or atomics, or a
        READ or atomic beyond the QP's initiator depth. Shadows never wait, because their engine
        keeps its own time."""
        if self.window is None or qp.send_idx == qp.r["sq_pi"]:
            return False
        wqe = self._read_wqe(qp, qp.send_idx)
        pending = len(self.rd_unanswered(qp))
        if wqe["fence"] and pending:
            return True
        return wqe["opcode"] in RD_WQE_OPS and pending >= max(1, qp.r["max_rd_atomic"])

    def rd_emit(self, qp):
        """The request packet of the READ or atomic under the cursor, from its PSN index on."""
        cur = qp.cursor
        w = cur["w"]
        wqe = w.wqe
        mtu = self.mtu_of(qp)
        index = cur["index"]
        psn = qp.r["next_psn"]
        p = pk.Packet(opcode=pk.RC, psn=psn, dest_qp=qp.c["remote_qpn"], ack_req=1,
                      **self._path(self._ah(qp.c["ahn"]), qp))
        if wqe["opcode"] == W_READ:
            offset = index * mtu
            p.opcode |= pk.READ_REQUEST
            p.reth = (wqe["raddr"] + offset, wqe["rkey"], wqe["length"] - offset)
            span = w.span - index
        else:
            p.opcode |= pk.CMP_SWAP if wqe["opcode"] == W_CMP_SWAP else pk.FETCH_ADD
            p.atomic_eth = (wqe["raddr"], wqe["rkey"], wqe["swap_add"], wqe["compare"])
            span = 1
        if not hasattr(w, "resp_next"):
            w.resp_next = w.first_psn
            w.answered = False
            w.retrying = False
        retransmission = pk.psn_diff(psn, qp.sent_end) < 0
        qp.r["next_psn"] = pk.psn_add(psn, span)
        if not retransmission:
            qp.sent_end = qp.r["next_psn"]
        qp.cursor = None
        self._restart_timer(qp)
        self.transmit(p, qp)

    def rd_rewound(self, qp, psn):
        """A rewind that sends again the missing part of the first unanswered READ or atomic: later
        implicit NAKs for it wait for a response at its PSN."""
        w = self.rd_first_unanswered(qp)
        if w is not None and pk.psn_diff(psn, w.resp_next) <= 0:
            w.retrying = True

    def rd_first_unanswered(self, qp):
        for w in qp.outstanding:
            if self.is_rd(w) and not getattr(w, "answered", False) and hasattr(w, "resp_next"):
                return w
        return None

    def rd_implicit_nak(self, qp, w):
        """A response beyond the READ or atomic w, which still lacks its response at resp_next.
        Everything before that PSN is acknowledged, and the first such gap rewinds to it."""
        gap = w.resp_next
        self._retire(qp, pk.psn_add(gap, -1))
        if w.retrying:
            self._pump(qp)
            return
        w.retrying = True
        qp.nak_rewinds.append((gap, self._now()))
        self._retry(qp, gap)

    def rd_beyond(self, qp, psn, strict):
        """The unanswered READ or atomic that a response at psn lies beyond, or None."""
        w = self.rd_first_unanswered(qp)
        if w is None:
            return None
        ahead = pk.psn_diff(psn, w.resp_next)
        return w if ahead > 0 or (ahead == 0 and not strict) else None

    def rd_response(self, qp, p):
        """A READ response or an atomic ACK for the requester."""
        ahead = pk.psn_diff(p.psn, qp.r["una_psn"])
        top = qp.r["next_psn"] if self.timers else qp.sent_end
        if qp.c["svc"] != 0 or qp.state not in (3, 4) or not 0 <= ahead < pk.psn_diff(top, qp.r["una_psn"]):
            return
        w = self.rd_first_unanswered(qp)
        if w is None:
            return
        ahead = pk.psn_diff(p.psn, w.resp_next)
        if ahead < 0:
            return
        if ahead > 0:
            self.rd_implicit_nak(qp, w)
            return
        opcode = w.wqe["opcode"]
        if p.op == pk.ATOMIC_ACK:
            if opcode == W_READ:
                return
            entry = self.check_key(w.wqe["lkey"], w.wqe["laddr"], ATOMIC_BYTES, qp.c["pd"], RIGHT_LOCAL_WRITE)
            if entry is not None:
                self.vwrite(entry, w.wqe["laddr"], (p.atomic_ack & MASK64).to_bytes(ATOMIC_BYTES, "little"))
            w.answered = True
        else:
            if opcode != W_READ:
                return
            mtu = self.mtu_of(qp)
            index = pk.psn_diff(p.psn, w.first_psn)
            offset = index * mtu
            last = index == w.span - 1
            if len(p.payload) != (w.length - offset if last else mtu):
                return
            if p.payload:
                entry = self.check_key(w.wqe["lkey"], w.wqe["laddr"] + offset, len(p.payload), qp.c["pd"],
                                       RIGHT_LOCAL_WRITE)
                if entry is not None:
                    self.vwrite(entry, w.wqe["laddr"] + offset, p.payload)
            w.resp_next = pk.psn_add(p.psn, 1)
            w.answered = last
        w.retrying = False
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
                    return
                data = self.vread(entry, va, length)
            served = ServedRead(p.psn, va, rkey, length, data, self.mtu_of(qp), qp.s["msn"])
            # a response still queued from this PSN on may be dropped, because the requester asks for
            # everything behind the duplicate again
            qp.rd_owed = [o for o in getattr(qp, "rd_owed", []) if not (o[2] and pk.psn_diff(o[0], p.psn) >= 0)]
            self.rd_send_read(qp, served)
            return
        done = self.replay.get(qp.qpn, {}).get(p.psn)
        if done is not None:
            self.rd_send_atomic_ack(qp, p.psn, *done)

    @staticmethod
    def rd_owe(qp, first, last, read):
        """A response that every later ACK or NAK of the QP must follow on the link, kept as its
        first and last PSN. The wire checker takes an entry off when the last packet leaves."""
        qp.rd_owed = getattr(qp, "rd_owed", [])[-63:] + [(first, last, read)]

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
