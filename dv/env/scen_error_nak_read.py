"""Top-level tests of error NAKs at READs and atomics after implicit NAKs, timeouts and exits."""

from env.scen_error_nak_states import Case, TAKE_LIMIT_NS, check_fatal, check_taken, collect, first_psn, \
    inject_ack, inject_error_nak
from env.scen_hosterr import query_qp
from env.scen_implicit_gap import FILLERS, SHORT_TICK, entry_holders
from env.scen_park import LONG_TIMEOUT, _flush_dead
from env.scen_read import atomic_region, finish, post_atomic, post_read
from env.scen_requester_naks import nak, response_rule
from env.scenarios import RECOVERY_COUNTERS, WRITE, MTU_CODES, _events_match, _events_setup, expect_counters, \
    requests_of, responses_to, wait_until
from env.scen_requester import set_tick
from model import packet as pk
from model.endpoint import RTS, SVC_RC
from model.read_atomic import W_FETCH_ADD

MTU = 1024
READ_OPS = (pk.READ_RESP_FIRST, pk.READ_RESP_MIDDLE, pk.READ_RESP_LAST, pk.READ_RESP_ONLY)
# 2^7 ticks of 48 ns, about 6 us
ATOMIC_TIMEOUT = 7
# 2^8 ticks of 48 ns, about 12 us, so that the READ's responses beat the timer
DRAIN_TIMEOUT = 8


class InsideCase(Case):
    """A Case whose error NAK lies offset PSNs into the failed WQE instead of at its first PSN."""

    def __init__(self, env, qa, recs, failed, code, held, offset):
        super().__init__(env, qa, recs, failed, code, held)
        self.offset = offset

    @property
    def nak_psn(self):
        return pk.psn_add(self.psn(self.failed), self.offset)


def read_gate(env, qa, first, passes):
    """Drop every response to qa from PSN first on, except the first READ response at each offset
    in passes, which is kept in the returned list. The rule is returned as well."""
    passed = []

    def dropped(p):
        offset = pk.psn_diff(p.psn, first)
        if p.dest_qp != qa.qpn or offset < 0:
            return False
        if p.op in READ_OPS and offset in passes and offset not in [k for k, _ in passed]:
            passed.append((offset, p))
            return False
        return True

    return response_rule(env, dropped), passed


def read_requests_after(env, qa, case, after_ns):
    """PSNs of READ requests of the case's READ that left after after_ns."""
    read = case.recs[case.failed]
    first = first_psn(qa, read)
    last = pk.psn_add(first, -(-read.length // MTU) - 1)
    return [hex(e.packet.psn) for e in requests_of(env, qa) if e.packet.op == pk.READ_REQUEST
            and e.left_ns > after_ns and pk.psn_diff(e.packet.psn, first) >= 0 and pk.psn_diff(e.packet.psn, last) <= 0]


def check_not_asked_again(env, case):
    arrived = env.arrival_ns(case.nak) if case.nak is not None else None
    if arrived is None:
        return
    again = read_requests_after(env, case.qa, case, arrived)
    if again:
        env.problems.add(f"QP {case.qa.qpn}: the READ was asked for again at {again} after its error NAK arrived "
                         f"at {arrived:.0f} ns")


async def recovery(env):
    return {name: await env.a.counter(name) for name in RECOVERY_COUNTERS}


# ----------------------------------------------------- NAK inside a READ after the drain
async def error_nak_inside_read_after_drain(env, build):
    """QPs whose peer drops every request hold every other active entry. The QP sends its whole
    quantum, fourteen inline WRITEs, a 4-packet READ (PSNs f to f + 3) and a WRITE, while another
    QP waits in the deferred ring. The link passes only the READ's response at f + 1 from f on,
    so that Middle is an implicit NAK that rewinds the QP to f, the READ's first PSN. With its
    quantum spent the QP cannot start the READ again, so it leaves its entry, which the waiting
    QP then takes. The peer's remote access error NAK at f + 2 then arrives. It lies inside the
    READ, so the READ completes with status 10 within 5 us, the WRITE behind it is flushed, the
    QP goes to ERR with QP_FATAL cause 1, and the READ is never asked for again."""
    env.extra_counters = RECOVERY_COUNTERS
    env.counters_checked = RECOVERY_COUNTERS
    await env.setup()
    queues, _ = await _events_setup(env, "A")
    await set_tick(env, SHORT_TICK)
    active = build.get("CTX_ENTRIES", 256) // 4
    qa, _ = await env.connect(SVC_RC, 40, 41, mtu=MTU_CODES[MTU], sq_log=5, cqn_a=1, cqn_b=1, timeout=DRAIN_TIMEOUT,
                              retry=7)
    holders = await entry_holders(env, active - 1, 10, 20, qa.ahn)

    recs = [env.post_message("A", qa, WRITE, 32, inline=True) for _ in range(FILLERS)]
    recs.append(post_read(env, "A", qa, 4 * MTU - 100))
    recs.append(env.post_message("A", qa, WRITE, 300))
    first = pk.psn_add(qa.start_psn, FILLERS)
    held, passed = read_gate(env, qa, first, (1,))
    case = InsideCase(env, qa, recs, FILLERS, pk.NAK_REMOTE_ACCESS, held, 2)
    await env.ring("A", qa)
    if not await wait_until(env, lambda: requests_of(env, qa), 20_000.0, 30.0):
        env.problems.add(f"QP {qa.qpn} sent nothing")
    waiting = await entry_holders(env, 1, 30, 31, qa.ahn)

    # The implicit NAK, then the exit
    if not await wait_until(env, lambda: passed, 60_000.0, 30.0):
        env.problems.add(f"the READ's response at {pk.psn_add(first, 1):#x} never came")
    gap_at = env.sim.now()
    if not await wait_until(env, lambda: requests_of(env, waiting[0]), 60_000.0, 30.0):
        env.problems.add(f"the waiting QP never got an entry, so QP {qa.qpn} did not leave its entry")
    left_at = env.sim.now()
    before = await recovery(env)
    implicit = before["CntRewinds"] - before["CntTimeouts"]
    if implicit != 1:
        env.problems.add(f"counters {before} before the NAK, where the Middle response at {pk.psn_add(first, 1):#x} "
                         f"must have been taken as exactly one implicit NAK")
    if any(e.left_ns > left_at for e in requests_of(env, qa)):
        env.problems.add(f"QP {qa.qpn} sent again after the waiting QP took its entry, so it was readmitted")
    env.result = dict(exit_after_gap_us=(left_at - gap_at) / 1000.0, timeouts_before_nak=before["CntTimeouts"])

    await inject_error_nak(env, case)
    await env.sim.sleep(TAKE_LIMIT_NS)
    await collect(env, env.a.cqs[1], [case], timeout_ns=20_000.0)
    check_taken(env, case)
    check_fatal(env, queues["A"], [case], "error NAK inside a READ after the exit's drain")
    await _flush_dead(env, holders + waiting)
    await env.drain(timeout_ns=100_000.0)
    check_not_asked_again(env, case)
    await finish(env)


# ------------------------------------------- NAK inside a READ with implicit_nak set, active
async def error_nak_inside_read_implicit_active(env, build):
    """A QP sends a 4-packet READ (PSNs f to f + 3) and a WRITE. The link passes the READ's
    responses at f and f + 2 and drops every other answer, so the Middle at f + 2 is an implicit
    NAK: the QP rewinds to f + 1 and asks for the READ again from there. A second copy of the
    Middle is then dropped as the same gap, which shows implicit_nak set. The peer's remote
    access error NAK at f + 3, the READ's last PSN, then arrives while the QP keeps its entry.
    The READ completes with status 10 within 5 us, the WRITE is flushed, the QP goes to ERR with
    QP_FATAL cause 1, and the READ is never asked for again."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    queues, _ = await _events_setup(env, "A")
    qa, _ = await env.connect(SVC_RC, 44, 45, mtu=MTU_CODES[MTU], sq_log=4, cqn_a=1, cqn_b=1, timeout=LONG_TIMEOUT,
                              retry=7)
    recs = [post_read(env, "A", qa, 4 * MTU - 100), env.post_message("A", qa, WRITE, 300)]
    first = qa.start_psn
    held, passed = read_gate(env, qa, first, (0, 2))
    case = InsideCase(env, qa, recs, 0, pk.NAK_REMOTE_ACCESS, held, 3)
    await env.ring("A", qa)

    resume = pk.psn_add(first, 1)
    asked = lambda: any(e.packet.op == pk.READ_REQUEST and e.packet.psn == resume  # noqa: E731
                        for e in requests_of(env, qa))
    if not await wait_until(env, lambda: len(passed) == 2 and asked(), 40_000.0, 30.0):
        env.problems.add(f"the implicit NAK did not ask for the READ again from {resume:#x}")
    await env.sim.sleep(1_000.0)
    before = await recovery(env)
    copy = passed[-1][1] if len(passed) == 2 else None
    if copy is not None:
        env.inject("BA", copy)
    await env.sim.sleep(1_000.0)
    after = await recovery(env)
    if (before["CntRewinds"], before["CntTimeouts"]) != (1, 0) or after["CntAckDrops"] - before["CntAckDrops"] != 1 \
            or after["CntRewinds"] != before["CntRewinds"]:
        env.problems.add(f"counters {before} after the implicit NAK and {after} after a copy of its Middle response, "
                         f"expected one rewind and then one ACK drop")

    await inject_error_nak(env, case)
    await env.sim.sleep(TAKE_LIMIT_NS)
    await collect(env, env.a.cqs[1], [case], timeout_ns=20_000.0)
    check_taken(env, case)
    check_fatal(env, queues["A"], [case], "error NAK inside a READ with implicit_nak set")
    await env.drain(timeout_ns=100_000.0)
    check_not_asked_again(env, case)
    await expect_counters(env, "A", CntRewinds=1, CntTimeouts=0, CntAckDrops=1)
    await finish(env)


# ------------------------------------------------- NAK at an atomic after a timeout
async def error_nak_at_atomic_parked(env, build):
    """A QP sends a 16-packet WRITE, a fetch-and-add and a WRITE, and the link drops every answer.
    The fetch-and-add keeps the QP from parking, so its transport timer runs out and rewinds it to
    the first WRITE. As soon as that WRITE's first packet leaves again, the peer's remote
    operational error NAK at the fetch-and-add's PSN arrives, past the send point. The first WRITE
    completes with success and the fetch-and-add with status 11 within 5 us, the last WRITE is
    flushed, the QP goes to ERR with QP_FATAL cause 1, and the fetch-and-add is never sent again."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    queues, _ = await _events_setup(env, "A")
    await set_tick(env, SHORT_TICK)
    qa, _ = await env.connect(SVC_RC, 46, 47, mtu=MTU_CODES[MTU], sq_log=4, cqn_a=1, cqn_b=1, timeout=ATOMIC_TIMEOUT,
                              retry=7)
    target = atomic_region(env.b, 8)
    recs = [env.post_message("A", qa, WRITE, 16 * MTU - 200),
            post_atomic(env, "A", qa, W_FETCH_ADD, target, 0, swap_add=3),
            env.post_message("A", qa, WRITE, 300)]
    held = response_rule(env, lambda p: p.dest_qp == qa.qpn)
    case = Case(env, qa, recs, 1, pk.NAK_REMOTE_OP, held)
    first = qa.start_psn
    await env.ring("A", qa)

    resent = lambda: sum(1 for e in requests_of(env, qa) if e.packet.psn == first) >= 2  # noqa: E731
    if not await wait_until(env, resent, 60_000.0, 10.0):
        env.problems.add(f"the QP never sent {first:#x} again, so its timer did not rewind it")
    await inject_error_nak(env, case)
    await env.sim.sleep(200.0)
    arrived = env.arrival_ns(case.nak)
    early = [e.left_ns for e in requests_of(env, qa) if e.packet.psn == case.nak_psn]
    if arrived is None or len(early) > 1 and early[1] < arrived:
        env.problems.add(f"the fetch-and-add at {case.nak_psn:#x} was sent again before its NAK arrived, so the NAK "
                         f"was not past the send point")
    counts = await recovery(env)
    if counts["CntTimeouts"] != 1:
        env.problems.add(f"counters {counts} after the NAK, expected the one timeout that rewound the QP")

    await env.sim.sleep(TAKE_LIMIT_NS)
    await collect(env, env.a.cqs[1], [case], timeout_ns=20_000.0)
    check_taken(env, case)
    check_fatal(env, queues["A"], [case], "error NAK at an atomic after a timeout")
    await env.drain(timeout_ns=100_000.0)
    await expect_counters(env, "A", CntRewinds=1, CntTimeouts=1, CntAckDrops=0)
    await finish(env)


# ------------------------------------------------- error NAK past a READ with a gap
async def error_nak_past_read_gap(env, build):
    """A QP sends a 3-packet READ (PSNs f to f + 2) and two WRITEs (f + 3, f + 4). The link passes
    the READ's First response and drops every other answer, and the peer's remote access error
    NAK at f + 3 then arrives. Responses missing before it make it an implicit NAK for the READ:
    the QP rewinds to f + 1, asks for the READ again from there at raddr + MTU, and sends the
    WRITE at f + 3 again, and the NAK has no other effect. The link then passes every answer,
    all three WQEs complete with success, the QP stays in RTS and raises no event."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    queues, _ = await _events_setup(env, "A")
    qa, _ = await env.connect(SVC_RC, 48, 49, mtu=MTU_CODES[MTU], sq_log=4, cqn_a=1, cqn_b=1, timeout=LONG_TIMEOUT,
                              retry=7)
    length = 3 * MTU - 100
    read = post_read(env, "A", qa, length)
    recs = [read, env.post_message("A", qa, WRITE, 300), env.post_message("A", qa, WRITE, 300)]
    first = qa.start_psn
    resume, failed = pk.psn_add(first, 1), pk.psn_add(first, 3)
    held, passed = read_gate(env, qa, first, (0,))
    await env.ring("A", qa)
    # The peer's own answer to the last WRITE must have met the link before the NAK
    last = pk.psn_add(first, 4)
    answered = lambda: passed and any(e.packet.psn == last for e in responses_to(env, qa))  # noqa: E731
    if not await wait_until(env, answered, 40_000.0, 100.0):
        env.problems.add(f"the READ's First response or the ACK at {last:#x} never came")
    await env.sim.sleep(500.0)

    code = nak(pk.NAK_REMOTE_ACCESS)
    error = await inject_ack(env, qa, failed, code)
    arrived = env.arrival_ns(error) or env.sim.now()
    held[2] = 0
    done = await env.a.poll_cq(env.a.cqs[1], len(recs), timeout_ns=50_000.0)
    got = [(c["wqe_idx"], c["status"]) for c in done if c["qpn"] == qa.qpn]
    want = [(rec.idx, 0) for rec in recs]
    if got != want:
        env.problems.add(f"after NAK {code:#x} at {failed:#x}, past the READ: CQEs (index, status) {got}, "
                         f"expected {want}")
    again = [e.packet for e in requests_of(env, qa) if e.left_ns > arrived]
    asked = next((p for p in again if p.op == pk.READ_REQUEST), None)
    if asked is None or asked.psn != resume or asked.reth is None \
            or (asked.reth[0], asked.reth[2]) != (read.raddr + MTU, length - MTU):
        shown = None if asked is None else (hex(asked.psn), asked.reth and (hex(asked.reth[0]), asked.reth[2]))
        env.problems.add(f"READ asked for again as {shown}, expected PSN {resume:#x} at "
                         f"{read.raddr + MTU:#x} for {length - MTU} B")
    if not any(p.psn == failed for p in again):
        env.problems.add(f"the WRITE at {failed:#x}, the NAK's PSN, was not sent again")
    if env.mode == "rtl":
        state, _ = await query_qp(env.a, qa.qpn)
        if state != RTS:
            env.problems.add(f"QP state {state} after the implicit NAK, expected RTS")
    _events_match(env, queues["A"], [], "error NAK past a READ with a gap")
    await env.drain(timeout_ns=100_000.0)
    await expect_counters(env, "A", CntRewinds=1, CntTimeouts=0, CntAckDrops=0)
    await finish(env)


SCENARIOS_ERROR_NAK_READ = {
    "error_nak_inside_read_after_drain": (error_nak_inside_read_after_drain, dict(backpressure=0.0, jitter_ns=0.0)),
    "error_nak_inside_read_implicit_active": (error_nak_inside_read_implicit_active,
                                              dict(backpressure=0.0, jitter_ns=0.0)),
    "error_nak_at_atomic_parked": (error_nak_at_atomic_parked, dict(backpressure=0.0, jitter_ns=0.0)),
    "error_nak_past_read_gap": (error_nak_past_read_gap, dict(backpressure=0.0, jitter_ns=0.0)),
}
