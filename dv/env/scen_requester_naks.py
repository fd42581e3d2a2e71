"""Top-level tests of implicit NAKs on a steered link and of error NAKs to parked or rewound QPs."""

from env.scen_park import LONG_TIMEOUT, _dead_qps, _flush_dead, _post_dead
from env.scen_qp import requests_from
from env.scen_read import ST_REM_ACCESS, ST_REM_INV_REQ, atomic_region, expect_values, finish, post_atomic, \
    post_read, returned, word
from env.scen_requester import set_tick
from env.scenarios import RECOVERY_COUNTERS, SEND, WRITE, MTU_CODES, _events_match, _events_setup, expect_counters, \
    is_rnr_nak, rc_ack, requests_of, responses_to, wait_until
from model import packet as pk
from model.endpoint import SVC_RC
from model.events import EV_QP_FATAL
from model.read_atomic import W_CMP_SWAP, W_FETCH_ADD

ST_FLUSH = 5
ST_REM_OP = 11
CAUSE_REMOTE_NAK = 1
SHORT_TICK = 16
PARK_IDLE_NS = 8 * 1024 * 3.0
COPY_LIMIT = 400
COPY_GAP_NS = 30.0
ERROR_NAKS = ((pk.NAK_INVALID_REQ, ST_REM_INV_REQ), (pk.NAK_REMOTE_ACCESS, ST_REM_ACCESS),
              (pk.NAK_REMOTE_OP, ST_REM_OP))


def nak(code):
    return pk.AETH_NAK << 5 | code


def error_outcome(env, qa, recs, failed):
    """The WQEs before the failed index complete with success, that one with its status, and the
    later ones are flushed."""
    index, status = failed
    for k, rec in enumerate(recs):
        if k == index:
            rec.expect_status = status
        elif k > index:
            rec.expect_status = ST_FLUSH
        if k >= index:
            env.intent.lost.add(("A", qa.qpn, rec.idx))


def resent_after(env, qa, at_ns):
    return [e for e in requests_of(env, qa) if e.left_ns > at_ns]


def response_rule(env, predicate):
    """Drop the responses to side A that predicate picks, ahead of every other rule."""
    rule = [lambda _i, p: p.op in pk.RESPONSE_OPS and predicate(p), "drop", 1 << 30]
    env.dirs["BA"].rules.insert(0, rule)
    return rule


# ------------------------------------------------------- error NAK while parked
async def error_nak_while_parked(env, build):
    """Three QPs each send three one-packet WRITEs, whose ACKs the link holds back. QPs with a dead
    peer then take every other active entry and wait in the deferred ring, so the three QPs park
    on their transport timers with una_psn at their first WRITE. Each then gets an error NAK
    (0x61, 0x62, 0x63) at its second WRITE's PSN. The NAK acknowledges the first WRITE, fails the
    second with the NAK's status and moves the QP to ERR, which flushes the third. Neither of the
    first two WRITEs is sent again."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    queues, _ = await _events_setup(env, "A")
    mtu = 1024
    cases = []
    for k in range(len(ERROR_NAKS)):
        qa, _ = await env.connect(SVC_RC, 42 + k, 52 + k, mtu=MTU_CODES[mtu], sq_log=4, timeout=LONG_TIMEOUT,
                                  retry=7, cqn_a=1, cqn_b=1)
        cases.append(qa)
    stuck = await _dead_qps(env, 9, 10, 20, cases[0].ahn)
    qpns = {qa.qpn for qa in cases}
    held = response_rule(env, lambda p: p.dest_qp in qpns)
    posted = {}
    for qa, failed in zip(cases, ERROR_NAKS):
        recs = [env.post_message("A", qa, WRITE, 1000) for _ in range(3)]
        error_outcome(env, qa, recs, (1, failed[1]))
        posted[qa.qpn] = recs
        await env.ring("A", qa)
    if not await wait_until(env, lambda: all(len(requests_of(env, qa)) >= 3 for qa in cases), 50_000.0, 200.0):
        env.problems.add("the WRITEs of the three QPs did not all leave")

    # The three have been idle for longer than a park needs, so they park as soon as the ring fills
    await env.sim.sleep(PARK_IDLE_NS + 5_000.0)
    _post_dead(env, stuck)
    for qa in stuck:
        await env.a.ring_sq(qa)
    active = build.get("CTX_ENTRIES", 256) // 4
    if not await wait_until(env, lambda: all(requests_from(env, "AB", q.peer) for q in stuck), 200_000.0):
        env.problems.add("QPs with a dead peer were never admitted, so no QP parked")
    parks = await env.a.counter("CntTimeouts")
    if env.mode == "rtl" and parks < len(cases) + len(stuck) - active:
        env.problems.add(f"{parks} parks, expected at least {len(cases) + len(stuck) - active}")
    if any(resent_after(env, qa, 0.0)[3:] for qa in cases):
        env.problems.add("a QP with held ACKs sent again before its NAK, so it timed out instead of parking")

    answered_at = env.sim.now()
    for qa, (code, _) in zip(cases, ERROR_NAKS):
        env.inject("BA", rc_ack(env, qa, pk.psn_add(qa.start_psn, 1), nak(code), msn=1))
    held[2] = 0
    done = await env.a.poll_cq(env.a.cqs[1], 3 * len(cases), timeout_ns=150_000.0)
    got = {qa.qpn: [(c["wqe_idx"], c["status"]) for c in done if c["qpn"] == qa.qpn] for qa in cases}
    for qa, (code, status) in zip(cases, ERROR_NAKS):
        want = [(rec.idx, getattr(rec, "expect_status", 0)) for rec in posted[qa.qpn]]
        if got[qa.qpn] != want:
            env.problems.add(f"QP {qa.qpn} after NAK {nak(code):#x} at its second PSN: CQEs (index, status) "
                             f"{got[qa.qpn]}, expected {want}")
        # The WQEs up to the NAK's are retired by it and never sent again. A later PSN may still
        # leave before the command unit has moved the QP to ERR.
        again = [hex(e.packet.psn) for e in resent_after(env, qa, answered_at)
                 if pk.psn_diff(e.packet.psn, pk.psn_add(qa.start_psn, 1)) <= 0]
        if again:
            env.problems.add(f"QP {qa.qpn} sent PSNs {again} again after its NAK {nak(code):#x}")
    _events_match(env, queues["A"], [(EV_QP_FATAL, qa.qpn, CAUSE_REMOTE_NAK) for qa in cases],
                  "error NAKs to parked QPs", ordered=False)
    await _flush_dead(env, stuck)
    await env.drain(timeout_ns=200_000.0)
    # The shadow has no active table, so it never parks and its recovery counters differ
    await env.finish(check_model=False)


# ------------------------------------------------- error NAK after a rewind
async def error_nak_after_rewind(env, build):
    """A QP sends eight one-packet WRITEs, whose ACKs the link holds back. A sequence-error NAK at
    the third PSN rewinds it, and right behind it comes a remote access error NAK at the seventh,
    which the QP sent before the rewind and has not sent again. The error NAK acknowledges WRITEs
    three to six, fails the seventh with status 10 and moves the QP to ERR, which flushes the
    eighth."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    queues, _ = await _events_setup(env, "A")
    qa, _ = await env.connect(SVC_RC, 46, 56, mtu=MTU_CODES[1024], sq_log=4, timeout=3, retry=7, cqn_a=1,
                              cqn_b=1)
    held = response_rule(env, lambda p: p.dest_qp == qa.qpn)
    recs = [env.post_message("A", qa, WRITE, 1000) for _ in range(8)]
    error_outcome(env, qa, recs, (6, ST_REM_ACCESS))
    await env.ring("A", qa)
    if not await wait_until(env, lambda: len(requests_of(env, qa)) >= 8, 50_000.0, 200.0):
        env.problems.add("the eight WRITEs did not all leave")
    await env.sim.sleep(3_000.0)

    answered_at = env.sim.now()
    env.inject("BA", rc_ack(env, qa, pk.psn_add(qa.start_psn, 2), nak(pk.NAK_PSN_SEQ), msn=2))
    env.inject("BA", rc_ack(env, qa, pk.psn_add(qa.start_psn, 6), nak(pk.NAK_REMOTE_ACCESS), msn=6))
    # The peer's answers to a resend that started before the move to ERR stay held, because the
    # old state would let them retire the eighth WRITE. A QP that ignored the NAK gets them after
    # its next timeout.
    await env.sim.sleep(20_000.0)
    held[2] = 0
    done = await env.a.poll_cq(env.a.cqs[1], 8, timeout_ns=100_000.0)
    got = [(c["wqe_idx"], c["status"]) for c in done if c["qpn"] == qa.qpn]
    want = [(rec.idx, getattr(rec, "expect_status", 0)) for rec in recs]
    if got != want:
        env.problems.add(f"CQEs (index, status) {got}, expected {want}")
    error_at = env.arrival_ns(next(e for e in env.events if e.action == "inject" and e.packet.aeth[0] != nak(0)))
    seventh = pk.psn_add(qa.start_psn, 6)
    early = [e for e in resent_after(env, qa, answered_at) if e.packet.psn == seventh
             and error_at is not None and e.left_ns < error_at]
    if early:
        env.problems.add("the seventh WRITE was sent again before the error NAK arrived")
    late = [e for e in resent_after(env, qa, answered_at) if e.packet.psn == seventh
            and (error_at is None or e.left_ns > error_at)]
    if late:
        env.problems.add("the seventh WRITE, which the error NAK completed, was sent again")
    _events_match(env, queues["A"], [(EV_QP_FATAL, qa.qpn, CAUSE_REMOTE_NAK)], "error NAK after a rewind")
    await env.drain(timeout_ns=100_000.0)
    await expect_counters(env, "A", CntRewinds=1, CntTimeouts=0, CntAckDrops=0)
    await env.finish()


async def error_nak_during_rnr_wait(env, build):
    """A QP sends four SENDs to a peer with two receive WQEs, so the third draws an RNR NAK and the
    QP waits out the delay without its scheduler entry. During the wait a remote operational error
    NAK arrives at the third SEND's PSN, its una_psn. The third SEND completes with status 11, the
    fourth is flushed and the QP goes to ERR, with no resend after the NAK. One RNR retry is
    allowed, so a QP that dropped the NAK would exhaust it at the next RNR NAK instead."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    queues, _ = await _events_setup(env, "A")
    qa, _ = await env.connect(SVC_RC, 47, 57, mtu=MTU_CODES[1024], sq_log=4, timeout=LONG_TIMEOUT, retry=7,
                              rnr_retry=1, min_rnr_timer=4, cqn_a=1, cqn_b=1)
    recs = [env.post_message("A", qa, SEND, 64, post_recv=k < 2) for k in range(4)]
    error_outcome(env, qa, recs, (2, ST_REM_OP))
    await env.ring("A", qa)
    if not await wait_until(env, lambda: any(is_rnr_nak(e.packet) for e in responses_to(env, qa)), 50_000.0, 200.0):
        env.problems.add("no RNR NAK came back for the third SEND")
    await env.sim.sleep(3_000.0)

    third = pk.psn_add(qa.start_psn, 2)
    answered_at = env.sim.now()
    env.inject("BA", rc_ack(env, qa, third, nak(pk.NAK_REMOTE_OP), msn=2))
    done = await env.a.poll_cq(env.a.cqs[1], 4, timeout_ns=150_000.0)
    got = [(c["wqe_idx"], c["status"]) for c in done if c["qpn"] == qa.qpn]
    want = [(rec.idx, getattr(rec, "expect_status", 0)) for rec in recs]
    if got != want:
        env.problems.add(f"CQEs (index, status) {got}, expected {want}")
    again = [hex(e.packet.psn) for e in resent_after(env, qa, answered_at) if e.packet.psn == third]
    if again:
        env.problems.add("the third SEND, which the error NAK completed, was sent again")
    _events_match(env, queues["A"], [(EV_QP_FATAL, qa.qpn, CAUSE_REMOTE_NAK)], "error NAK during an RNR wait")
    await env.drain(timeout_ns=100_000.0)
    await expect_counters(env, "A", CntRnrWaits=1, CntRewinds=0, CntTimeouts=0, CntAckDrops=0)
    await env.finish()


# ------------------------------------------- implicit NAK past the send point
class Steer:
    """Responses to one QP of side A by phase. Until the QP's transport timeout sends first_psn
    again only those that before picks pass, and after that only those that after picks."""

    def __init__(self, env, qa, first_psn, after, before=lambda p: False):
        self.env = env
        self.qa = qa
        self.first_psn = first_psn
        self.after = after
        self.before = before
        self.resent = False
        self.seen = []
        env.dirs["AB"].rules.insert(0, [self._watch, "pass", 1 << 30])
        env.dirs["BA"].rules.insert(0, [self._pick, "drop", 1 << 30])

    def _watch(self, _index, p):
        if p.dest_qp == self.qa.peer and p.op not in pk.RESPONSE_OPS and p.psn == self.first_psn:
            self.seen.append(p.psn)
            self.resent = len(self.seen) >= 2
        return False

    def _pick(self, _index, p):
        if p.dest_qp != self.qa.qpn or p.op not in pk.RESPONSE_OPS:
            return False
        return not (self.after(p) if self.resent else self.before(p))


def first_resend(env, qa, psn, after_ns=0.0):
    """The first time psn left again after after_ns, or None."""
    sent = [e.left_ns for e in requests_of(env, qa) if e.packet.psn == psn]
    return next((t for t in sent[1:] if t > after_ns), None)


def ack_after_write_first(env, qa, steer, write_first, ack_psn, opened=None):
    """Once the retransmission sends the WRITE First at write_first again, the peer's ACK at
    ack_psn is injected 300 ns later, and 200 ns after that the time is added to opened. The
    returned list holds the time the WRITE First was seen."""
    acked = []

    def answered(_index, p):
        if p.dest_qp == qa.peer and p.psn == write_first and p.op == pk.WRITE_FIRST and steer.resent and not acked:
            acked.append(env.sim.now())
            env.sim.start(late_ack())
        return False

    async def late_ack():
        await env.sim.sleep(300.0)
        env.inject("BA", rc_ack(env, qa, ack_psn, pk.CREDIT_INVALID, msn=3))
        if opened is not None:
            await env.sim.sleep(200.0)
            opened.append(env.sim.now())

    env.dirs["AB"].rules.insert(0, [answered, "pass", 1 << 30])
    return acked


def ack_past_send_point(env, qa, acked, last_write, ack_psn):
    """The injected ACK must arrive before the retransmission sends last_write again. The time to
    look for resends after is returned, or None when the WRITE was never sent again."""
    if not acked:
        env.problems.add("the WRITE was never sent again, so the ACK was not sent")
        return None
    arrived = env.arrival_ns(next(e for e in env.events if e.action == "inject"))
    reached = first_resend(env, qa, last_write)
    if arrived is None or (reached is not None and reached < arrived):
        env.problems.add(f"the retransmission resent PSN {last_write:#x} at {reached} ns, before the ACK at "
                         f"{ack_psn:#x} arrived at {arrived} ns, so the ACK was not past the send point")
    return arrived or 0.0


async def implicit_nak_past_send_point(env, build):
    """A compare-and-swap, a 16-packet WRITE and a fetch-and-add go out, and the link drops every
    answer, so the transport timer rewinds the QP to the compare-and-swap. The resent
    compare-and-swap is answered, and the peer answers the resent WRITE First with its latest ACK,
    at the fetch-and-add's PSN, while the retransmission is still inside the WRITE. The ACK is an
    implicit NAK for the fetch-and-add. It retires the WRITE, rewinds to the fetch-and-add and
    counts a rewind, as the timeout did. The resent fetch-and-add is answered from the peer's
    replay cache, so each atomic acts once."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    await set_tick(env, SHORT_TICK)
    mtu = 2048
    qa, _ = await env.connect(SVC_RC, 78, 178, mtu=MTU_CODES[mtu], psn_a=0x0EB69B, timeout=8, retry=7)
    target = atomic_region(env.b, 16)
    swap = post_atomic(env, "A", qa, W_CMP_SWAP, target, 0, swap_add=0x5A5A, compare=0)
    env.post_message("A", qa, WRITE, 16 * mtu - 300)
    add = post_atomic(env, "A", qa, W_FETCH_ADD, target, 8, swap_add=7)
    first, last_write, add_psn = qa.start_psn, pk.psn_add(qa.start_psn, 16), pk.psn_add(qa.start_psn, 17)

    # After the timeout only atomic ACKs pass. The ACK of the resent WRITE First is the test's own,
    # sent as the peer's responder would answer it.
    steer = Steer(env, qa, first, lambda p: p.op == pk.ATOMIC_ACK)
    acked = ack_after_write_first(env, qa, steer, pk.psn_add(first, 1), add_psn)
    await env.ring("A", qa)
    await env.drain(timeout_ns=200_000.0)

    after = ack_past_send_point(env, qa, acked, last_write, add_psn)
    if after is not None:
        again = first_resend(env, qa, add_psn, after)
        if again is None:
            env.problems.add(f"the fetch-and-add was not sent again at {add_psn:#x} after the ACK")
        behind = [hex(e.packet.psn) for e in requests_of(env, qa) if again is not None and e.left_ns > again
                  and pk.psn_diff(e.packet.psn, add_psn) < 0]
        if behind:
            env.problems.add(f"PSNs {behind} of the retired WRITE sent after the fetch-and-add was sent again")
    expect_values(env, "compare-and-swap returned", returned(swap), 0)
    expect_values(env, "fetch-and-add returned", returned(add), 0)
    expect_values(env, "swapped word", word(target, 0), 0x5A5A)
    expect_values(env, "added word", word(target, 8), 7)
    # one rewind for the timeout and one for the implicit NAK
    await expect_counters(env, "A", CntTimeouts=1, CntRewinds=2, CntAckDrops=0)
    await finish(env)


async def implicit_nak_past_send_point_read(env, build):
    """A 3-packet READ, a 16-packet WRITE and a SEND lose every answer and time out. The resent
    READ's responses are lost again, and the peer answers the resent WRITE First with its latest
    ACK, at the SEND's PSN, while the retransmission is still inside the WRITE. The ACK is an
    implicit NAK for the READ: nothing retires, the QP rewinds to the READ and counts a rewind.
    From then on every answer passes and all three complete."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    await set_tick(env, SHORT_TICK)
    mtu = 1024
    qa, _ = await env.connect(SVC_RC, 38, 48, mtu=MTU_CODES[mtu], psn_a=0x3F, timeout=8, retry=7)
    post_read(env, "A", qa, 3 * mtu - 100)
    env.post_message("A", qa, WRITE, 16 * mtu - 200)
    env.post_message("A", qa, SEND, 64)
    first = qa.start_psn
    write_first, last_write, send_psn = (pk.psn_add(first, k) for k in (3, 18, 19))

    opened = []
    steer = Steer(env, qa, first, lambda p: bool(opened))
    acked = ack_after_write_first(env, qa, steer, write_first, send_psn, opened)
    await env.ring("A", qa)
    await env.drain(timeout_ns=200_000.0)

    after = ack_past_send_point(env, qa, acked, last_write, send_psn)
    if after is not None and first_resend(env, qa, first, after) is None:
        env.problems.add(f"the READ was not asked for again at {first:#x} after the ACK")
    # one rewind for the timeout and one for the implicit NAK
    await expect_counters(env, "A", CntTimeouts=1, CntRewinds=2)
    await finish(env)


# -------------------------------------------- implicit NAK held across an exit
async def implicit_nak_across_exit(env, build):
    """QP 28 sends eleven small WRITEs, then a 478 B READ, a 3,591 B WRITE (two packets), a 319 B
    WRITE and a fetch-and-add, sixteen WQEs since its admission. QPs with a dead peer that never
    park take every other active entry. The link drops the READ's response and every later answer,
    so the timer rewinds the QP to the READ, whose resent request is answered. Another QP then
    waits in the deferred ring, so QP 28 has spent its quantum. The peer's ACK at the fetch-and-add's
    PSN is an implicit NAK: the WRITEs retire and the QP rewinds to the fetch-and-add, and then it
    leaves its entry, which lets the waiting QP in. The link doubles that ACK until then, and every
    copy, during the exit or after it, is the same gap and is dropped. Once readmitted, the QP
    sends the fetch-and-add again at its own PSN and the peer's replay cache answers it."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    mtu = 2048
    active = build.get("CTX_ENTRIES", 256) // 4
    qa, _ = await env.connect(SVC_RC, 28, 58, mtu=MTU_CODES[mtu], timeout=2, retry=7)
    dead = []
    for k in range(active - 1):
        qd, _ = await env.connect(SVC_RC, 10 + k, 30 + k, mtu=MTU_CODES[1024], sq_log=4, rq_log=4,
                                  timeout=LONG_TIMEOUT, retry=0, ahn=qa.ahn)
        dead.append(qd)
    peers = {qd.peer for qd in dead}
    env.dirs["AB"].rules.append([lambda i, p: p.dest_qp in peers, "drop", 1 << 30])
    waiting, _ = await env.connect(SVC_RC, 20, 40, mtu=MTU_CODES[1024], ahn=qa.ahn)

    target = atomic_region(env.b, 8)
    for _ in range(11):
        env.post_message("A", qa, WRITE, 64)
    read_psn = pk.psn_add(qa.start_psn, 11)
    add_psn = pk.psn_add(read_psn, 4)
    post_read(env, "A", qa, 478)
    env.post_message("A", qa, WRITE, 3591)
    env.post_message("A", qa, WRITE, 319)
    add = post_atomic(env, "A", qa, W_FETCH_ADD, target, 0, swap_add=9)

    # Round one: only the ACKs of the small WRITEs pass. Round two: READ responses pass, ACKs never,
    # and the atomic ACK only once the test's second ACK is in.
    phase = ["resend"]

    def early(p):
        return p.op == pk.ACKNOWLEDGE and pk.psn_diff(p.psn, read_psn) < 0

    def later(p):
        if p.op == pk.ACKNOWLEDGE:
            return False
        return p.op != pk.ATOMIC_ACK or phase[0] == "open"

    steer = Steer(env, qa, read_psn, later, early)
    await env.ring("A", qa)
    if not await wait_until(env, lambda: requests_of(env, qa), 20_000.0, 100.0):
        env.problems.add("QP 28 sent nothing")
    _post_dead(env, dead)
    for qd in dead:
        await env.a.ring_sq(qd)

    answered = lambda: any(e.packet.op == pk.READ_RESP_ONLY and e.action == "pass"  # noqa: E731
                           for e in env.events if e.direction == "BA" and e.packet is not None
                           and e.packet.dest_qp == qa.qpn) and steer.resent
    if not await wait_until(env, answered, 100_000.0, 100.0):
        env.problems.add("the resent READ was never answered")
    early_resends = [hex(e.packet.psn) for e in requests_of(env, qa) if pk.psn_diff(e.packet.psn, read_psn) < 0
                     and sum(1 for f in requests_of(env, qa) if f.packet.psn == e.packet.psn) > 1]
    if early_resends:
        env.problems.add(f"the small WRITEs at {early_resends} were sent again, so the timer did not rewind to "
                         "the READ")
    await env.sim.sleep(1_500.0)

    env.post_message("A", waiting, WRITE, 200)
    await env.ring("A", waiting)
    await env.sim.sleep(2_000.0)
    if requests_of(env, waiting):
        env.problems.add("the waiting QP found a free entry, so QP 28 had no reason to leave")
    # The link then doubles that ACK every ten cycles until the waiting QP has sent, so that
    # copies reach requester completion while QP 28 leaves its entry and after it has left.
    first_ack_at = env.sim.now()
    env.inject("BA", rc_ack(env, qa, add_psn, pk.CREDIT_INVALID, msn=14))
    copies = 0
    admitted_at = None
    rx = getattr(env.sides["A"], "rx", None)
    while copies < COPY_LIMIT and (admitted_at is None or env.sim.now() < admitted_at + 1_000.0):
        await env.sim.sleep(COPY_GAP_NS)
        while rx is not None and rx.full():
            await env.sim.cycles(1)
        env.inject("BA", rc_ack(env, qa, add_psn, pk.CREDIT_INVALID, msn=14))
        copies += 1
        if admitted_at is None and requests_of(env, waiting):
            admitted_at = env.sim.now()
    if admitted_at is None:
        env.problems.add("QP 28 kept its entry after the implicit NAK, so no copy of the ACK came after its exit")
    phase[0] = "open"
    resent = lambda: first_resend(env, qa, add_psn, first_ack_at) is not None  # noqa: E731
    if not await wait_until(env, resent, 60_000.0, 200.0):
        env.problems.add(f"the fetch-and-add was not sent again at {add_psn:#x}")
    await env.sim.sleep(5_000.0)
    await _flush_dead(env, dead)
    await env.drain(timeout_ns=100_000.0)

    beyond = [hex(e.packet.psn) for e in requests_of(env, qa) if pk.psn_diff(e.packet.psn, add_psn) > 0]
    if beyond:
        env.problems.add(f"QP 28 sent requests at {beyond}, past its last WQE at {add_psn:#x}")
    expect_values(env, "fetch-and-add returned", returned(add), 0)
    expect_values(env, "added word", word(target, 0), 9)
    # the timeout and the first ACK rewind, and every copy is dropped as the same gap
    await expect_counters(env, "A", CntTimeouts=1, CntRewinds=2, CntAckDrops=copies)
    await finish(env)


SCENARIOS_REQUESTER_NAKS = {
    "error_nak_while_parked": (error_nak_while_parked, {}),
    "error_nak_after_rewind": (error_nak_after_rewind, dict(backpressure=0.0, jitter_ns=0.0)),
    "error_nak_during_rnr_wait": (error_nak_during_rnr_wait, dict(backpressure=0.0, jitter_ns=0.0)),
    "implicit_nak_past_send_point": (implicit_nak_past_send_point, dict(backpressure=0.0, jitter_ns=0.0)),
    "implicit_nak_past_send_point_read": (implicit_nak_past_send_point_read, dict(backpressure=0.0, jitter_ns=0.0)),
    "implicit_nak_across_exit": (implicit_nak_across_exit, dict(backpressure=0.0, jitter_ns=0.0)),
}
