"""Error NAKs swept over the requester's recovery states, each try checked against a small model."""

import os
import random
from dataclasses import dataclass

from env.scen_error_nak_states import TAKE_LIMIT_NS, inject_ack
from env.scen_hosterr import query_qp
from env.scen_qp import forget
from env.scen_read import post_read
from env.scen_requester_naks import PARK_IDLE_NS, nak
from env.scenarios import RECOVERY_COUNTERS, SEND, WRITE, MTU_CODES, _events_setup, is_rnr_nak, wait_until
from model import packet as pk
from model.endpoint import ERR, SVC_RC
from model.events import EV_QP_FATAL
from model.pkgdefs import PKG_DEFS as P
from model.read_atomic import W_READ

STATES = ("plain", "after_rewind", "retransmission", "parked", "rnr_wait", "readmitted")
ST_OK, ST_FLUSH = 0, 5
CAUSE_REMOTE_NAK = 1
LONG_CODE = 10
SHORT_CODE = 4
RNR_CODE = 4
# Time left after the 5 us check for a late or wrong outcome to show
LATE_NS = 20_000.0
TRY_QPN, TRY_PEER = 1, 33
DEAD_QPN, DEAD_PEER = 8, 40
TRY_CQ, DEAD_CQ = 1, 2


# ------------------------------------------------------------------ model
@dataclass
class Wqe:
    kind: int
    length: int
    signaled: bool = True
    first: int = 0
    span: int = 1

    @property
    def last(self):
        return pk.psn_add(self.first, self.span - 1)


def lay_out(wqes, start_psn, mtu):
    """PSNs of each WQE: one per packet, and a READ takes one per response packet."""
    psn = start_psn
    for w in wqes:
        w.first = psn
        w.span = max(1, -(-w.length // mtu))
        psn = pk.psn_add(psn, w.span)
    return psn


def nak_status(code):
    return {pk.NAK_INVALID_REQ: 9, pk.NAK_REMOTE_ACCESS: 10, pk.NAK_REMOTE_OP: 11, 4: 9}.get(code, 11)


def holder(wqes, psn):
    return next(k for k, w in enumerate(wqes) if pk.psn_diff(w.last, psn) >= 0)


def expected_outcome(wqes, una, highest, psn, code):
    """CQEs (position, status) of an error NAK at psn taken with una_psn and the highest PSN sent as
    given, and the first PSN that must never leave again."""
    assert 0 <= pk.psn_diff(psn, una) <= pk.psn_diff(highest, una), "NAK outside the range it is taken in"
    failed = holder(wqes, psn)
    cqes = []
    for k, w in enumerate(wqes):
        if k < failed:
            if w.signaled:
                cqes.append((k, ST_OK))
        elif k == failed:
            cqes.append((k, nak_status(code)))
        else:
            cqes.append((k, ST_FLUSH))
    return cqes, wqes[failed].first


# --------------------------------------------------------------- one try
def requests_since(env, qa, since):
    """Requests of qa from link event since on, so that a QP number used before does not count."""
    return [e for e in env.events[since:] if e.direction == "AB" and e.packet is not None
            and e.packet.dest_qp == qa.peer and e.packet.op not in pk.RESPONSE_OPS and e.action != "inject"]


class TryQp:
    """One QP of a try: its WQEs, the PSN from which the link drops its answers, and its NAK."""

    def __init__(self, qa, wqes, records, mute_from):
        self.qa = qa
        self.wqes = wqes
        self.records = records
        self.mute_from = mute_from
        self.psn = None
        self.code = None
        self.una = qa.start_psn
        self.nak = None

    def requests(self, env):
        return requests_since(env, self.qa, self.since)

    def sent_highest(self, env):
        """The highest PSN sent, a READ request counting for every PSN of its responses."""
        last = {w.first: w.last for w in self.wqes}
        psns = [last.get(e.packet.psn, e.packet.psn) if e.packet.op == pk.READ_REQUEST else e.packet.psn
                for e in self.requests(env)]
        return max(psns, key=lambda p: pk.psn_diff(p, self.qa.start_psn))


class Sweep:
    def __init__(self, env, build, seed, states=STATES):
        self.env = env
        self.build = build
        self.rng = random.Random(seed)
        self.states = states
        self.mute = {}
        self.silent = set()
        self.rows = []
        self.queue = None
        env.dirs["BA"].rules.insert(0, [self._muted, "drop", 1 << 30])
        env.dirs["AB"].rules.insert(0, [lambda _i, p: p.dest_qp in self.silent, "drop", 1 << 30])

    def _muted(self, _index, p):
        start = self.mute.get(p.dest_qp)
        return p.op in pk.RESPONSE_OPS and start is not None and pk.psn_diff(p.psn, start) >= 0

    # ---------------------------------------------------------- set-up
    def wqe_list(self, mixed, read):
        count = self.rng.randint(3, 8)
        wqes = []
        for _ in range(count):
            if mixed:
                kind = self.rng.choice((WRITE, WRITE, SEND))
                length = self.rng.choice((64, 700, 1500, 2600, 3100))
            else:
                kind, length = WRITE, self.rng.choice((64, 300, 900))
            wqes.append(Wqe(kind, length, self.rng.random() > 0.2))
        if read:
            wqes[self.rng.randrange(count)] = Wqe(W_READ, self.rng.choice((200, 1500, 2900)),
                                                  self.rng.random() > 0.2)
        return wqes

    async def open_qp(self, index, mtu, wqes, timeout, mute=True, **kw):
        env = self.env
        env.wire["BA"].loose_acks.discard(TRY_QPN + index)
        qa, _ = await env.connect(SVC_RC, TRY_QPN + index, TRY_PEER + index, mtu=MTU_CODES[mtu], sq_log=4,
                                  timeout=timeout, retry=7, cqn_a=TRY_CQ, cqn_b=TRY_CQ, ahn=self.ahn, **kw)
        lay_out(wqes, qa.start_psn, mtu)
        records = []
        for w in wqes:
            if w.kind == W_READ:
                records.append(post_read(env, "A", qa, w.length, signaled=w.signaled))
            else:
                records.append(env.post_message("A", qa, w.kind, w.length, signaled=w.signaled,
                                                post_recv=getattr(w, "receive", True)))
        for w, rec in zip(wqes, records):
            entry = next(e for e in qa.ledger if e.idx == rec.idx)
            assert entry.first_psn == w.first and entry.span == w.span, "model and ledger PSNs differ"
        # Answers pass up to a WQE boundary, and an unanswered READ at or after it bounds the NAK
        mute_from = wqes[self.rng.randrange(len(wqes))].first
        if mute:
            self.mute[qa.qpn] = mute_from
        case = TryQp(qa, wqes, records, mute_from)
        case.since = len(env.events)
        return case

    async def all_sent(self, cases, limit_ns=60_000.0):
        """Every WQE sent, and every READ before the dropped answers answered, because a NAK
        after an unanswered READ is an implicit NAK and not what the model covers."""
        def done():
            for c in cases:
                wanted = {w.first if w.kind == W_READ else w.last for w in c.wqes}
                if not wanted <= {e.packet.psn for e in c.requests(self.env)}:
                    return False
                answered = {e.packet.psn for e in self.env.events[c.since:] if e.direction == "BA"
                            and e.action == "pass" and e.packet is not None and e.packet.dest_qp == c.qa.qpn
                            and e.packet.op in (pk.READ_RESP_LAST, pk.READ_RESP_ONLY)}
                if any(w.kind == W_READ and pk.psn_diff(w.first, c.mute_from) < 0 and w.last not in answered
                       for w in c.wqes):
                    return False
            return True

        return await wait_until(self.env, done, limit_ns, 200.0)

    def pick_nak(self, case, low):
        """An error NAK PSN from low up to the highest PSN sent, not past an unanswered READ."""
        case.highest = case.sent_highest(self.env)
        top = case.highest
        for w in case.wqes:
            if w.kind == W_READ and pk.psn_diff(w.first, case.mute_from) >= 0:
                top = w.last
                break
        case.psn = pk.psn_add(low, self.rng.randint(0, max(0, pk.psn_diff(top, low))))
        case.code = self.rng.choice((pk.NAK_INVALID_REQ, pk.NAK_REMOTE_ACCESS, pk.NAK_REMOTE_OP,
                                     pk.NAK_INVALID_REQ, pk.NAK_REMOTE_ACCESS, pk.NAK_REMOTE_OP, 4,
                                     self.rng.randint(5, 31)))

    def una_seen(self, case):
        """una_psn from the answers that passed the link, and from sequence-error NAKs."""
        una = case.qa.start_psn
        for e in self.env.events[case.since:]:
            p = e.packet
            if e.direction != "BA" or p is None or p.dest_qp != case.qa.qpn or e.action == "drop":
                continue
            if p.op not in pk.RESPONSE_OPS:
                continue
            if p.aeth is not None and p.aeth[0] >> 5 != 0:
                after = p.psn
            else:
                after = pk.psn_add(p.psn, 1)
            if pk.psn_diff(after, una) > 0:
                una = after
        return una

    async def send_nak(self, case):
        case.una = self.una_seen(case)
        case.nak = await inject_ack(self.env, case.qa, case.psn, nak(case.code))

    async def dead_qps(self):
        """QPs with a silent peer that take every other active entry. Their timeout is short
        because their own parks hold wake list slots until their wake ticks, and with a long
        timeout the parks of later tries found no free slot."""
        env = self.env
        active = self.build.get("CTX_ENTRIES", 256) // 4
        dead = []
        for k in range(active):
            qd, _ = await env.connect(SVC_RC, DEAD_QPN + k, DEAD_PEER + k, mtu=MTU_CODES[1024], sq_log=4, rq_log=4,
                                      timeout=SHORT_CODE, retry=7, cqn_a=DEAD_CQ, cqn_b=DEAD_CQ, ahn=self.ahn)
            dead.append(qd)
            self.silent.add(qd.peer)
        return dead

    # --------------------------------------------------------- states
    async def state_plain(self, cases):
        for c in cases:
            self.pick_nak(c, c.mute_from)
        await self.env.sim.sleep(self.rng.uniform(0.0, 2_000.0))
        for c in cases:
            await self.send_nak(c)

    async def rewind(self, case):
        low = case.mute_from
        self.pick_nak(case, low)
        seq = pk.psn_add(low, self.rng.randint(0, pk.psn_diff(case.psn, low)))
        await inject_ack(self.env, case.qa, seq, nak(pk.NAK_PSN_SEQ))
        case.rewound_to = seq
        return seq

    async def state_after_rewind(self, cases):
        for c in cases:
            await self.rewind(c)
        await self.env.sim.sleep(self.rng.uniform(0.0, 300.0))
        for c in cases:
            await self.send_nak(c)

    async def state_retransmission(self, cases):
        case = cases[0]
        seq = await self.rewind(case)
        since = self.env.sim.now()
        sent = sorted({e.packet.psn for e in case.requests(self.env)}, key=lambda p: pk.psn_diff(p, seq))
        start = holder(case.wqes, seq)
        start = seq if case.wqes[start].kind != W_READ else case.wqes[start].first
        marks = [p for p in sent if pk.psn_diff(p, start) >= 0]
        mark = self.rng.choice(marks) if marks else start
        case.resend_mark = mark

        def resent():
            return any(e.packet.psn == mark and e.left_ns > since for e in case.requests(self.env))

        if not await wait_until(self.env, resent, 30_000.0, 25.0):
            case.setup = f"PSN {mark:#x} was not sent again within 30 us of the rewind"
        await self.env.sim.sleep(self.rng.uniform(0.0, 200.0))
        await self.send_nak(case)

    async def park(self, case, dead):
        """Fill the active entries once the QP has idled long enough, and wait for its park."""
        env = self.env
        last = max(e.left_ns for e in case.requests(env))
        await env.sim.sleep(max(0.0, last + PARK_IDLE_NS + 3_000.0 - env.sim.now()))
        parks = await env.a.counter("CntTimeouts")
        for qd in dead:
            rec = env.post_message("A", qd, WRITE, 1000)
            rec.expect_status = ST_FLUSH
            env.intent.lost.add(("A", qd.qpn, rec.idx))
            await env.a.ring_sq(qd)
        rung = env.sim.now()
        parked = 0
        while not parked and env.sim.now() - rung < 20_000.0:
            await env.sim.sleep(500.0)
            parked = await env.a.counter("CntTimeouts") - parks
        resent = [e.left_ns for e in case.requests(env) if e.left_ns > last]
        if not parked or resent:
            waiting = sum(1 for qd in dead if not requests_since(env, qd, case.since))
            case.setup = (f"the QP did not park on its timer (no timeout counted within 20 us of the other QPs' "
                          f"doorbells, {rung - last:.0f} ns after its last packet, {waiting} of them not admitted, "
                          f"its first resend {resent[0] - last if resent else None} ns after its last packet)")
        return env.sim.now()

    async def state_parked(self, cases, dead):
        case = cases[0]
        await self.park(case, dead)
        self.pick_nak(case, case.mute_from)
        await self.env.sim.sleep(self.rng.uniform(0.0, 4_000.0))
        await self.send_nak(case)

    async def state_readmitted(self, cases, dead):
        case = cases[0]
        parked_at = await self.park(case, dead)

        def back():
            return any(e.left_ns > parked_at for e in case.requests(self.env))

        if not await wait_until(self.env, back, 120_000.0, 50.0):
            case.setup = "the QP was not admitted again within 120 us of its park"
        self.pick_nak(case, case.mute_from)
        await self.env.sim.sleep(self.rng.uniform(0.0, 400.0))
        await self.send_nak(case)

    async def state_rnr_wait(self, cases):
        case = cases[0]
        env = self.env
        def rnr_nak():
            return any(e.direction == "BA" and e.packet is not None and e.packet.dest_qp == case.qa.qpn
                       and e.packet.op == pk.ACKNOWLEDGE and is_rnr_nak(e.packet) for e in env.events[case.since:])

        if not await wait_until(env, rnr_nak, 40_000.0, 100.0):
            case.setup = "no RNR NAK came back"
        self.pick_nak(case, case.rnr_psn)
        await env.sim.sleep(self.rng.uniform(1_000.0, 8_000.0))
        await self.send_nak(case)

    # ------------------------------------------------------------ try
    async def run_try(self, number):
        env = self.env
        state = self.rng.choice(self.states)
        mtu = self.rng.choice((512, 1024))
        park = state in ("parked", "readmitted")
        mixed = self.rng.random() < 0.5
        read = mixed and not park and state != "rnr_wait" and self.rng.random() < 0.6
        qps = self.rng.choice((1, 2)) if state in ("plain", "after_rewind") else 1
        cases = []
        dead = await self.dead_qps() if park else []
        for k in range(qps):
            if state == "rnr_wait":
                wqes = self.wqe_list(mixed, False)
                at = self.rng.randrange(len(wqes))
                wqes[at].kind = SEND
                for w in wqes[at:]:
                    w.receive = False
                case = await self.open_qp(k, mtu, wqes, LONG_CODE, mute=False, rnr_retry=1,
                                          min_rnr_timer=RNR_CODE)
                case.mute_from = wqes[at].first
                case.rnr_psn = wqes[at].first
            else:
                case = await self.open_qp(k, mtu, self.wqe_list(mixed, read), SHORT_CODE if park else LONG_CODE)
            cases.append(case)
        for c in cases:
            await env.ring("A", c.qa)
        for c in cases:
            c.setup = None
        if state != "rnr_wait" and not await self.all_sent(cases):
            for c in cases:
                c.setup = "not every WQE was sent"
        if park:
            await getattr(self, f"state_{state}")(cases, dead)
        else:
            await getattr(self, f"state_{state}")(cases)
        await self.judge(number, state, mixed, cases)
        await self.close(cases, dead)

    async def judge(self, number, state, mixed, cases):
        env = self.env
        for c in cases:
            await wait_until(env, lambda: env.arrival_ns(c.nak) is not None, 5_000.0, 10.0)
            c.arrived = env.arrival_ns(c.nak) or env.sim.now()
        await env.sim.sleep(max(0.0, max(c.arrived for c in cases) + TAKE_LIMIT_NS - env.sim.now()))
        polled = await env.a.poll_cq(env.a.cqs[TRY_CQ], 1 << 10, timeout_ns=0.0)
        events = self.queue.poll()
        early = {c.qa.qpn: [(x["wqe_idx"], x["status"]) for x in polled if x["qpn"] == c.qa.qpn] for c in cases}
        fatal = {(e.number, e.cause) for e in events if e.event_type == EV_QP_FATAL}
        await env.sim.sleep(LATE_NS)
        polled = await env.a.poll_cq(env.a.cqs[TRY_CQ], 1 << 10, timeout_ns=0.0)
        late_events = self.queue.poll()
        for c in cases:
            qpn = c.qa.qpn
            index = {rec.idx: k for k, rec in enumerate(c.records)}
            seen = [(index.get(i, i), s) for i, s in early[qpn]]
            later = [(index.get(x["wqe_idx"]), x["status"]) for x in polled if x["qpn"] == qpn]
            late_fatal = [(e.number, e.cause) for e in late_events if e.event_type == EV_QP_FATAL and e.number == qpn]
            problems = []
            if c.setup:
                problems.append(f"set-up not reached: {c.setup}")
            try:
                want, stop = expected_outcome(c.wqes, c.una, c.highest, c.psn, c.code)
            except AssertionError as exc:
                want, stop = [], c.psn
                problems.append(f"{exc} (una {c.una:#x})")
            if seen != want:
                problems.append(f"CQEs at 5 us {seen}")
            if (qpn, CAUSE_REMOTE_NAK) not in fatal:
                problems.append(f"no QP_FATAL cause 1 at 5 us (later {late_fatal})")
            # A packet cut before the move to ERR may still leave, but none after the failed WQE's CQE
            entry = next(e for e in c.qa.ledger if e.idx == c.records[holder(c.wqes, c.psn)].idx)
            done_ns = entry.retired_ns if entry.retired_ns is not None and entry.retired_ns >= c.arrived else None
            again = [e for e in c.requests(env) if e.left_ns > c.arrived and pk.psn_diff(e.packet.psn, stop) >= 0]
            late = sorted({e.packet.psn for e in again if done_ns is None or e.left_ns > done_ns})
            in_flight = [f"{e.packet.psn:#x} at +{e.left_ns - c.arrived:.0f} ns" for e in again
                     if done_ns is not None and e.left_ns <= done_ns]
            if late:
                problems.append(f"PSNs {[hex(p) for p in late]} sent after the NAK"
                                + ("" if done_ns is None else f" and after the CQE at +{done_ns - c.arrived:.0f} ns"))
            kinds = "".join({WRITE: "W", SEND: "S", W_READ: "R"}[w.kind] + str(w.span) + ("" if w.signaled else "u")
                            for w in c.wqes)
            row = (f"try {number} {state}{' mixed' if mixed else ''} QP {qpn} [{kinds}] first {c.qa.start_psn:#x} "
                   f"una {c.una:#x} highest {c.highest:#x} NAK {nak(c.code):#x} at {c.psn:#x} "
                   f"(offset {pk.psn_diff(c.psn, c.qa.start_psn)})")
            if hasattr(c, "rewound_to"):
                row += f" after seq NAK at offset {pk.psn_diff(c.rewound_to, c.qa.start_psn)}"
            if hasattr(c, "resend_mark"):
                row += f", resend seen at offset {pk.psn_diff(c.resend_mark, c.qa.start_psn)}"
            row += f": expected {want}"
            if in_flight:
                row += f" (sent between the NAK and the CQE at +{done_ns - c.arrived:.0f} ns: {', '.join(in_flight)})"
            if problems:
                row += f"; seen {'; '.join(problems)}; CQEs {LATE_NS / 1000:.0f} us later {later}"
                env.problems.add(row)
            print(("FAIL " if problems else "pass ") + row, flush=True)
            self.rows.append((state, bool(problems)))

    async def close(self, cases, dead):
        """Move what is left to ERR, take its CQEs and destroy every QP of the try."""
        env = self.env
        for qa in [c.qa for c in cases] + dead:
            state, _ = await query_qp(env.a, qa.qpn)
            if state != ERR:
                await env.a.modify_qp(qa, ERR)
        await env.sim.sleep(5_000.0)
        for cqn in (TRY_CQ, DEAD_CQ):
            await env.a.poll_cq(env.a.cqs[cqn], 1 << 10, timeout_ns=0.0)
        await env.b.poll_cq(env.b.cqs[TRY_CQ], 1 << 10, timeout_ns=0.0)
        self.queue.poll()
        for qa in [c.qa for c in cases] + dead:
            await env.a.command(P.CmdDestroyQp, qa.qpn)
            await env.b.command(P.CmdDestroyQp, qa.peer)
            env.wire["BA"].loose_acks.add(qa.qpn)
            forget(env, "A", [qa.qpn])
            forget(env, "B", [qa.peer])
            self.mute.pop(qa.qpn, None)
            self.silent.discard(qa.peer)


async def error_nak_state_sweep(env, build, tries=10, seed=1):
    """Tries of one or two QPs, each with WQEs sent and some answers dropped, get an error NAK at a
    random PSN from una_psn up to the highest PSN sent. The state that the NAK meets is chosen at
    random: nothing else going on, right after a sequence-error NAK's rewind, during the
    retransmission, parked on a short transport timer, in an RNR wait, or just after the
    readmission that ends a park. Within 5 us of the NAK the QP's CQEs must be those of the
    model, QP_FATAL cause 1 raised, and no packet of the failed WQE or a later one sent again.
    CPS_SWEEP_SEED, CPS_SWEEP_TRIES and CPS_SWEEP_STATES (names, with commas) replace the seed,
    the number of tries and the states drawn from."""
    seed = int(os.environ.get("CPS_SWEEP_SEED", seed))
    tries = int(os.environ.get("CPS_SWEEP_TRIES", tries))
    states = tuple(os.environ.get("CPS_SWEEP_STATES", ",".join(STATES)).split(","))
    print(f"error_nak_state_sweep seed {seed}, {tries} tries over {', '.join(states)}", flush=True)
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    queues, _ = await _events_setup(env, "A", log_size=8)
    sweep = Sweep(env, build, seed, states)
    sweep.queue = queues["A"]
    await env.a.create_ah(1, env.b.lid)
    await env.b.create_ah(1, env.a.lid)
    sweep.ahn = 1
    for cqn in (TRY_CQ, DEAD_CQ):
        await env.cq_for(env.a, cqn)
        await env.cq_for(env.b, cqn)
    for number in range(tries):
        await sweep.run_try(number)
    failed = {}
    for state, bad in sweep.rows:
        failed.setdefault(state, [0, 0])
        failed[state][0] += 1
        failed[state][1] += bad
    print("error_nak_state_sweep seed", seed, "tries and failures by state:", failed, flush=True)
    env.result = dict(tries=len(sweep.rows), failed_tries=sum(bad for _, bad in sweep.rows))
    await env.finish(check_model=False)


async def error_nak_state_sweep_long(env, build):
    await error_nak_state_sweep(env, build, tries=60, seed=2)


SCENARIOS_ERROR_NAK_SWEEP = {
    "error_nak_state_sweep": (error_nak_state_sweep, dict(backpressure=0.0, jitter_ns=0.0)),
    "error_nak_state_sweep_long": (error_nak_state_sweep_long, dict(backpressure=0.0, jitter_ns=0.0)),
}
