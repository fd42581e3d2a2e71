"""Checks: each link packet against the shadow model, CQEs and memory against intent and model."""

import bisect

from model import packet as pk
from model.endpoint import CQE_OPCODE, CQE_RECV, CQE_RECV_WRITE_IMM, CQE_SEND, CQE_WRITE, SVC_RC, SVC_UD
from model.endpoint import CLOCK_NS, MAX_TIMEOUT_CODE, W_SEND, W_SEND_IMM, W_SEND_INV, W_WRITE, W_WRITE_IMM
from model.read_atomic import ACK_SYNDROME, READ_RESPONSE_OPS, W_CMP_SWAP, W_FETCH_ADD, W_READ, packets_of

CQE_FIELDS = ("opcode", "status", "imm_valid", "inv_valid", "is_recv", "solicited", "grh", "qpn", "wqe_idx",
              "byte_len", "imm_inv")
UD_FIELDS = ("src_qp", "slid", "sl", "pkey_index")
ERROR_CQE_FIELDS = ("opcode", "status", "qpn", "wqe_idx", "is_recv")
ST_REM_INV_REQ = 9
COMPARED_COUNTERS = ("CntRxPackets", "CntDropIcrc", "CntDropLinkBad", "CntDropHeader", "CntDropDlid",
                     "CntDropDgid", "CntDropPkey", "CntDropQkey", "CntDropQpState", "CntDropOpcode",
                     "CntDropDestQp", "CntDropUnsupported", "CntDupRequests", "CntSeqNaks", "CntRnrNaks")
PACKET_FIELDS = ("opcode", "psn", "dest_qp", "pkey", "dlid", "slid", "sl", "vl", "se", "ack_req",
                 "pad_cnt", "payload", "reth", "deth", "imm", "ieth", "tver", "lver", "mig", "atomic_eth")


# How long a NAK may take to show as a rewind on the wire, and an ACK to reach the engine after
# its shadow took it
REWIND_AGE_NS = 100_000.0
ACK_FLIGHT_NS = 20_000.0
# How long a request may wait in the builder between the timer's restart and its first beat
TIMER_START_SLACK_NS = 10_000.0
# A QP parks on its transport timer after eight full idle periods of 1,024 cycles at the least
PARK_IDLE_NS = 8 * 1024 * CLOCK_NS

# Request opcodes of a send WQE by its packet's place in the message: only, first, middle, last
MESSAGE_OPCODES = {
    W_SEND: (pk.SEND_ONLY, pk.SEND_FIRST, pk.SEND_MIDDLE, pk.SEND_LAST),
    W_SEND_IMM: (pk.SEND_ONLY_IMM, pk.SEND_FIRST, pk.SEND_MIDDLE, pk.SEND_LAST_IMM),
    W_SEND_INV: (pk.SEND_ONLY_INV, pk.SEND_FIRST, pk.SEND_MIDDLE, pk.SEND_LAST_INV),
    W_WRITE: (pk.WRITE_ONLY, pk.WRITE_FIRST, pk.WRITE_MIDDLE, pk.WRITE_LAST),
    W_WRITE_IMM: (pk.WRITE_ONLY_IMM, pk.WRITE_FIRST, pk.WRITE_MIDDLE, pk.WRITE_LAST_IMM),
}
OP_NAMES = {W_SEND: "SEND", W_SEND_IMM: "SEND with immediate", W_SEND_INV: "SEND with invalidate",
            W_WRITE: "WRITE", W_WRITE_IMM: "WRITE with immediate", W_READ: "READ",
            W_CMP_SWAP: "compare-and-swap", W_FETCH_ADD: "fetch-and-add"}


class Problems(list):
    def add(self, text):
        if len(self) < 200:
            self.append(text)


class WireChecker:
    """Every packet an endpoint sends, checked against its shadow model when there is one."""

    def __init__(self, name, shadow, problems):
        self.name = name
        self.shadow = shadow
        self.problems = problems
        self.count = 0
        self.requests = 0
        self.acks = 0
        self.loose_qps = set()  # destination QPs whose request payload the specification leaves open
        self.loose_acks = set()  # destination QPs whose ACKs the shadow cannot judge for a while
        self.psn_free_qps = set()  # UC and UD destination QPs whose PSNs the specification leaves open
        self.spoiled_qps = set()  # destination QPs whose requests may carry a spoiled ICRC
        self.driver = None  # software of the sending side, whose send queues own the PSNs
        self.by_remote = {}
        self.by_remote_key = None
        self.start_slack_ns = TIMER_START_SLACK_NS

    def expected_request(self, p):
        return self.shadow.sent_index.get((p.dest_qp, p.psn, p.deth[1] if p.deth else None))

    def check(self, data, left_ns=None, presented_ns=None):
        """Returns the (opcode, psn, pkey, dest_qp) that the model gives for the packet.

        presented_ns is when the engine first offered the packet on its transmit stream."""
        self.count += 1
        try:
            p = pk.decode(data)
        except pk.DecodeError as exc:
            self.problems.add(f"{self.name} sent an undecodable packet: {exc}")
            return None
        # a request whose payload read failed leaves with a bad ICRC, as the model's does
        spoiled = self.shadow is not None and p.op not in pk.RESPONSE_OPS and \
            getattr(self.expected_request(p), "spoiled", False)
        if not p.icrc_ok and not spoiled and p.dest_qp not in self.spoiled_qps:
            self.problems.add(f"{self.name} sent a bad ICRC: opcode {p.opcode:#x} psn {p.psn}")
        errs = pk.header_errors(p)
        if errs:
            self.problems.add(f"{self.name} sent header errors {errs}: opcode {p.opcode:#x} psn {p.psn}")
        if p.vl != 0 or p.mig != 0:
            self.problems.add(f"{self.name} sent VL {p.vl} M {p.mig}")
        if (len(p.payload) + p.pad_cnt) % 4 or p.pad_cnt > 3 or any(p.raw[-4 - p.pad_cnt:-4]):
            self.problems.add(f"{self.name} sent bad padding on psn {p.psn}")
        model = (p.opcode, p.psn, p.pkey, p.dest_qp)
        if self.shadow is None:
            return model
        if p.op in pk.RESPONSE_OPS:
            self.acks += 1
            self.check_ack(p)
            return model
        self.requests += 1
        self.check_owner(p, left_ns if presented_ns is None else presented_ns)
        self.follow_requester(p, left_ns)
        q = self.expected_request(p)
        psn_free = p.dest_qp in self.psn_free_qps
        if psn_free and (q is None or q.opcode != p.opcode or q.payload != p.payload):
            # a PSN the model gave to another packet, such as one of a failed UC message
            q = next((s for s in reversed(self.shadow.sent) if s.dest_qp == p.dest_qp and s.opcode == p.opcode
                      and s.payload == p.payload), q)
        if q is None:
            self.problems.add(f"{self.name} sent a request the model never made: qp {p.dest_qp:#x} psn {p.psn} "
                              f"opcode {p.opcode:#x}")
            return model
        for name in PACKET_FIELDS:
            if name == "payload" and (p.dest_qp in self.loose_qps or spoiled):
                continue
            if name == "psn" and p.dest_qp in self.psn_free_qps:
                continue
            got, exp = getattr(p, name), getattr(q, name)
            if name == "pad_cnt":
                exp = (-len(q.payload)) & 3
            if got != exp:
                if name == "payload":
                    got, exp = f"{len(got)} B {got[:16].hex()}", f"{len(exp)} B {exp[:16].hex()}"
                self.problems.add(f"{self.name} psn {p.psn} qp {p.dest_qp:#x}: {name} {got} expected {exp}")
        if (p.grh is None) != (q.grh is None):
            self.problems.add(f"{self.name} psn {p.psn}: GRH presence differs")
        elif p.grh is not None:
            for name in ("tclass", "flow_label", "hop_limit", "sgid", "dgid", "next_hdr", "ipver"):
                if p.grh[name] != q.grh[name]:
                    self.problems.add(f"{self.name} psn {p.psn}: GRH {name} {p.grh[name]:#x} expected {q.grh[name]:#x}")
        return (q.opcode, p.psn if psn_free else q.psn, q.pkey, q.dest_qp)

    def sender_qp(self, dest_qp):
        driver = self.driver
        key = (id(driver), driver.qp_creates)
        if key != self.by_remote_key:
            self.by_remote_key = key
            self.by_remote = {driver.qp_common[qp.qpn]["remote_qpn"]: qp for qp in driver.qps.values()
                              if qp.svc == SVC_RC}
        return self.by_remote.get(dest_qp)

    def check_owner(self, p, presented_ns):
        """An RC request must be the packet at its PSN of the send WQE that owns the PSN, with the
        bytes its buffer held when it was posted, and must not leave once that WQE is retired."""
        if self.driver is None or p.service != pk.RC:
            return
        qp = self.sender_qp(p.dest_qp)
        if qp is None or not qp.ledger:
            return
        where = f"{self.name} QP {qp.qpn} psn {p.psn:#x} (opcode {p.opcode:#x})"
        pos = (p.psn - qp.ledger[0].first_psn) & pk.PSN_MASK
        i = bisect.bisect_right(qp.ledger, pos, key=lambda e: e.seq) - 1
        while i >= 0 and not qp.ledger[i].span:
            i -= 1
        if i < 0 or pos >= qp.ledger[i].seq + qp.ledger[i].span:
            self.problems.add(f"{where}: no posted WQE owns the PSN (PSNs {qp.ledger[0].first_psn:#x} to "
                              f"{pk.psn_add(qp.ledger_psn, -1):#x} are posted)")
            return
        e = qp.ledger[i]
        k = pos - e.seq
        what = f"{where}: WQE {e.idx} ({OP_NAMES.get(e.op, e.op)}, first psn {e.first_psn:#x}, packet {k} of {e.span})"
        if e.retired_ns is not None and presented_ns is not None and presented_ns > e.retired_ns:
            self.problems.add(f"{what} left at {presented_ns:.0f} ns, after the CQE of WQE {e.retired_by} was "
                              f"written at {e.retired_ns:.0f} ns")
        expected = self.owner_fields(e, k)
        seen = dict(opcode=p.opcode, reth=p.reth, atomic_eth=p.atomic_eth, imm=p.imm, ieth=p.ieth)
        for name, exp in expected.items():
            if name == "payload" or seen[name] == exp:
                continue
            self.problems.add(f"{what}: {name} expected {_shown(name, exp)}, seen {_shown(name, seen[name])}")
        exp = expected.get("payload", b"")
        loose = p.dest_qp in self.loose_qps or not p.icrc_ok or exp is None
        if p.payload != exp and not loose:
            self.problems.add(f"{what}: payload expected {len(exp)} B at byte {k * e.mtu} of the buffer as posted, "
                              f"seen {len(p.payload)} B ({_first_diff(p.payload, exp)})")

    @staticmethod
    def owner_fields(e, k):
        """The fields of packet k of the WQE in ledger entry e, from the WQE alone."""
        if e.op == W_READ:
            return dict(opcode=pk.READ_REQUEST, reth=((e.raddr + k * e.mtu) & ((1 << 64) - 1), e.rkey,
                                                      e.length - k * e.mtu), atomic_eth=None, payload=b"")
        if e.op in (W_CMP_SWAP, W_FETCH_ADD):
            return dict(opcode=pk.CMP_SWAP if e.op == W_CMP_SWAP else pk.FETCH_ADD, reth=None,
                        atomic_eth=(e.raddr, e.rkey, e.swap_add, e.compare), payload=b"")
        only, first, middle, last = MESSAGE_OPCODES[e.op]
        opcode = only if e.span == 1 else first if k == 0 else last if k == e.span - 1 else middle
        payload = None if e.data is None else e.data[k * e.mtu:(k + 1) * e.mtu]
        fields = dict(opcode=opcode, reth=(e.raddr, e.rkey, e.length) if opcode in pk.RETH_OPS else None,
                      atomic_eth=None, payload=payload)
        fields["imm"] = e.imm if opcode in pk.IMM_OPS else None
        fields["ieth"] = e.imm if opcode in pk.IETH_OPS else None
        return fields

    def follow_requester(self, p, left_ns):
        """Follow the engine's rewinds. A request behind the engine's own send point is a rewind:
        one that a NAK explains, or else a transport timeout, which the shadow model is told of
        because it keeps no time. Otherwise the QP's requests follow in PSN order. The first
        request after an RNR NAK must wait out its delay."""
        if p.service != pk.RC or self.shadow.timers:
            return
        qp = next((q for q in self.shadow.qps.values() if q.c["remote_qpn"] == p.dest_qp and q.c["svc"] == SVC_RC),
                  None)
        if qp is None:
            return
        if (qp.engine_next is not None and pk.psn_diff(p.psn, qp.engine_next) > 0
                and pk.psn_diff(p.psn, qp.r["una_psn"]) > 0):
            # only an ACK past the send point may move it forward, and never beyond una_psn
            self.problems.add(f"{self.name} QP {qp.qpn} sent psn {p.psn} after {pk.psn_add(qp.engine_next, -1)}, "
                              f"skipping packets not yet acknowledged (una {qp.r['una_psn']})")
        now = self.shadow.sim.now()
        qp.nak_rewinds = [(n, t) for n, t in qp.nak_rewinds if now - t < REWIND_AGE_NS]
        qp.repeat_naks = [(n, t) for n, t in qp.repeat_naks if now - t < REWIND_AGE_NS]
        if qp.engine_next is not None and pk.psn_diff(p.psn, qp.engine_next) < 0:
            # The shadow takes each response before its engine does, so the engine may still be
            # rewinding to an una_psn that a later ACK has moved on.
            recent = {u for u, t, _ in qp.una_history if now - t < ACK_FLIGHT_NS} | {qp.r["una_psn"]}
            naks = [entry for entry in qp.nak_rewinds if entry[0] == p.psn]
            if naks:
                qp.nak_rewinds.remove(naks[0])
            elif self.shadow.retake_repeat_nak(qp, p.psn):
                pass
            elif qp.rnr_wait and p.psn == qp.r["una_psn"]:
                # the end of an RNR wait, whose delay engine_sent checks below
                pass
            elif self.woken_from_park(qp, p.psn, left_ns):
                pass
            elif p.psn in recent:
                self.check_timeout_wait(qp, p.psn, left_ns)
                self.shadow.timeout(qp.qpn)
            else:
                self.problems.add(f"{self.name} QP {qp.qpn} went back to psn {p.psn} from {qp.engine_next} with no NAK "
                                  f"or timeout to explain it (una {qp.r['una_psn']})")
        span = packets_of(p.reth[2], 1 << (qp.c["mtu"] + 7)) if p.op == pk.READ_REQUEST else 1
        qp.engine_next = pk.psn_add(p.psn, span)
        # a model engine's timer restarts when it makes the packet, which may be well before the
        # packet's turn on a busy link
        qp.engine_last_request_ns = left_ns if left_ns is None else min(left_ns, now)
        # The engine restarts the timer when the builder takes the packet, and the builder's
        # request queue may hold it for long under load. The shadow made the same packet no later
        # than the engine could hand it over, unless the shadow has rewound since.
        made = getattr(self.expected_request(p), "made_ns", None)
        if made is not None and qp.rewound_ns is not None and made < qp.rewound_ns:
            made = None
        floors = [t for t in (qp.engine_last_request_ns, made) if t is not None]
        qp.timer_floor_ns = min(floors) if floors else None
        wait = self.shadow.engine_sent(qp, p.psn, left_ns)
        if wait is not None and wait[0] < wait[1]:
            self.problems.add(f"{self.name} QP {qp.qpn} resent psn {p.psn} {wait[0]:.0f} ns after an RNR NAK, "
                              f"before its delay of at least {wait[1]:.0f} ns")

    def woken_from_park(self, qp, psn, left_ns):
        """A QP parked on its transport timer is woken by an ACK or NAK at or after its una_psn and
        then sends from that una_psn once it is admitted again, which may take a while when every
        active entry is busy. The engine drops such a response, while the shadow took it, so the
        resend goes back to an una_psn that the response moved on. A response that reaches the QP
        after the park was decided but before the scheduler rewound it, and that lies inside the
        range sent, is applied as on an active QP and wakes it too, so the resend starts at the
        una_psn that the response moved to. Either way the QP sent nothing in between. It is
        explained only when the QP could have parked: its timer ran with retries left, it had no
        READ or atomic outstanding, and it had sent nothing for eight idle periods before the
        response reached it."""
        last = qp.engine_last_request_ns
        if last is None or left_ns is None or not min(qp.r["timeout"], MAX_TIMEOUT_CODE):
            return False
        idle_from = last - self.start_slack_ns
        afters = [u for u, _, _ in qp.una_history[1:]] + [qp.r["una_psn"]]
        wakes = [(t, retry_left, u != psn) for (u, t, retry_left), after in zip(qp.una_history, afters)
                 if psn in (u, after) and t + ACK_FLIGHT_NS >= idle_from + PARK_IDLE_NS]
        if not wakes or left_ns < idle_from + PARK_IDLE_NS:
            return False
        woken_at, retry_left, applied = wakes[-1]
        if not retry_left:
            return False
        if any(self.shadow.is_rd(w) and pk.psn_diff(w.first_psn, qp.engine_next) < 0 for w in qp.outstanding):
            return False

        # The engine dropped the responses that followed the waking one until the resend, a NAK
        # among them, so their rewinds are not looked for. It dropped the waking one as well,
        # unless it was applied before the rewind.
        absorbed = [entry for entry in qp.nak_rewinds if entry[1] >= woken_at]
        for entry in absorbed:
            qp.nak_rewinds.remove(entry)
        dropped = sum(1 for _, t, _ in qp.una_history if t > woken_at or (t == woken_at and not applied))
        self.shadow.park_wake(qp.qpn, bool(absorbed), dropped)
        return True

    def check_timeout_wait(self, qp, psn, left_ns):
        """A step back that only a transport timeout explains must come no sooner than the QP's
        ACK timeout after the last request the engine sent. The timer restarted when that request
        was handed to the builder, which may be some time before it left: no later than when it
        left, less the slack, and no earlier than when the shadow made the same packet, which it
        does as soon as the WQE is posted or the QP rewound."""
        code = min(qp.r["timeout"], MAX_TIMEOUT_CODE)
        if not code:
            self.problems.add(f"{self.name} QP {qp.qpn} went back to psn {psn} with its transport timer off and no "
                              f"NAK to explain it")
            return
        last = qp.timer_floor_ns
        if last is None or left_ns is None:
            return
        # The engine had also taken the response that moved its una_psn to psn, and that restarted
        # or stopped the timer.
        afters = [u for u, _, _ in qp.una_history[1:]] + [qp.r["una_psn"]]
        last = max([last] + [t for (_, t, _), after in zip(qp.una_history, afters) if after == psn])
        tick = self.shadow.tick_ns()
        least = ((1 << code) - 1) * tick - self.start_slack_ns
        if left_ns - last < least:
            self.problems.add(f"{self.name} QP {qp.qpn} went back to psn {psn} {left_ns - last:.0f} ns after its last "
                              f"request could have restarted the timer, too soon for a timeout of code {code} (at "
                              f"least {least:.0f} ns) and with no NAK to explain it")

    def check_ack(self, p):
        if p.dest_qp in self.loose_acks:
            return
        qp = next((q for q in self.shadow.qps.values() if q.c["remote_qpn"] == p.dest_qp and q.c["svc"] == SVC_RC),
                  None)
        if qp is None:
            self.problems.add(f"{self.name} sent a response to unknown QP {p.dest_qp:#x}")
            return
        if p.op in READ_RESPONSE_OPS or p.op == pk.ATOMIC_ACK:
            self.check_rd_response(qp, p)
            return
        if p.op != pk.ACKNOWLEDGE:
            self.problems.add(f"{self.name} sent response opcode {p.opcode:#x}")
            return
        qp.acks_seen[p.psn] = qp.acks_seen.get(p.psn, 0) + 1
        owed = []
        for o in getattr(qp, "rd_owed", []):
            if pk.psn_diff(p.psn, o.last) < 0:
                continue
            if not o.holds and o.after is not None and p.psn == o.after:
                o.spare -= 1
            if o.holds or (o.after is not None and (pk.psn_diff(p.psn, o.after) > 0 or o.spare < 0)):
                owed.append(o.last)
        if owed:
            self.problems.add(f"{self.name} QP {qp.qpn} sent an ACK or NAK at psn {p.psn} before the response "
                              f"ending at psn {owed[0]}")
        syndrome, msn = p.aeth
        kind = syndrome >> 5
        ahead = pk.psn_diff(p.psn, qp.s["epsn"])
        if kind == pk.AETH_ACK:
            if syndrome & 0x1F != pk.CREDIT_INVALID:
                self.problems.add(f"{self.name} ACK credit field {syndrome & 0x1F:#x}")
            if ahead >= 0:
                self.problems.add(f"{self.name} ACKed psn {p.psn} before the model received it (epsn {qp.s['epsn']})")
            elif p.psn in qp.msn_after and msn not in (qp.msn_after[p.psn], qp.s["msn"]):
                self.problems.add(f"{self.name} ACK psn {p.psn} msn {msn}, model msn {qp.msn_after[p.psn]}")
        elif kind == pk.AETH_NAK and syndrome & 0x1F == pk.NAK_PSN_SEQ:
            if ahead > 0:
                self.problems.add(f"{self.name} sequence NAK psn {p.psn} ahead of epsn {qp.s['epsn']}")
        elif kind == pk.AETH_RNR:
            if syndrome & 0x1F != qp.c["min_rnr_timer"]:
                self.problems.add(f"{self.name} RNR NAK timer {syndrome & 0x1F} expected {qp.c['min_rnr_timer']}")
        elif kind == pk.AETH_NAK:
            # an error NAK's PSN depends on where the engine's checks fell, so only its kind is matched
            if not any(s.op == pk.ACKNOWLEDGE and s.dest_qp == p.dest_qp and s.aeth[0] == syndrome
                       for s in self.shadow.sent):
                self.problems.add(f"{self.name} sent NAK syndrome {syndrome:#x} psn {p.psn}, the model sent none")
        else:
            self.problems.add(f"{self.name} sent AETH syndrome {syndrome:#x} psn {p.psn}")


    def check_rd_response(self, qp, p):
        """A READ response packet must be the packet at its PSN of a READ that the responder model
        executed (a duplicate restarts at its own PSN, so either answer may come), and an atomic ACK
        must carry the original value of the atomic's one execution."""
        owed = getattr(qp, "rd_owed", [])
        ended = [o for o in owed if o.last == p.psn]
        if p.op == pk.ATOMIC_ACK:
            done = self.shadow.replay.get(qp.qpn, {}).get(p.psn)
            if done is None:
                self.problems.add(f"{self.name} QP {qp.qpn} sent an atomic ACK at psn {p.psn} for no atomic executed")
            elif p.atomic_ack != done[0] or p.aeth[0] != ACK_SYNDROME or p.aeth[1] != done[1]:
                self.problems.add(f"{self.name} QP {qp.qpn} atomic ACK psn {p.psn}: value {p.atomic_ack:#x} AETH "
                                  f"{p.aeth}, model {done[0]:#x} ({ACK_SYNDROME:#x}, {done[1]})")
            for o in ended:
                owed.remove(o)
            return
        found = None
        for served in reversed(getattr(qp, "served_reads", [])):
            if not served.holds(p.psn):
                continue
            index = pk.psn_diff(p.psn, served.psn)
            aeth_ok = p.aeth is None if served.opcode(index) == pk.READ_RESP_MIDDLE else (
                p.aeth is not None and p.aeth[0] == ACK_SYNDROME and p.aeth[1] == served.msn)
            if p.op == served.opcode(index) and p.payload == served.chunk(index) and aeth_ok:
                found = served
                break
        if found is None:
            self.problems.add(f"{self.name} QP {qp.qpn} sent READ response opcode {p.opcode:#x} psn {p.psn} "
                              f"({len(p.payload)} B, AETH {p.aeth}) that no READ the model executed explains")
            return
        for o in owed:
            if o.read and 0 <= pk.psn_diff(p.psn, o.first) <= pk.psn_diff(o.last, o.first):
                o.holds = True
        if p.op in (pk.READ_RESP_LAST, pk.READ_RESP_ONLY):
            for o in ended:
                owed.remove(o)


class Intent:
    """What software asked for, and what it must see."""

    def __init__(self, problems):
        self.problems = problems
        self.messages = {}  # (driver name, qpn) -> list of send records in post order
        self.lost = set()  # (driver name, qpn, send idx) that an unreliable link may lose

    def posted(self, driver, qp, rec):
        self.messages.setdefault((driver.name, qp.qpn), []).append(rec)

    def check_send_cqes(self, driver):
        for qp in driver.qps.values():
            expected = [r for r in self.messages.get((driver.name, qp.qpn), [])
                        if r.signaled or getattr(r, "expect_status", 0)]
            got = [c for c in qp.cq.polled if c["qpn"] == qp.qpn and not c["is_recv"]]
            if len(got) != len(expected):
                self.problems.add(f"{driver.name} QP {qp.qpn}: {len(got)} send CQEs, expected {len(expected)}")
            for rec, cqe in zip(expected, got):
                op = CQE_OPCODE.get(rec.op, CQE_WRITE)
                status = getattr(rec, "expect_status", 0)
                exp = dict(opcode=op, status=status, qpn=qp.qpn, wqe_idx=rec.idx, byte_len=rec.length, is_recv=0)
                if status == 5:
                    # a flush-error CQE names the WQE only, with opcode 0
                    exp.update(opcode=CQE_SEND, byte_len=0)
                bad = {k: (cqe[k], v) for k, v in exp.items() if cqe[k] != v}
                if bad:
                    self.problems.add(f"{driver.name} QP {qp.qpn} send CQE idx {rec.idx}: (got, expected) {bad}")

    def check_receives(self, driver, peer):
        """Receive CQEs on driver's QPs against the messages that peer's QPs sent to them."""
        for qp in driver.qps.values():
            if qp.peer is None:
                continue
            sender_qpn = qp.peer
            msgs = [r for r in self.messages.get((peer.name, sender_qpn), [])
                    if r.op in (W_SEND, W_SEND_IMM, W_SEND_INV, W_WRITE_IMM)
                    and (peer.name, sender_qpn, r.idx) not in self.lost]
            got = [c for c in qp.rcq.polled if c["qpn"] == qp.qpn and c["is_recv"]]
            if len(got) != len(msgs):
                self.problems.add(f"{driver.name} QP {qp.qpn}: {len(got)} receive CQEs, expected {len(msgs)}")
            posted = qp.srq.posted if qp.srq is not None else qp.recv_posted
            for rec, cqe in zip(msgs, got):
                is_send = rec.op != W_WRITE_IMM
                exp = dict(opcode=CQE_RECV if is_send else CQE_RECV_WRITE_IMM, status=0, qpn=qp.qpn,
                           byte_len=rec.length, imm_valid=int(rec.op in (W_SEND_IMM, W_WRITE_IMM)),
                           inv_valid=int(rec.op == W_SEND_INV), solicited=int(rec.solicited))
                if rec.op in (W_SEND_IMM, W_WRITE_IMM, W_SEND_INV):
                    exp["imm_inv"] = rec.imm
                if rec.ud is not None:
                    exp.update(src_qp=sender_qpn, slid=peer.lid)
                # A UD GRH fills the first 40 bytes of the buffer, ahead of the payload
                grh_len = 40 if rec.grh is not None else 0
                exp.update(grh=int(grh_len != 0), byte_len=rec.length + grh_len)
                status = getattr(rec, "expect_recv_status", 0)
                if status:
                    exp = dict(status=status, qpn=qp.qpn, is_recv=1)
                if status == ST_REM_INV_REQ and rec.op == W_SEND_INV:
                    exp.update(inv_valid=0, imm_inv=rec.imm)
                bad = {k: (cqe[k], v) for k, v in exp.items() if cqe[k] != v}
                if bad:
                    self.problems.add(f"{driver.name} QP {qp.qpn} receive CQE for {peer.name} idx {rec.idx}: "
                                      f"(got, expected) {bad}")
                    continue
                buf = posted.get(cqe["wqe_idx"])
                if buf is None:
                    self.problems.add(f"{driver.name} QP {qp.qpn}: receive CQE names unposted index {cqe['wqe_idx']}")
                    continue
                if buf.completed:
                    self.problems.add(f"{driver.name} QP {qp.qpn}: receive index {cqe['wqe_idx']} completed twice")
                buf.completed += 1
                if grh_len and not status:
                    g = rec.grh
                    word0 = (6 << 28) | (g["tclass"] << 20) | g["flow_label"]
                    want = word0.to_bytes(4, "big") + g["sgid"].to_bytes(16, "big") + g["dgid"].to_bytes(16, "big")
                    head = buf.mr.read(buf.offset, grh_len)
                    got_fields = head[0:4] + head[8:40]
                    if got_fields != want or head[6] != 0x1B or head[7] != g["hop_limit"]:
                        self.problems.add(f"{driver.name} QP {qp.qpn}: receive buffer {cqe['wqe_idx']} GRH "
                                          f"{head.hex()} does not match the sender's path")
                if is_send and rec.length and not status:
                    placed = buf.mr.read(buf.offset + grh_len, rec.length)
                    if placed != rec.data:
                        self.problems.add(f"{driver.name} QP {qp.qpn}: receive buffer {cqe['wqe_idx']} data differs "
                                          f"from {peer.name} idx {rec.idx} ({_first_diff(placed, rec.data)})")


def _shown(name, value):
    if name == "reth" and value is not None:
        return f"VA {value[0]:#x} R_Key {value[1]:#x} DMA length {value[2]}"
    if name == "atomic_eth" and value is not None:
        return f"VA {value[0]:#x} R_Key {value[1]:#x} swap/add {value[2]:#x} compare {value[3]:#x}"
    if name == "opcode":
        return f"{value:#x}"
    return f"{value:#x}" if isinstance(value, int) else str(value)


def _first_diff(a, b):
    for i, (x, y) in enumerate(zip(a, b)):
        if x != y:
            return f"first difference at byte {i}: {x:#04x} expected {y:#04x}"
    return f"lengths {len(a)} and {len(b)}"


def check_cqes_against_model(name, driver, shadow, problems):
    """Per QP and direction, the CQEs software polled must equal the model's, in order."""
    model = {}
    for cqn, cqe in shadow.cqes:
        model.setdefault((cqn, cqe["qpn"], cqe["is_recv"]), []).append(cqe)
    got = {}
    for cq in driver.cqs.values():
        for cqe in cq.polled:
            got.setdefault((cq.cqn, cqe["qpn"], cqe["is_recv"]), []).append(cqe)
    for key in sorted(set(model) | set(got)):
        exp_list, got_list = model.get(key, []), got.get(key, [])
        if len(got_list) > len(exp_list):
            problems.add(f"{name} CQ {key[0]} QP {key[1]} recv={key[2]}: {len(got_list)} CQEs, model made "
                         f"{len(exp_list)}")
        for i, (g, e) in enumerate(zip(got_list, exp_list)):
            fields = CQE_FIELDS + (UD_FIELDS if driver.qps.get(key[1]) is not None
                                   and driver.qps[key[1]].svc == SVC_UD and key[2] else ())
            bad = {f: (g[f], e.get(f, 0)) for f in fields if g[f] != e.get(f, 0)}
            if e.get("status") == 5:
                bad.pop("byte_len", None)
            if e.get("status") and key[2]:
                # the specification gives no other field of a receive completed in error, but for a
                # SEND with Invalidate whose checks failed
                kept = ERROR_CQE_FIELDS + (("inv_valid", "imm_inv") if e["status"] == ST_REM_INV_REQ else ())
                bad = {f: v for f, v in bad.items() if f in kept}
            if bad:
                problems.add(f"{name} CQ {key[0]} QP {key[1]} recv={key[2]} CQE {i}: (got, model) {bad}")


def compare_memory(name, driver, rtl_mem, model_mem, problems, exempt=()):
    """Every data page software allocated must match the model's image byte for byte, except the
    exempt (address, length) ranges, whose contents a test checks by its own rule."""
    from env.driver import DATA_BASE

    addr = getattr(driver, "data_start", DATA_BASE)
    end = driver.data.next
    while addr < end:
        n = min(65536, end - addr)
        got = bytearray(rtl_mem.read(addr, n))
        exp = bytearray(model_mem.read(addr, n))
        for lo, length in exempt:
            a, b = max(lo, addr), min(lo + length, addr + n)
            if a < b:
                got[a - addr:b - addr] = exp[a - addr:b - addr] = bytes(b - a)
        if got != exp:
            problems.add(f"{name} host memory differs from the model in [{addr:#x}, {addr + n:#x}): "
                         f"{_first_diff(got, exp)}")
        addr += n
