"""Top-level tests of error NAKs that reach a QP which is rewound, draining, waiting or parked."""

from env.scen_hosterr import query_qp
from env.scen_implicit_gap import QUANTUM, entry_holders
from env.scen_park import LONG_TIMEOUT, _dead_qps, _flush_dead, _post_dead
from env.scen_qp import S_QPC, forget, host_context, requests_from
from env.scen_read import ST_REM_ACCESS, ST_REM_INV_REQ, atomic_region, finish, post_atomic, post_read
from env.scen_requester_naks import CAUSE_REMOTE_NAK, PARK_IDLE_NS, ST_FLUSH, ST_REM_OP, nak, response_rule
from env.scenarios import RECOVERY_COUNTERS, WRITE, MTU_CODES, _events_match, _events_setup, expect_counters, \
    rc_ack, requests_of, wait_until
from model import packet as pk
from model.endpoint import ERR, RTS, SQD, SVC_RC
from model.events import EV_QP_FATAL, EV_SQ_DRAINED
from model.pkgdefs import PKG_DEFS as P
from model.read_atomic import W_FETCH_ADD

# An error NAK must complete its WQE within this time of its arrival
TAKE_LIMIT_NS = 5_000.0
# Answers to a resend that may have started before the move to ERR stay held this long
HOLD_NS = 20_000.0
STATUS_OF = {pk.NAK_INVALID_REQ: ST_REM_INV_REQ, pk.NAK_REMOTE_ACCESS: ST_REM_ACCESS, pk.NAK_REMOTE_OP: ST_REM_OP}
STATUS_CODES = tuple(STATUS_OF)


class Case:
    """One QP, its WQEs, and the error NAK it gets at the first PSN of recs[failed]."""

    def __init__(self, env, qa, recs, failed, code, held=None):
        self.qa = qa
        self.recs = recs
        self.held = held
        self.failed = failed
        self.code = code
        self.status = STATUS_OF[code]
        self.nak = None
        self.ack_after = None
        for k, rec in enumerate(recs):
            if k == failed:
                rec.expect_status = self.status
            elif k > failed:
                rec.expect_status = ST_FLUSH
            if k >= failed:
                env.intent.lost.add(("A", qa.qpn, rec.idx))

    def psn(self, k):
        return first_psn(self.qa, self.recs[k])

    @property
    def nak_psn(self):
        return self.psn(self.failed)

    def want(self):
        return [(rec.idx, getattr(rec, "expect_status", 0)) for rec in self.recs]


def first_psn(qa, rec):
    return next(e.first_psn for e in qa.ledger if e.idx == rec.idx)


async def inject_ack(env, qa, psn, syndrome):
    # The receive source queues two frames, so back-to-back injections wait for room
    rx = getattr(env.sides["A"], "rx", None)
    while rx is not None and rx.full():
        await env.sim.cycles(1)
    env.inject("BA", rc_ack(env, qa, psn, syndrome, msn=0))
    return env.events[-1]


async def inject_error_nak(env, case):
    case.nak = await inject_ack(env, case.qa, case.nak_psn, nak(case.code))


async def sent_through(env, cases, count, limit_ns=100_000.0):
    """Wait until every case's QP has sent its first count PSNs."""
    def done():
        return all(len({e.packet.psn for e in requests_of(env, c.qa)}) >= count for c in cases)

    if not await wait_until(env, done, limit_ns, 200.0):
        sent = {c.qa.qpn: len({e.packet.psn for e in requests_of(env, c.qa)}) for c in cases}
        env.problems.add(f"the QPs did not all send their first {count} PSNs within {limit_ns / 1000:.0f} us "
                         f"(PSNs sent by QP: {sent})")


async def collect(env, cq, cases, timeout_ns=100_000.0):
    """Poll cq for every WQE of the cases and check each QP's CQEs in order."""
    total = sum(len(c.recs) for c in cases)
    done = await env.a.poll_cq(cq, total, timeout_ns=timeout_ns)
    for c in cases:
        got = [(x["wqe_idx"], x["status"]) for x in done if x["qpn"] == c.qa.qpn and not x["is_recv"]]
        if got != c.want():
            env.problems.add(f"QP {c.qa.qpn} after NAK {nak(c.code):#x} at {c.nak_psn:#x}: CQEs (index, status) "
                             f"{got}, expected {c.want()}")


def check_taken(env, case):
    """The NAK's WQE completed soon after the NAK arrived, and the NAK's PSN never left again."""
    qa = case.qa
    arrived = env.arrival_ns(case.nak) if case.nak is not None else None
    if arrived is None:
        env.problems.add(f"QP {qa.qpn}: the error NAK never entered the engine")
        return
    entry = next(e for e in qa.ledger if e.idx == case.recs[case.failed].idx)
    if entry.retired_ns is None or entry.retired_ns - arrived > TAKE_LIMIT_NS:
        at = "never" if entry.retired_ns is None else f"{entry.retired_ns - arrived:.0f} ns after it"
        env.problems.add(f"QP {qa.qpn}: WQE {entry.idx} completed {at}, where the NAK {nak(case.code):#x} that "
                         f"arrived at {arrived:.0f} ns must complete it within {TAKE_LIMIT_NS:.0f} ns")
    again = [e.left_ns for e in requests_of(env, qa) if e.packet.psn == case.nak_psn and e.left_ns > arrived]
    if again:
        env.problems.add(f"QP {qa.qpn}: PSN {case.nak_psn:#x} sent again at {again[0]:.0f} ns, after its error "
                         f"NAK arrived at {arrived:.0f} ns")


def check_fatal(env, queue, cases, label):
    _events_match(env, queue, [(EV_QP_FATAL, c.qa.qpn, CAUSE_REMOTE_NAK) for c in cases], label, ordered=False)


def rewound_case(env, qa, count, held_from, failed, code):
    """count one-packet WRITEs whose answers from PSN index held_from on the link drops, with the
    error NAK code at the first PSN of WRITE failed."""
    start = qa.start_psn
    held = response_rule(env, lambda p: p.dest_qp == qa.qpn and pk.psn_diff(p.psn, pk.psn_add(start, held_from)) >= 0)
    recs = [env.post_message("A", qa, WRITE, 200) for _ in range(count)]
    return Case(env, qa, recs, failed, code, held)


# ---------------------------------------------------------------- quantum
class RingWrites:
    """When the engine wrote each deferred send ring entry at side A, and the QPN it wrote."""

    def __init__(self, env, build):
        self.base = env.sides["A"].driver.defer_send_base
        self.top = self.base + 4 * build.get("MAX_QPS", 65536)
        self.sim = env.sim
        self.log = []
        ram = env.sides["A"].ram_write
        self._write = ram._write
        ram._write = self._tap

    async def _tap(self, address, data):
        if self.base <= address < self.top:
            self.log.append((self.sim.now(), int.from_bytes(bytes(data[:2]), "little")))
        await self._write(address, data)

    def of(self, qpn, after_ns):
        return [t for t, q in self.log if q == qpn and t > after_ns]


def sent_between(env, qa, start_ns, end_ns):
    return [e for e in requests_of(env, qa) if start_ns < e.left_ns <= end_ns]


async def crowd(env, build, cases):
    """Fill every active entry that the cases' QPs do not take with a QP that never leaves it, ring
    the cases, and then queue one QP per case in the deferred ring, so that a case QP that leaves
    its entry is appended to the ring behind them. Returns the entry holders."""
    active = build.get("CTX_ENTRIES", 256) // 4
    holders = await entry_holders(env, active - len(cases), 20, 40, cases[0].qa.ahn)
    waiters = []
    for k in range(len(cases)):
        qw, _ = await env.connect(SVC_RC, 26 + k, 46 + k, mtu=MTU_CODES[1024], cqn_a=2, cqn_b=2,
                                  ahn=cases[0].qa.ahn)
        waiters.append(qw)
    for c in cases:
        await env.ring("A", c.qa)
    if not await wait_until(env, lambda: all(requests_of(env, c.qa) for c in cases), 20_000.0, 50.0):
        env.problems.add("the QPs under test were not all admitted beside the entry holders")
    for qw in waiters:
        for _ in range(8):
            env.post_message("A", qw, WRITE, 1024)
        await env.ring("A", qw)
    return holders


def check_left(env, ring, cases):
    """Each case QP sent nothing from its rewind to its error NAK, and was in the deferred ring when
    the NAK arrived or was still on its way there: its NAK came sooner after the rewind than the
    QPs that reached the ring before their NAK took to get there. Returns, by QPN, how long after
    the QP's append to the ring its NAK arrived."""
    times = {}
    for c in cases:
        rewound, arrived = env.arrival_ns(c.rewind), env.arrival_ns(c.nak)
        if rewound is None or arrived is None:
            env.problems.add(f"QP {c.qa.qpn}: a NAK never entered the engine")
            continue
        times[c.qa.qpn] = rewound, arrived, ring.of(c.qa.qpn, rewound)
    lags = [queued[0] - rewound for rewound, arrived, queued in times.values() if queued and queued[0] <= arrived]
    if not lags:
        env.problems.add("no QP was appended to the deferred ring between its rewind and its error NAK, so none "
                         "was seen to leave its entry on its quantum")
    reached = {}
    for c in cases:
        if c.qa.qpn not in times:
            continue
        rewound, arrived, queued = times[c.qa.qpn]
        again = sent_between(env, c.qa, rewound, arrived)
        if again:
            env.problems.add(f"QP {c.qa.qpn} sent PSN {again[0].packet.psn:#x} at {again[0].left_ns:.0f} ns, "
                             f"between its rewind at {rewound:.0f} ns and its error NAK at {arrived:.0f} ns, so it "
                             "had not left its entry")
        elif queued and queued[0] <= arrived:
            reached[c.qa.qpn] = arrived - queued[0]
        elif lags and arrived - rewound < min(lags):
            reached[c.qa.qpn] = arrived - (queued[0] if queued else rewound + min(lags))
        elif lags:
            env.problems.add(f"QP {c.qa.qpn} was not in the deferred ring when its error NAK arrived "
                             f"{arrived - rewound:.0f} ns after its rewind, while the others took {min(lags):.0f} ns "
                             "to get there")
    return reached


async def error_nak_quantum_spent(env, build):
    """QPs with no transport timer and a dead peer hold all but three active entries, and three QPs
    each post 20 one-packet WRITEs. Three more QPs then wait in the deferred send ring, so each of
    the three stops after the 16 WQEs of its quantum. The link drops every answer from PSN 12 on,
    as a responder in ERR would. A sequence-error NAK at PSN 12 rewinds each QP, which then leaves
    its entry on its spent quantum and is appended to the ring. An error NAK at PSN 14, past the
    send point, follows: right behind the rewind for the first QP (0x61), while it leaves, and
    once the QP is in the ring for the other two (0x62 at once, 0x63 1 us later). Each NAK
    completes WRITEs 12 and 13 with success and WRITE 14 with its status within 5 us, and the QP
    goes to ERR with QP_FATAL cause 1, which flushes WRITEs 15 to 19. WRITE 14 is never sent
    again. The test fails if a QP sends anything between its rewind and its error NAK, or if its
    NAK finds it neither in the ring nor on its way there."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    queues, _ = await _events_setup(env, "A")
    ring = RingWrites(env, build)
    codes = (pk.NAK_INVALID_REQ, pk.NAK_REMOTE_ACCESS, pk.NAK_REMOTE_OP)
    cases = []
    for k, code in enumerate(codes):
        qa, _ = await env.connect(SVC_RC, 10 + k, 30 + k, mtu=MTU_CODES[1024], sq_log=5, timeout=LONG_TIMEOUT,
                                  retry=7, cqn_a=1, cqn_b=1)
        cases.append(rewound_case(env, qa, 20, 12, 14, code))
    holders = await crowd(env, build, cases)

    await sent_through(env, cases, QUANTUM, 150_000.0)
    await env.sim.sleep(1_000.0)
    beyond = [c.qa.qpn for c in cases if len({e.packet.psn for e in requests_of(env, c.qa)}) > QUANTUM]
    if beyond:
        env.problems.add(f"QPs {beyond} started WQEs past their quantum, so the deferred ring was empty")
    queued = [c.qa.qpn for c in cases if ring.of(c.qa.qpn, 0.0)]
    if queued:
        env.problems.add(f"QPs {queued} went to the deferred ring before their rewind")
    if await env.a.counter("CntTimeouts"):
        env.problems.add("a QP parked or timed out before the NAKs")

    for k, c in enumerate(cases):
        c.rewind = await inject_ack(env, c.qa, c.psn(12), nak(pk.NAK_PSN_SEQ))
        if k:
            if not await wait_until(env, lambda: ring.of(c.qa.qpn, env.arrival_ns(c.rewind) or 0.0), 5_000.0, 3.0):
                env.problems.add(f"QP {c.qa.qpn} did not go to the deferred ring within 5 us of its rewind")
            await env.sim.sleep(1_000.0 * (k - 1))
        await inject_error_nak(env, c)
    await env.sim.sleep(TAKE_LIMIT_NS)

    reached = check_left(env, ring, cases)
    env.result = {f"qp{q}_nak_after_ring_write_us": t / 1000 for q, t in reached.items()}

    await collect(env, env.a.cqs[1], cases, timeout_ns=30_000.0)
    for c in cases:
        check_taken(env, c)
    check_fatal(env, queues["A"], cases, "error NAKs with the quantum spent")
    # A QP whose NAK was lost would wait out its 4.2 ms timer for answers that never come
    for c in cases:
        if any(rec.idx not in {x["wqe_idx"] for x in env.a.cqs[1].polled if x["qpn"] == c.qa.qpn}
               for rec in c.recs):
            await env.a.modify_qp(c.qa, ERR)
    await _flush_dead(env, holders)
    await env.drain(timeout_ns=300_000.0)
    await expect_counters(env, "A", CntRewinds=len(cases), CntTimeouts=0, CntAckDrops=0)
    await env.finish()


# ------------------------------------------------- NAK across a park's exit
IDLE_PERIOD_NS = 1024 * 3.0
# Error NAK times after the park was first seen, from before its decision to after the exit
PARK_OFFSETS_NS = [-600.0, -150.0, -120.0, -90.0, -60.0, -30.0, 0.0, 30.0, 60.0, 120.0, 240.0, 480.0, 960.0, 1_920.0]
PARK_CLASSES = ("before the park", "after the park, before the ring read of the waiting QP",
                "after the ring read of the waiting QP")


async def park_try(env, k, waiter, offset_ns, park_after):
    """QP 1 + k sends three one-packet WRITEs that are never answered and parks on its timer, and
    its error NAK at the second PSN comes offset_ns after the time park_after[0] after its doorbell
    at which the park was first seen. The first try has no such time yet: it finds it by polling
    TIMEOUTS and sends its NAK 3 us after. Returns the case and where the NAK landed, which the
    ring read that pops the waiting QP into the freed entry divides."""
    code = STATUS_CODES[k % len(STATUS_CODES)]
    qa, _ = await env.connect(SVC_RC, 1 + k, 1 + k, mtu=MTU_CODES[1024], sq_log=4, timeout=LONG_TIMEOUT, retry=7,
                              cqn_a=3 + k, cqn_b=1, cq_log=6, ahn=waiter.ahn)
    held = response_rule(env, lambda p, q=qa.qpn: p.dest_qp == q)
    case = Case(env, qa, [env.post_message("A", qa, WRITE, 1000) for _ in range(3)], 1, code, held)
    parks = await env.a.counter("CntTimeouts")

    # Ring at the same phase of the idle period in every try, so that the park falls at the same
    # time after the doorbell
    await env.sim.sleep(IDLE_PERIOD_NS - env.sim.now() % IDLE_PERIOD_NS)
    rung = env.sim.now()
    await env.ring("A", qa)
    if not await wait_until(env, lambda: len(requests_of(env, qa)) >= 3, 20_000.0, 30.0):
        env.problems.add(f"QP {qa.qpn} did not send its three WRITEs")
        return case, None
    env.post_message("A", waiter, WRITE, 64, inline=True)
    await env.ring("A", waiter)

    if park_after[0] is None:
        await env.sim.sleep(rung + 8 * IDLE_PERIOD_NS - env.sim.now())
        while await env.a.counter("CntTimeouts") == parks:
            if env.sim.now() - rung > 60_000.0:
                env.problems.add(f"QP {qa.qpn} did not park within 60 us of its doorbell")
                return case, None
        park_after[0] = env.sim.now() - rung
        at = env.sim.now() + 3_000.0
    else:
        at = rung + park_after[0] + offset_ns
    await env.sim.sleep(at - env.sim.now())
    await inject_error_nak(env, case)

    await collect(env, qa.cq, [case], timeout_ns=TAKE_LIMIT_NS + 1_000.0)
    check_taken(env, case)
    parked = await env.a.counter("CntTimeouts") - parks
    arrived = env.arrival_ns(case.nak) or env.sim.now()
    host = env.sides["A"].host
    popped = next((t for t, _, _ in host.read_log if t > rung), None)
    if len(qa.cq.polled) < len(case.recs):
        # A NAK that was not taken would leave the QP waiting on answers that never come
        await env.a.modify_qp(qa, ERR)
    if not (await env.a.poll_cq(waiter.cq, 1, timeout_ns=40_000.0)):
        env.problems.add(f"the waiting QP's WRITE did not complete after the try of QP {qa.qpn}")
        return case, None
    if not parked:
        return case, PARK_CLASSES[0]
    return case, PARK_CLASSES[1] if popped is None or arrived < popped else PARK_CLASSES[2]


async def error_nak_leaving_for_park(env, build):
    """QPs with no transport timer and a dead peer hold all but one active entry. In each try a new
    QP sends three one-packet WRITEs whose answers never come, another QP then waits in the
    deferred ring, and the QP parks on its timer after eight idle periods, giving its entry to the
    waiting QP. An error NAK at the second WRITE's PSN arrives at a time that the tries sweep from
    before the park's decision, through the cycles in which the park rewinds the QP to PSN 0 and
    its entry leaves, to after the exit. Wherever it lands it completes the first WRITE with
    success and the second with the NAK's status within 5 us, the QP goes to ERR with QP_FATAL
    cause 1, the third WRITE is flushed, and the second is never sent again. The sweep must have
    tries before the park (no timeout counted), after it but before the ring read that pops the
    waiting QP into the freed entry, and after that read."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    queues, _ = await _events_setup(env, "A")
    active = build.get("CTX_ENTRIES", 256) // 4
    waiter, _ = await env.connect(SVC_RC, 48, 58, mtu=MTU_CODES[1024], cqn_a=2, cqn_b=2)
    holders = await entry_holders(env, active - 1, 40, 50, waiter.ahn)
    driver = env.sides["A"].driver
    env.sides["A"].host.watched_reads.append((driver.defer_send_base,
                                              driver.defer_send_base + 4 * build.get("MAX_QPS", 65536)))
    park_after = [None]
    seen = {}
    cases = []
    for k, offset in enumerate([None] + PARK_OFFSETS_NS):
        case, where = await park_try(env, k, waiter, offset, park_after)
        cases.append(case)
        if where is None:
            break
        seen.setdefault(where, []).append(offset)
    print(f"error_nak_leaving_for_park: park seen {park_after[0]} ns after the doorbell, NAK offsets by outcome "
          f"{seen}")
    missing = [c for c in PARK_CLASSES if c not in seen]
    if missing:
        env.problems.add(f"no try landed {missing}, NAK offsets by outcome {seen}")
    check_fatal(env, queues["A"], cases, "error NAKs across a park's exit")
    await _flush_dead(env, holders)
    await env.drain(timeout_ns=200_000.0)
    # The shadow has no active table, so it never parks
    await env.finish(check_model=False)


# -------------------------------------------------------------- SQD drain
async def error_nak_sqd_drain(env, build):
    """Two QPs each post twelve one-packet WRITEs. The link passes the answers to PSNs 0 and 1
    and drops the rest, so WRITEs 2 to 9 are sent and unanswered (the limit of eight sent WQEs)
    when MODIFY_QP moves both QPs to SQD, and WRITEs 10 and 11 wait behind the drain boundary.
    The first QP gets a remote access error NAK at PSN 5, before its send point. The second gets a
    sequence-error NAK at PSN 3, which rewinds it inside the drain, and right behind it a remote
    operational error NAK at PSN 7, past its send point. Each NAK completes the WRITEs before its
    PSN with success and its own WRITE with status 10 or 11 within 5 us, and each QP goes to ERR
    with QP_FATAL cause 1, which flushes the rest."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    queues, _ = await _events_setup(env, "A")
    cases = []
    for k, (failed, code) in enumerate(((5, pk.NAK_REMOTE_ACCESS), (7, pk.NAK_REMOTE_OP))):
        qa, _ = await env.connect(SVC_RC, 14 + k, 34 + k, mtu=MTU_CODES[1024], sq_log=5, timeout=LONG_TIMEOUT,
                                  retry=7, cqn_a=1, cqn_b=1)
        cases.append(rewound_case(env, qa, 12, 2, failed, code))
        await env.ring("A", qa)
    await sent_through(env, cases, 10)
    await env.sim.sleep(2_000.0)
    beyond = [c.qa.qpn for c in cases if len({e.packet.psn for e in requests_of(env, c.qa)}) > 10]
    if beyond:
        env.problems.add(f"QPs {beyond} sent more than ten WRITEs with eight unanswered")
    for c in cases:
        await env.a.modify_qp(c.qa, SQD)
    await env.sim.sleep(1_000.0)

    await inject_error_nak(env, cases[0])
    await inject_ack(env, cases[1].qa, cases[1].psn(3), nak(pk.NAK_PSN_SEQ))
    await inject_error_nak(env, cases[1])
    await env.sim.sleep(HOLD_NS)
    for c in cases:
        c.held[2] = 0
    await collect(env, env.a.cqs[1], cases)
    for c in cases:
        check_taken(env, c)
    # Whether a QP that leaves SQD for ERR still raises SQ_DRAINED is not specified, so such an
    # entry is reported and set aside.
    got = queues["A"].poll()
    drained = [(e.event_type, e.number) for e in got if e.event_type == EV_SQ_DRAINED]
    if drained:
        env.result = dict(sq_drained_entries=len(drained))
    fatal = sorted((e.event_type, e.number, e.cause) for e in got if e.event_type != EV_SQ_DRAINED)
    want = sorted((EV_QP_FATAL, c.qa.qpn, CAUSE_REMOTE_NAK) for c in cases)
    if fatal != want:
        env.problems.add(f"error NAKs during an SQD drain: events {fatal} besides SQ_DRAINED, expected {want}")
    await env.drain(timeout_ns=100_000.0)
    await expect_counters(env, "A", CntRewinds=1, CntTimeouts=0, CntAckDrops=0)
    await env.finish()


# -------------------------------------------------- no transport timer
async def error_nak_without_timer(env, build):
    """A QP with ACK timeout code 0, so it has no transport timer, sends eight one-packet WRITEs
    whose answers the link drops. A sequence-error NAK at PSN 2 rewinds it, and right behind it an
    invalid request NAK arrives at PSN 6, past its send point. Nothing but that NAK can complete
    WRITE 6: it must complete WRITEs 2 to 5 with success and WRITE 6 with status 9 within 5 us,
    and move the QP to ERR, which flushes WRITE 7."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    queues, _ = await _events_setup(env, "A")
    qa, _ = await env.connect(SVC_RC, 16, 36, mtu=MTU_CODES[1024], sq_log=4, timeout=0, retry=7, cqn_a=1, cqn_b=1)
    case = rewound_case(env, qa, 8, 0, 6, pk.NAK_INVALID_REQ)
    await env.ring("A", qa)
    await sent_through(env, [case], 8)
    await env.sim.sleep(3_000.0)

    await inject_ack(env, qa, case.psn(2), nak(pk.NAK_PSN_SEQ))
    await inject_error_nak(env, case)
    await env.sim.sleep(HOLD_NS)
    case.held[2] = 0
    await collect(env, env.a.cqs[1], [case])
    check_taken(env, case)
    check_fatal(env, queues["A"], [case], "error NAK without a transport timer")
    await env.drain(timeout_ns=100_000.0)
    await expect_counters(env, "A", CntRewinds=1, CntTimeouts=0, CntAckDrops=0)
    await env.finish()


# --------------------------------------------------- READ and atomic
async def error_nak_read_atomic_after_rewind(env, build):
    """Two QPs each send a WRITE, a WRITE, then a 3-packet READ (PSNs 2 to 4) or a fetch-and-add
    (PSN 2), then a WRITE. The link passes the answer to PSN 0 only. A sequence-error NAK at PSN 1
    rewinds each QP, and right behind it comes a remote access error NAK at the READ's PSN, or a
    remote operational error NAK at the atomic's, past the send point. The second WRITE completes
    with success, the READ with status 10 and the atomic with status 11, within 5 us, and the last
    WRITE is flushed. The READ's buffer is never written."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    queues, _ = await _events_setup(env, "A")
    mtu = 1024
    cases = []
    target = atomic_region(env.b, 8)
    for k, code in enumerate((pk.NAK_REMOTE_ACCESS, pk.NAK_REMOTE_OP)):
        qa, _ = await env.connect(SVC_RC, 17 + k, 37 + k, mtu=MTU_CODES[mtu], sq_log=4, timeout=LONG_TIMEOUT,
                                  retry=7, cqn_a=1, cqn_b=1)
        start = qa.start_psn
        held = response_rule(env, lambda p, q=qa.qpn, s=start: p.dest_qp == q and pk.psn_diff(p.psn, s) >= 1)
        recs = [env.post_message("A", qa, WRITE, 300) for _ in range(2)]
        if k == 0:
            recs.append(post_read(env, "A", qa, 3 * mtu - 100))
        else:
            recs.append(post_atomic(env, "A", qa, W_FETCH_ADD, target, 0, swap_add=5))
        recs.append(env.post_message("A", qa, WRITE, 300))
        cases.append(Case(env, qa, recs, 2, code, held))
    read = cases[0].recs[2]
    read_ranges = [(a, a + n) for a, n in read.sink.pieces(0, read.length)]
    if env.mode == "rtl":
        env.sides["A"].host.watched += read_ranges
    for c in cases:
        await env.ring("A", c.qa)
    # A READ request is one packet, so each QP sends four
    await sent_through(env, cases, 4)
    await env.sim.sleep(3_000.0)

    for c in cases:
        await inject_ack(env, c.qa, c.psn(1), nak(pk.NAK_PSN_SEQ))
        await inject_error_nak(env, c)
    await env.sim.sleep(HOLD_NS)
    for c in cases:
        c.held[2] = 0
    await collect(env, env.a.cqs[1], cases)
    for c in cases:
        check_taken(env, c)
    # The event queue and its MSI address are watched too
    read_writes = [w for w in env.sides["A"].host.watch_log if env.mode == "rtl" and
                   any(lo < w[1] + w[2] and w[1] < hi for lo, hi in read_ranges)]
    if read_writes:
        env.problems.add(f"the failed READ's buffer was written {len(read_writes)} times")
    check_fatal(env, queues["A"], cases, "error NAKs at a READ and an atomic")
    await env.drain(timeout_ns=100_000.0)
    await expect_counters(env, "A", CntRewinds=2, CntTimeouts=0, CntAckDrops=0)
    await finish(env)


# -------------------------------------------------- ACK past the NAK
async def error_nak_then_later_ack(env, build):
    """A QP sends eight one-packet WRITEs whose answers the link drops. A sequence-error NAK at
    PSN 2 rewinds it, a remote access error NAK follows at PSN 5, past the send point, and 2 us
    later an ACK at PSN 7, past the NAK, arrives. The error NAK completes WRITEs 2 to 4 with
    success and WRITE 5 with status 10 within 5 us and moves the QP to ERR, so the ACK completes
    nothing and WRITEs 6 and 7 are flushed."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    queues, _ = await _events_setup(env, "A")
    qa, _ = await env.connect(SVC_RC, 18, 38, mtu=MTU_CODES[1024], sq_log=4, timeout=LONG_TIMEOUT, retry=7,
                              cqn_a=1, cqn_b=1)
    case = rewound_case(env, qa, 8, 0, 5, pk.NAK_REMOTE_ACCESS)
    await env.ring("A", qa)
    await sent_through(env, [case], 8)
    await env.sim.sleep(3_000.0)

    await inject_ack(env, qa, case.psn(2), nak(pk.NAK_PSN_SEQ))
    await inject_error_nak(env, case)
    await env.sim.sleep(2_000.0)
    await inject_ack(env, qa, case.psn(7), pk.CREDIT_INVALID)
    await env.sim.sleep(HOLD_NS)
    case.held[2] = 0
    await collect(env, env.a.cqs[1], [case])
    check_taken(env, case)
    check_fatal(env, queues["A"], [case], "error NAK and a later ACK")
    await env.drain(timeout_ns=100_000.0)
    await expect_counters(env, "A", CntRewinds=1, CntTimeouts=0)
    # The ACK reaches a QP in ERR
    env.counter_groups.append(("CntRxPackets", "CntDropQpState"))
    await env.finish()


# ------------------------------------------------------------ two QPs
async def error_naks_two_qps(env, build):
    """Two QPs each send eight one-packet WRITEs whose answers the link drops. Each is rewound by a
    sequence-error NAK at PSN 2, and then both error NAKs, invalid request at PSN 5 of the first
    and remote operational error at PSN 6 of the second, enter the engine back to back. Each
    completes the WRITEs before its PSN with success and its own with status 9 or 11 within 5 us,
    and each QP goes to ERR with QP_FATAL cause 1, which flushes the rest."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    queues, _ = await _events_setup(env, "A")
    cases = []
    for k, (failed, code) in enumerate(((5, pk.NAK_INVALID_REQ), (6, pk.NAK_REMOTE_OP))):
        qa, _ = await env.connect(SVC_RC, 19 + k, 39 + k, mtu=MTU_CODES[1024], sq_log=4, timeout=LONG_TIMEOUT,
                                  retry=7, cqn_a=1, cqn_b=1)
        cases.append(rewound_case(env, qa, 8, 0, failed, code))
        await env.ring("A", qa)
    await sent_through(env, cases, 8)
    await env.sim.sleep(3_000.0)

    for c in cases:
        await inject_ack(env, c.qa, c.psn(2), nak(pk.NAK_PSN_SEQ))
    for c in cases:
        await inject_error_nak(env, c)
    await env.sim.sleep(HOLD_NS)
    for c in cases:
        c.held[2] = 0
    await collect(env, env.a.cqs[1], cases)
    for c in cases:
        check_taken(env, c)
    check_fatal(env, queues["A"], cases, "error NAKs on two QPs")
    await env.drain(timeout_ns=100_000.0)
    await expect_counters(env, "A", CntRewinds=2, CntTimeouts=0, CntAckDrops=0)
    await env.finish()


# ---------------------------------------------------- QUERY_QP and next_psn
def context_log(env, qa):
    """(time, next_psn, state) of every write of the QP's context entry to host memory."""
    base = env.a.qpc_base + 128 * qa.qpn
    image = bytearray(env.a.mem.read(base, 96))
    out = []
    for when, addr, length, data in env.sides["A"].host.watch_log:
        lo, hi = max(addr, base), min(addr + length, base + 96)
        if lo >= hi:
            continue
        image[lo - base:hi - base] = data[lo - addr:hi - addr]
        ctx = S_QPC.unpack(S_QPC.from_bytes(bytes(image)))
        out.append((when, ctx["req"]["next_psn"], ctx["common"]["state"]))
    return out


def sent_since(env, qa, rewind_psn, since_ns, at_ns):
    """The PSN after the highest one the QP sent from since_ns to at_ns, counted from rewind_psn,
    or rewind_psn if it sent nothing."""
    offsets = [pk.psn_diff(e.packet.psn, rewind_psn) for e in requests_of(env, qa) if since_ns < e.left_ns <= at_ns]
    return pk.psn_add(rewind_psn, max([o + 1 for o in offsets if o >= 0], default=0))


async def error_nak_query_qp(env, build):
    """A QP sends four one-packet WRITEs whose answers the link drops, and QPs with a dead peer
    take every other active entry, so it parks on its timer, rewound to PSN 0. An invalid request
    NAK then arrives at PSN 2, past its send point. From then on QUERY_QP runs on the QP and on the
    dead QPs, whose locks make the cache write lines back. Every QUERY_QP of the QP shows RTS until
    the NAK is taken and ERR after it, ERR at the latest 5 us after the NAK. WRITEs 0 and 1
    complete with success, WRITE 2 with status 9 and WRITE 3 is flushed. Every write of the QP's
    context to host memory after the NAK, and the context that DESTROY_QP leaves, holds a next_psn
    no further than the PSN after the highest one the QP has sent since the park."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    queues, _ = await _events_setup(env, "A")
    qa, _ = await env.connect(SVC_RC, 1, 2, mtu=MTU_CODES[1024], sq_log=4, timeout=LONG_TIMEOUT, retry=7,
                              cqn_a=1, cqn_b=1)
    stuck = await _dead_qps(env, 9, 3, 13, qa.ahn)
    case = rewound_case(env, qa, 4, 0, 2, pk.NAK_INVALID_REQ)
    if env.mode == "rtl":
        base = env.a.qpc_base + 128 * qa.qpn
        env.sides["A"].host.watched.append((base, base + 128))
    await env.ring("A", qa)
    await sent_through(env, [case], 4)
    last_sent = max(e.left_ns for e in requests_of(env, qa))

    await env.sim.sleep(PARK_IDLE_NS + 5_000.0)
    _post_dead(env, stuck)
    for qd in stuck:
        await env.a.ring_sq(qd)
    if not await wait_until(env, lambda: all(requests_from(env, "AB", q.peer) for q in stuck), 200_000.0):
        env.problems.add("QPs with a dead peer were never admitted, so the QP did not park")
    if env.mode == "rtl" and await env.a.counter("CntTimeouts") < 1:
        env.problems.add("no QP parked")
    if len(requests_of(env, qa)) > 4:
        env.problems.add("the QP sent again before its NAK, so it timed out instead of parking")

    await inject_error_nak(env, case)
    nak_sent = env.sim.now()
    states = []
    others = [q.qpn for q in stuck]
    turn = 0
    while env.sim.now() - nak_sent < 2 * TAKE_LIMIT_NS:
        issued = env.sim.now()
        state, _ = await query_qp(env.a, qa.qpn) if env.mode == "rtl" else (ERR, 0)
        states.append((issued, state))
        for _ in range(3):
            await query_qp(env.a, others[turn % len(others)]) if env.mode == "rtl" else None
            turn += 1
    arrived = env.arrival_ns(case.nak) or nak_sent
    shown = [s for _, s in states]
    if any(s not in (RTS, ERR) for s in shown) or ERR not in shown or shown[shown.index(ERR):].count(RTS):
        env.problems.add(f"QUERY_QP states after the NAK {shown}, expected RTS and then ERR only")
    late = [t - arrived for t, s in states if s != ERR and t - arrived > TAKE_LIMIT_NS]
    if late:
        env.problems.add(f"QUERY_QP issued {late[0]:.0f} ns after the NAK's arrival did not yet show ERR")

    await env.sim.sleep(HOLD_NS)
    case.held[2] = 0
    await collect(env, env.a.cqs[1], [case])
    check_taken(env, case)
    check_fatal(env, queues["A"], [case], "error NAK to a parked QP under QUERY_QP")
    await _flush_dead(env, stuck)
    await env.drain(timeout_ns=200_000.0)

    # The park rewound the QP to its first PSN, and it sent nothing else before the NAK
    if env.mode == "rtl":
        await env.a.command(P.CmdDestroyQp, qa.qpn)
        destroyed = env.sim.now()
        for when, next_psn, state in context_log(env, qa):
            if when < arrived:
                continue
            limit = sent_since(env, qa, qa.start_psn, last_sent, when)
            if not 0 <= pk.psn_diff(next_psn, qa.start_psn) <= pk.psn_diff(limit, qa.start_psn):
                env.problems.add(f"context written at {when:.0f} ns (state {state}) holds next_psn {next_psn:#x}, "
                                 f"outside {qa.start_psn:#x} to {limit:#x}, the PSNs sent since the park")
        next_psn = host_context(env.a, qa.qpn)["req"]["next_psn"]
        limit = sent_since(env, qa, qa.start_psn, last_sent, destroyed)
        if not 0 <= pk.psn_diff(next_psn, qa.start_psn) <= pk.psn_diff(limit, qa.start_psn):
            env.problems.add(f"after DESTROY_QP the context holds next_psn {next_psn:#x}, outside "
                             f"{qa.start_psn:#x} to {limit:#x}, the PSNs sent since the park")
        env.result = dict(context_writes_after_nak=len([w for w in context_log(env, qa) if w[0] >= arrived]))
        forget(env, "A", [qa.qpn])
    await env.finish(check_model=False)


SCENARIOS_ERROR_NAK_STATES = {
    "error_nak_quantum_spent": (error_nak_quantum_spent, dict(backpressure=0.0, jitter_ns=0.0)),
    "error_nak_leaving_for_park": (error_nak_leaving_for_park, dict(backpressure=0.0, jitter_ns=0.0)),
    "error_nak_sqd_drain": (error_nak_sqd_drain, dict(backpressure=0.0, jitter_ns=0.0)),
    "error_nak_without_timer": (error_nak_without_timer, dict(backpressure=0.0, jitter_ns=0.0)),
    "error_nak_read_atomic_after_rewind": (error_nak_read_atomic_after_rewind, dict(backpressure=0.0, jitter_ns=0.0)),
    "error_nak_then_later_ack": (error_nak_then_later_ack, dict(backpressure=0.0, jitter_ns=0.0)),
    "error_naks_two_qps": (error_naks_two_qps, dict(backpressure=0.0, jitter_ns=0.0)),
    "error_nak_query_qp": (error_nak_query_qp, {}),
}
