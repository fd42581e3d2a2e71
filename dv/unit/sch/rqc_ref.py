"""Reference model of requester completion, written from doc/interface.rst ("Requester completion
and recovery"). It predicts, per QP, the retire requests, CQEs, errors, counts and context fields."""

from collections import deque
from dataclasses import dataclass, field

M = (1 << 24) - 1
TICK_MASK = (1 << 33) - 1
RC, UC, UD = 0, 1, 2
RESET, RTS, SQD, ERR = 0, 3, 4, 6
ACK, RNR, NAK = 0b000, 0b001, 0b011
KIND_ACK, KIND_NAK, KIND_RNR, KIND_TIMEOUT = 0, 1, 2, 3
ST_SUCCESS, ST_LOC_LEN, ST_LOC_QP_OP, ST_LOC_PROT, ST_BAD_RESP = 0, 1, 2, 4, 7
ST_REM_INV, ST_REM_ACCESS, ST_REM_OP, ST_RETRY_EXC, ST_RNR_EXC = 9, 10, 11, 12, 13
ERR_REMOTE_NAK, ERR_RETRY_EXC, ERR_RNR_EXC, ERR_LOCAL_OP, ERR_LOCAL_PROT, ERR_LOCAL_LEN = 1, 2, 3, 7, 8, 9
CNT_ACK_DROPS, CNT_TIMEOUTS, CNT_REWINDS, CNT_RNR_WAITS = 21, 22, 23, 24
READ, CMP_SWAP, FETCH_ADD = 5, 6, 7
RDAT = (READ, CMP_SWAP, FETCH_ADD)
NAK_STATUS = {1: ST_REM_INV, 2: ST_REM_ACCESS, 3: ST_REM_OP, 4: ST_REM_INV}
# IBA RNR NAK timer values in units of 10 us, and the same in ticks of 4.096 us rounded up
RNR_10US = [65536, 1, 2, 3, 4, 6, 8, 12, 16, 24, 32, 48, 64, 96, 128, 192, 256, 384, 512, 768,
            1024, 1536, 2048, 3072, 4096, 6144, 8192, 12288, 16384, 24576, 32768, 49152]
RNR_TICKS = [-(-v * 10000 // 4096) for v in RNR_10US]
WQE_CQE_OP = {0: 0, 1: 0, 2: 0, 3: 1, 4: 1, 5: 2, 6: 3, 7: 4, 8: 5}


def tick_after(a, b):
    d = (a - b) & TICK_MASK
    return d != 0 and d < 0x8000


def timeout_ticks(code):
    return 1 << code


def expiry_pack(tick, coarse):
    """expiry_tick of the requester bank: tick bits 25:0, or bit 26 and tick bits 32:7 rounded up."""
    if coarse:
        return 1 << 26 | (((tick + 127) >> 7) & ((1 << 26) - 1))
    return tick & ((1 << 26) - 1)


def expiry_after(expiry, t):
    """The packed expiry lies after tick t."""
    value = expiry & ((1 << 26) - 1)
    d = (value - ((t >> 7) if expiry >> 26 else t)) & ((1 << 26) - 1)
    return d != 0 and d < (1 << 25)


def before(a, b):
    """PSN a lies before b, across the wrap."""
    d = (b - a) & M
    return d != 0 and d < (1 << 23)


@dataclass
class Wqe:
    idx: int
    opcode: int
    signaled: int
    length: int
    last_psn: int
    laddr: int = 0
    lkey: int = 0
    first_psn: int | None = None
    write_failed: bool = False


@dataclass
class Outcome:
    retire: dict | None = None
    cqes: list = field(default_factory=list)
    err: int | None = None
    counts: dict = field(default_factory=dict)
    note: tuple | None = None
    retires: list = field(default_factory=list)
    writes: list = field(default_factory=list)
    wake: bool = False


class RefQp:
    def __init__(self, qpn, act_idx, una, nxt, wqes=(), state=RTS, svc=RC, sig_all=0, epoch=3,
                 retry=7, rnr_retry=7, timeout=0, active=1, send_cqn=None, mtu=1, pd=5, keys=None):
        self.qpn = qpn
        self.common = dict(state=state, svc=svc, sig_all=sig_all, epoch=epoch, mtu=mtu, pd=pd,
                           send_cqn=0x40 + qpn if send_cqn is None else send_cqn)
        self.keys = keys or {}
        self.req = dict(una_psn=una, next_psn=nxt, sq_ci=(wqes[0].idx if isinstance(wqes[0], Wqe) else wqes[0][0]) if wqes else 0, sq_pi=40,
                        active=active, act_idx=act_idx, sq_base=0x777, retry_init=retry,
                        retry_left=retry, rnr_retry_init=rnr_retry, rnr_retry_left=rnr_retry,
                        timeout=timeout, rnr_wait=0, timer_armed=0, expiry_tick=0,
                        implicit_nak=0)
        self.live_next = nxt
        # A retransmission in progress, and the PSN the QP had reached before its rewind. An
        # entry readmitted part way through the retransmission resumes it for the NAK rule alone.
        self.retx = 0
        self.retx_end = nxt
        self.resume = 0
        # An error NAK that the context holds until the QP's next entry has fetched its WQEs:
        # (PSN, code)
        self.held = None
        # The scheduler's WQE list was emptied for the entry's exit, so a walk finds no WQE
        self.drained = False
        # The last rewind went to an unanswered READ or atomic that starts at una_psn, and the
        # entry has sent nothing since
        self.landed = False
        self.wqes = deque(w if isinstance(w, Wqe) else Wqe(*w) for w in wqes)
        first = una
        for w in self.wqes:
            if w.first_psn is None:
                w.first_psn = first
            first = (w.last_psn + 1) & M

    # --- helpers
    def _cqe(self, w, status):
        return dict(cqn=self.common["send_cqn"], qpn=self.qpn, wqe_idx=w.idx,
                    opcode=WQE_CQE_OP[w.opcode], status=status, byte_len=w.length)

    def _retire(self, out, covered, answer=False):
        """Retire the WQEs at the head that covered() accepts, and return the last one."""
        last = None
        while self.wqes and covered(self.wqes[0].last_psn) and \
                (answer or self.wqes[0].opcode not in RDAT):
            w = last = self.wqes.popleft()
            self.req["sq_ci"] = (w.idx + 1) & 0xFFFF
            if w.signaled or self.common["sig_all"]:
                out.cqes.append(self._cqe(w, ST_SUCCESS))
        return last

    def _fail(self, out, status, cause):
        if self.wqes:
            w = self.wqes.popleft()
            self.req["sq_ci"] = (w.idx + 1) & 0xFFFF
            out.cqes.append(self._cqe(w, status))
        out.err = cause
        self.req["timer_armed"] = 0

    def _rewind(self, out, kind, psn, **extra):
        self.common["epoch"] = (self.common["epoch"] + 1) & 0xFF
        out.retire = dict(kind=kind, psn=psn, rewind=1, epoch=self.common["epoch"], **extra)
        out.note = (self.qpn, self.common["epoch"])

    def _state_ok(self):
        return self.common["svc"] == RC and self.common["state"] in (RTS, SQD)

    # --- events
    def response(self, syndrome, psn, now, held=False):
        """An ACK, NAK or RNR NAK at psn. With held it is the error NAK that the context held,
        taken on the held event of the entry the QP was admitted to."""
        out = Outcome()
        kind, code = syndrome >> 5, syndrome & 0x1F
        r = self.req
        una = r["una_psn"]
        self.before_counts = (r["retry_left"], r["rnr_retry_left"], r["rnr_wait"])
        nxt = self.live_next if r["active"] else una
        span = (nxt - una) & M
        # ACKs, sequence-error and RNR NAKs may reach everything sent before a rewind
        sent = nxt
        if r["active"] and self.retx and ((self.retx_end - nxt) & M) < (1 << 23):
            sent = self.retx_end
        if r["active"] and not r["rnr_wait"] and not r.get("timer_park", 0):
            wide = (sent - una) & M
        else:
            wide = span
        if kind not in (ACK, RNR, NAK):
            out.counts[CNT_ACK_DROPS] = 1
            return out
        seq = kind == NAK and code == 0
        if kind == ACK:
            offset = (psn - una + 1) & M
            taken = offset <= wide
        else:
            offset = (psn - una) & M
            taken = offset < (wide if seq or kind == RNR else span)
        # Error NAKs reach up to the highest PSN sent. Past the live send point of an entry the
        # walker counts the WQEs before the NAK as sent. A QP without an entry holds the NAK: it
        # has sent up to its resume point and the rest of a retransmission kept in act_idx.
        high = nxt
        if r["active"] and (self.retx or self.resume) and ((self.retx_end - nxt) & M) < (1 << 23):
            high = self.retx_end
        error = kind == NAK and not seq
        ahead = held or (error and not taken)
        if error and r["active"]:
            taken = held or offset < ((high - una) & M)
        out_span = (r["next_psn"] - una + r["act_idx"]) & M
        hold = error and not held and not r["active"] and self._state_ok() and \
            self.held is None and offset < out_span
        # An answer to a QP parked on its timer wakes it
        if r.get("timer_park") and not r["active"] and self._state_ok() and \
                ((psn - una) & M) < (1 << 23):
            r["timer_park"] = 0
            if ((psn - una + (kind == ACK)) & M) != 0:
                r["retry_left"], r["rnr_retry_left"] = r["retry_init"], r["rnr_retry_init"]
            taken = False
            out.wake = True
        if hold:
            self._hold(out, psn, code)
            return out
        rnr_armed = r["rnr_wait"] and expiry_after(r["expiry_tick"], now)
        repeat = seq and r["active"] and (self.retx or self.resume) and offset == 0
        if not self._state_ok() or not taken or (seq and rnr_armed and offset == 0) or repeat:
            out.counts[CNT_ACK_DROPS] = 1
            return out
        progress = offset != 0
        # una_psn sits at the READ or atomic of the gap, so an ACK with progress repeats it
        if kind == ACK and progress and r["implicit_nak"]:
            out.counts[CNT_ACK_DROPS] = 1
            return out
        landed = self.landed and r["active"]
        if progress or kind != ACK:
            self.landed = False
        if kind == ACK and progress and landed:
            # an implicit NAK for the READ or atomic at una_psn, found without the walk
            self._rewind(out, KIND_NAK, una, code=0)
            r["implicit_nak"], r["timer_armed"] = 1, 0
            out.counts[CNT_REWINDS] = 1
            self._land(una)
            return out
        if progress:
            r["retry_left"], r["rnr_retry_left"], r["rnr_wait"] = r["retry_init"], r["rnr_retry_init"], 0
        if kind == ACK:
            r["una_psn"] = (psn + 1) & M
            ahead = progress and offset > span
            if ahead:
                # past the retransmission's send point: a rewind to the PSN after the ACK
                self._rewind(out, KIND_NAK, (psn + 1) & M, code=0)
                self._retire(out, lambda last: ((psn - last) & M) < (1 << 23))
            elif progress:
                out.retire = dict(kind=KIND_ACK, psn=psn, rewind=0)
                self._retire(out, lambda last: ((psn - last) & M) < (1 << 23))
            if nxt == r["una_psn"]:
                r["timer_armed"] = 0
            elif progress:
                r["timer_armed"] = int(r["timeout"] != 0)
                r["expiry_tick"] = expiry_pack(now + timeout_ticks(r["timeout"]) + 1, r["timeout"] >= 25)
            if progress:
                resume = self._gap(una, lambda first: not before(psn, first))
                if resume is not None:
                    # The walker moves the rewind of an ACK past the send point back itself
                    self._implicit(out, una, resume, rewound=ahead)
                else:
                    if r["una_psn"] != una:
                        r["implicit_nak"] = 0
                    if ahead:
                        self._land(r["una_psn"])
            return out
        # After an implicit NAK a rewinding NAK goes back to the READ or atomic at una_psn
        rewind_psn = una if (r["implicit_nak"] or landed) and (seq or kind == RNR) else psn
        r["una_psn"] = rewind_psn
        if error and self.drained and not held:
            # The walk finds no WQE, so the NAK is held as for a QP without an entry
            out.retire = dict(kind=KIND_NAK, psn=psn, rewind=0, code=code, ahead=int(ahead))
            r["una_psn"] = una
            r["retry_left"], r["rnr_retry_left"], r["rnr_wait"] = self.before_counts
            self._hold(out, psn, code)
            return out
        r["timer_armed"] = 0
        self._retire(out, lambda last: last != psn and ((psn - last) & M) < (1 << 23))
        resume = self._gap(una, lambda first: before(first, psn))
        exhausted = (seq and r["retry_left"] == 0) or \
            (kind == RNR and r["rnr_retry_init"] != 7 and r["rnr_retry_left"] == 0)
        # An error NAK from after a READ's first PSN to its last replaces one of its responses
        cut = kind == NAK and not seq and resume is not None and self.wqes[0].opcode == READ and \
            not before(self.wqes[0].last_psn, psn)
        if cut:
            out.retire = dict(kind=KIND_NAK, psn=psn, rewind=0, code=code, ahead=int(ahead))
            out.retires.append(dict(kind=KIND_NAK, psn=psn, rewind=0, code=code, exhausted=1,
                                    ahead=int(ahead)))
            if r["una_psn"] != una:
                r["implicit_nak"] = 0
            self._fail(out, NAK_STATUS.get(code, ST_REM_OP), ERR_REMOTE_NAK)
            return out
        if resume is not None and (seq or kind == RNR) and not exhausted:
            # The rewind goes back to the READ or atomic instead of psn
            r["implicit_nak"] = 1
        elif resume is not None and not exhausted:
            out.retire = dict(kind=KIND_NAK, psn=psn, rewind=0, code=code, ahead=int(ahead))
            self._implicit(out, una, resume, again=held)
            return out
        elif not seq and kind != RNR and r["una_psn"] != una:
            r["implicit_nak"] = 0
        if seq:
            if r["retry_left"] == 0:
                out.retire = dict(kind=KIND_NAK, psn=rewind_psn, rewind=0)
                self._fail(out, ST_RETRY_EXC, ERR_RETRY_EXC)
            else:
                r["retry_left"] -= 1
                self._rewind(out, KIND_NAK, rewind_psn, code=0)
                out.counts[CNT_REWINDS] = 1
        elif kind == NAK:
            out.retire = dict(kind=KIND_NAK, psn=psn, rewind=0, code=code, ahead=int(ahead))
            self._fail(out, NAK_STATUS.get(code, ST_REM_OP), ERR_REMOTE_NAK)
        else:
            unlimited = r["rnr_retry_init"] == 7
            if not unlimited and r["rnr_retry_left"] == 0:
                out.retire = dict(kind=KIND_NAK, psn=rewind_psn, rewind=0)
                self._fail(out, ST_RNR_EXC, ERR_RNR_EXC)
            else:
                if not unlimited:
                    r["rnr_retry_left"] -= 1
                wake = (now + RNR_TICKS[code]) & TICK_MASK
                r["rnr_wait"], r["expiry_tick"] = 1, expiry_pack(wake, False)
                self._rewind(out, KIND_RNR, rewind_psn, park=1, wake_tick=wake)
                out.counts[CNT_RNR_WAITS] = 1
        if resume is not None and out.retire and out.retire.get("rewind"):
            r["una_psn"] = resume
        elif out.retire and out.retire.get("rewind"):
            self._land(rewind_psn)
        return out

    def _hold(self, out, psn, code):
        """Keep an error NAK in the context. A QP in an RNR wait is woken at once."""
        r = self.req
        if self.held is None:
            self.held = (psn, {ST_REM_INV: 1, ST_REM_ACCESS: 2}.get(NAK_STATUS.get(code, ST_REM_OP), 3))
            r["next_psn"] = psn
        r["send_offset"] = (r.get("send_offset", 0) & ~3) | self.held[1]
        if r["rnr_wait"] and not out.wake:
            out.wake = True

    def held_event(self, act_idx, now=0):
        """The held event of the entry the QP has been admitted to: the held NAK is taken with
        the walker counting every WQE before it as sent."""
        r = self.req
        if self.held is None or not r["active"] or r["act_idx"] != act_idx or not self._state_ok():
            return Outcome()
        psn, cls = self.held
        self.held = None
        r["send_offset"] = r.get("send_offset", 0) & ~3
        r["next_psn"] = r["una_psn"]
        return self.response(NAK << 5 | cls, psn, now, held=True)

    def _land(self, psn):
        """A rewind that the walker left at psn lands on a READ or atomic starting there."""
        self.landed = False
        if self.wqes and self.wqes[0].opcode in RDAT and self.wqes[0].first_psn == psn:
            self.landed = True

    # --- implicit NAK
    def _gap(self, una_old, limit_ok):
        """The unanswered READ or atomic at the head, if limit_ok(its first PSN), and where it
        resumes: its first PSN, or una_psn if the READ is part answered."""
        if not self.wqes or self.wqes[0].opcode not in RDAT:
            return None
        w = self.wqes[0]
        if not limit_ok(w.first_psn):
            return None
        return una_old if not before(una_old, w.first_psn) else w.first_psn

    def _implicit(self, out, una_old, resume, rewound=False, again=False):
        """Rewind to the READ or atomic, once per gap. Returns whether it rewound. Progress, with
        its reload of the retry counts, is only what the WQEs before the READ or atomic give. With
        rewound the event's own rewind request has gone back to the READ or atomic already. With
        again it rewinds even for the same gap, because the entry has sent nothing since."""
        r = self.req
        if resume != una_old:
            r["retry_left"], r["rnr_retry_left"], r["rnr_wait"] = \
                r["retry_init"], r["rnr_retry_init"], 0
        else:
            r["retry_left"], r["rnr_retry_left"], r["rnr_wait"] = self.before_counts
        if r["implicit_nak"] and resume == una_old and not again:
            r["una_psn"] = una_old
            out.counts[CNT_ACK_DROPS] = out.counts.get(CNT_ACK_DROPS, 0) + 1
            return False
        r["una_psn"], r["implicit_nak"], r["timer_armed"] = resume, 1, 0
        if not rewound:
            self.common["epoch"] = (self.common["epoch"] + 1) & 0xFF
            out.retires.append(dict(kind=KIND_NAK, psn=resume, rewind=1, code=0,
                                    epoch=self.common["epoch"]))
            out.note = (self.qpn, self.common["epoch"])
        out.counts[CNT_REWINDS] = out.counts.get(CNT_REWINDS, 0) + 1
        return True

    def read_response(self, psn, atomic, last, payload=b"", orig=0, now=0, write_fails=False):
        """A READ response (atomic=False) or atomic ACK at psn. Returns the outcome with the
        host writes it makes, as (address, bytes). With write_fails the host fails the write, and
        the WQE completes with a local protection error once its last response is placed."""
        out = Outcome()
        r = self.req
        una = r["una_psn"]
        self.before_counts = (r["retry_left"], r["rnr_retry_left"], r["rnr_wait"])
        nxt = self.live_next if r["active"] else una
        if not self._state_ok() or ((psn - una) & M) >= ((nxt - una) & M):
            out.counts[CNT_ACK_DROPS] = 1
            return out
        out.retires.append(dict(kind=KIND_ACK, psn=(psn - 1) & M, rewind=0, peek=1))
        self.landed = False
        retired = self._retire(out, lambda last_psn: not before(psn, last_psn) and last_psn != psn)
        if not self.wqes or self.wqes[0].opcode not in RDAT:
            return self._dropped(out, retired, nxt, now)
        w = self.wqes[0]
        resume = una if not before(una, w.first_psn) else w.first_psn
        if before(resume, psn):
            self._implicit(out, una, resume)
            return out
        op_ok = (w.opcode in (CMP_SWAP, FETCH_ADD)) if atomic else w.opcode == READ
        if not op_ok or bool(last) != (w.last_psn == psn):
            return self._dropped(out, retired, nxt, now)
        r["una_psn"], r["implicit_nak"] = (psn + 1) & M, 0
        r["retry_left"], r["rnr_retry_left"], r["rnr_wait"] = r["retry_init"], r["rnr_retry_init"], 0
        if nxt == r["una_psn"]:
            r["timer_armed"] = 0
        else:
            r["timer_armed"] = int(r["timeout"] != 0)
            r["expiry_tick"] = expiry_pack(now + timeout_ticks(r["timeout"]) + 1, r["timeout"] >= 25)
        mtu = 128 << self.common["mtu"]
        offset = ((psn - w.first_psn) & M) * mtu
        size = 8 if atomic else len(payload)
        # A First or Middle response carries one MTU, a Last or Only one ends the READ exactly
        if not atomic and (offset + size != w.length if last else size != mtu):
            return self._local_fail(out, w, ST_BAD_RESP, ERR_LOCAL_LEN)
        va = w.laddr + offset
        if size:
            key = self.keys.get(w.lkey)
            if key is None or not (key[0] <= va and va + size <= key[0] + key[1]) or \
                    (atomic and va % 8):
                return self._local_fail(out, w, ST_LOC_PROT, ERR_LOCAL_PROT)
            data = orig.to_bytes(8, "little") if atomic else payload
            if write_fails:
                w.write_failed = True
            else:
                out.writes.append((key[2] + va - key[0], data))
        if last and w.write_failed:
            return self._local_fail(out, w, ST_LOC_PROT, ERR_LOCAL_PROT)
        if last:
            out.retires.append(dict(kind=KIND_ACK, psn=psn, rewind=0, answer=1))
            self._retire(out, lambda last_psn: last_psn == psn, answer=True)
        return out

    def _dropped(self, out, retired, nxt, now):
        """A response that the checks drop. WQEs that its walk has already retired move una_psn
        past them, as an ACK of the last one would."""
        out.counts[CNT_ACK_DROPS] = 1
        if retired is not None:
            r = self.req
            r["una_psn"], r["implicit_nak"] = (retired.last_psn + 1) & M, 0
            r["retry_left"], r["rnr_retry_left"], r["rnr_wait"] = r["retry_init"], r["rnr_retry_init"], 0
            if nxt == r["una_psn"]:
                r["timer_armed"] = 0
            else:
                r["timer_armed"] = int(r["timeout"] != 0)
                r["expiry_tick"] = (now + timeout_ticks(r["timeout"]) + 1) & TICK_MASK
        return out

    def _local_fail(self, out, w, status, cause):
        out.retires.append(dict(kind=KIND_NAK, psn=w.first_psn, rewind=0))
        self.wqes.popleft()
        self.req["sq_ci"] = (w.idx + 1) & 0xFFFF
        out.cqes.append(self._cqe(w, status))
        out.err = cause
        return out

    def timeout(self):
        """A timer check that finds the expiry reached."""
        out = Outcome()
        r = self.req
        r["timer_armed"] = 0
        if r["retry_left"] and self.wqes and self.wqes[0].opcode in RDAT and \
                before(self.wqes[0].first_psn, r["una_psn"]):
            r["implicit_nak"] = 1
        if r["retry_left"] == 0:
            out.retire = dict(kind=KIND_NAK, psn=r["una_psn"], rewind=0)
            self._fail(out, ST_RETRY_EXC, ERR_RETRY_EXC)
        else:
            r["retry_left"] -= 1
            self._rewind(out, KIND_TIMEOUT, r["una_psn"])
            self._land(r["una_psn"])
            out.counts[CNT_TIMEOUTS] = 1
            out.counts[CNT_REWINDS] = 1
        return out

    def completion(self, sq_idx, opcode, signaled, length, status):
        out = Outcome()
        if self.common["state"] in (RESET, ERR):
            return out
        # a WQE that sq_ci has passed has completed already
        if 0 < (self.req["sq_ci"] - sq_idx) & 0xFFFF <= 0x8000:
            return out
        self.req["sq_ci"] = (sq_idx + 1) & 0xFFFF
        if status != ST_SUCCESS or signaled or self.common["sig_all"]:
            out.cqes.append(self._cqe(Wqe(sq_idx, opcode, signaled, length, 0), status))
        if status != ST_SUCCESS:
            out.err = {ST_LOC_LEN: ERR_LOCAL_LEN, ST_LOC_PROT: ERR_LOCAL_PROT}.get(status, ERR_LOCAL_OP)
        return out
