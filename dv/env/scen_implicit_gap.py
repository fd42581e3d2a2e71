"""Top-level tests of implicit NAKs for a READ or atomic at una_psn while its QP leaves its entry."""

from env.scen_park import _flush_dead
from env.scen_read import atomic_region, finish, post_atomic, returned, word
from env.scen_requester import set_tick
from env.scenarios import RECOVERY_COUNTERS, WRITE, MTU_CODES, requests_of, wait_until
from model import packet as pk
from model.endpoint import ERR, SVC_RC
from model.read_atomic import W_FETCH_ADD

ST_FLUSH = 5
SHORT_TICK = 16
# 2^6 ticks of 48 ns, about 3 us
GAP_TIMEOUT = 6
# no transport timer, so the QPs that hold the other entries never time out or park
NO_TIMER = 0
QUANTUM = 16
FILLERS = QUANTUM - 2


def hold_responses(env, predicate, held):
    """Keep back the responses to side A that predicate picks, in held, for the test to inject."""

    def pick(_index, p):
        if p.op in pk.RESPONSE_OPS and predicate(p):
            held.append(p)
            return True
        return False

    rule = [pick, "drop", 1 << 30]
    env.dirs["BA"].rules.insert(0, rule)
    return rule


async def entry_holders(env, count, first_qpn, first_peer, ahn):
    """QPs whose peer drops every request and whose one WRITE never times out, so each keeps its
    active entry until the test moves it to ERR."""
    qps = []
    for k in range(count):
        qa, _ = await env.connect(SVC_RC, first_qpn + k, first_peer + k, mtu=MTU_CODES[1024], sq_log=4, rq_log=4,
                                  timeout=NO_TIMER, retry=0, ahn=ahn)
        qps.append(qa)
    peers = {qa.peer for qa in qps}
    env.dirs["AB"].rules.append([lambda _i, p: p.dest_qp in peers, "drop", 1 << 30])
    for qa in qps:
        rec = env.post_message("A", qa, WRITE, 1500)
        rec.expect_status = ST_FLUSH
        env.intent.lost.add(("A", qa.qpn, rec.idx))
        await env.a.ring_sq(qa)
    return qps


async def counters(env):
    return {name: await env.a.counter(name) for name in RECOVERY_COUNTERS}


def first_left(env, qa, psn, after_ns=0.0):
    return next((e.left_ns for e in requests_of(env, qa) if e.packet.psn == psn and e.left_ns > after_ns), None)


class GapTry:
    """One QP that sends FILLERS inline WRITEs, a fetch-and-add at PSN a and an inline WRITE at
    a + 1, its whole quantum while another QP waits in the deferred ring. The link drops the atomic
    ACK and holds the ACK at a + 1, so the transport timer rewinds the QP to the fetch-and-add and
    it leaves its entry. The held ACK is released delay_ns after the WRITE at a + 1 first left."""

    def __init__(self, env, qa, first_psn, target, offset):
        self.env = env
        self.qa = qa
        self.first_psn = first_psn
        # one target region, so that the peer's key checks hit its translation cache
        sink = env.b.reg_mr(32 * (FILLERS + 1))
        self.recs = [env.post_message("A", qa, WRITE, 32, inline=True, dst_mr=sink, dst_offset=32 * k)
                     for k in range(FILLERS)]
        self.add_psn = pk.psn_add(first_psn, FILLERS)
        self.write_psn = pk.psn_add(self.add_psn, 1)
        self.add = post_atomic(env, "A", qa, W_FETCH_ADD, target, offset, swap_add=offset + 3)
        self.recs.append(self.add)
        self.recs.append(env.post_message("A", qa, WRITE, 32, inline=True, dst_mr=sink, dst_offset=32 * FILLERS))
        self.target = target
        self.offset = offset
        self.held = []
        self.atomic_dropped = [False]

        def drop_first_atomic_ack(_index, p):
            if p.dest_qp == qa.qpn and p.op == pk.ATOMIC_ACK and not self.atomic_dropped[0]:
                self.atomic_dropped[0] = True
                return True
            return False

        env.dirs["BA"].rules.insert(0, [drop_first_atomic_ack, "drop", 1 << 30])
        self.rule = hold_responses(env, lambda p: p.dest_qp == qa.qpn and p.op == pk.ACKNOWLEDGE
                                   and p.psn == self.write_psn and not self.held, self.held)

    def bad_psns(self):
        last = self.write_psn
        return [hex(e.packet.psn) for e in requests_of(self.env, self.qa) if pk.psn_diff(e.packet.psn, last) > 0]


async def sweep_try(env, waiting, qa, first_psn, target, offset, delay_ns):
    """One try, and what it saw."""
    g = GapTry(env, qa, first_psn, target, offset)
    before = await counters(env)
    await env.ring("A", qa)
    if not await wait_until(env, lambda: requests_of(env, qa), 20_000.0, 30.0):
        env.problems.add(f"QP {qa.qpn} sent nothing")
    env.post_message("A", waiting, WRITE, 64, inline=True)
    await env.ring("A", waiting)
    sent = lambda: first_left(env, qa, g.write_psn) is not None  # noqa: E731
    if not await wait_until(env, sent, 40_000.0, 30.0):
        env.problems.add(f"QP {qa.qpn} never sent its WRITE at {g.write_psn:#x}")
        return None
    anchor = first_left(env, qa, g.write_psn)
    if not await wait_until(env, lambda: g.held, 40_000.0, 30.0):
        env.problems.add(f"the ACK at {g.write_psn:#x} never came for QP {qa.qpn}")
        return None
    release = anchor + delay_ns
    if release > env.sim.now():
        await env.sim.sleep(release - env.sim.now())
    env.inject("BA", g.held[0])
    done = await env.a.poll_cq(qa.cq, len(g.recs), timeout_ns=40_000.0)
    after = await counters(env)
    delta = {k: after[k] - before[k] for k in after}
    await env.a.poll_cq(waiting.cq, 1, timeout_ns=20_000.0)
    return dict(try_=g, delay=delay_ns,
                cqes=[(c["wqe_idx"], c["status"]) for c in done], delta=delta, bad=g.bad_psns(),
                resent=first_left(env, qa, g.add_psn, anchor))


def judge(env, info):
    """The class of a try's outcome, or None with problems added when una_psn passed the
    fetch-and-add."""
    g, delta = info["try_"], info["delta"]
    want = [(rec.idx, 0) for rec in g.recs]
    where = f"QP {g.qa.qpn}, ACK at {g.write_psn:#x} {info['delay']:.0f} ns after the WRITE left"
    wrong = []
    if info["cqes"] != want:
        wrong.append(f"CQEs (index, status) {info['cqes']}, expected {want}")
    if info["bad"]:
        wrong.append(f"requests at {info['bad']}, which no WQE holds")
    if info["cqes"] == want and (returned(g.add) != 0 or word(g.target, g.offset) != g.offset + 3):
        wrong.append(f"fetch-and-add returned {returned(g.add):#x}, word {word(g.target, g.offset):#x}")
    # The ACK is an implicit NAK (one rewind) or, once the QP has left its entry, dropped
    if delta["CntRewinds"] + delta["CntAckDrops"] != 1 + delta["CntTimeouts"] or delta["CntTimeouts"] > 1:
        wrong.append(f"counters moved by {delta}")
    if info["resent"] is None:
        wrong.append(f"the fetch-and-add was never sent again at {g.add_psn:#x}")
    if wrong:
        env.problems.add(f"{where}: " + "; ".join(wrong))
        return None
    if not delta["CntTimeouts"]:
        return "implicit NAK before the timeout"
    return "dropped" if delta["CntAckDrops"] else "implicit NAK after the timeout"


async def implicit_nak_timeout_on_atomic_exit(env, build):
    """A QP sends its whole quantum of sixteen WQEs, fourteen inline WRITEs, a fetch-and-add at PSN
    a and an inline WRITE at a + 1, while another QP waits in the deferred ring and QPs with a dead
    peer hold every other active entry. The link drops the atomic ACK and holds the peer's ACK at
    a + 1, so the transport timer rewinds the QP to the fetch-and-add at una_psn and the QP leaves
    its entry. The held ACK is released at a delay after the WRITE left that the test sweeps over
    the timeout and the exit. Wherever it lands it must not move una_psn past the fetch-and-add:
    it is an implicit NAK, or dropped once the QP has left, and the fetch-and-add is sent again and
    completes with its answer. Two QPs take turns, and one that fails is replaced."""
    env.extra_counters = RECOVERY_COUNTERS
    env.counters_checked = RECOVERY_COUNTERS
    await env.setup()
    await set_tick(env, SHORT_TICK)
    active = build.get("CTX_ENTRIES", 256) // 4
    spares = [40, 42, 44, 46, 48, 50]
    pair = []
    for _ in range(2):
        qpn = spares.pop(0)
        qa, _ = await env.connect(SVC_RC, qpn, qpn + 1, mtu=MTU_CODES[1024], cqn_a=1, cqn_b=1, timeout=GAP_TIMEOUT,
                                  retry=7, ahn=pair[0].ahn if pair else None)
        pair.append(qa)
    holders = await entry_holders(env, active - 1, 10, 20, pair[0].ahn)
    waiting, _ = await env.connect(SVC_RC, 30, 31, mtu=MTU_CODES[1024], cqn_a=2, cqn_b=2, ahn=pair[0].ahn)
    target = atomic_region(env.b, 8 * 64)
    psns = [qa.start_psn for qa in pair]
    seen = {}
    hits = []
    for k, delay in enumerate(SWEEP_NS):
        side = k % 2
        qa = pair[side]
        info = await sweep_try(env, waiting, qa, psns[side], target, 8 * k, delay)
        if info is None:
            break
        kind = judge(env, info)
        seen[kind or "una_psn past the fetch-and-add"] = seen.get(kind or "una_psn past the fetch-and-add", 0) + 1
        if kind is not None:
            psns[side] = pk.psn_add(psns[side], QUANTUM)
            qa.sq_ci = qa.sq_pi
            continue
        hits.append(delay)
        # The broken QP goes to ERR, which frees its entry, and a new one takes its turns
        await env.a.modify_qp(qa, ERR)
        await env.a.poll_cq(qa.cq, 1 << 10, timeout_ns=10_000.0)
        qa.sq_ci = qa.sq_pi
        if not spares:
            break
        qpn = spares.pop(0)
        pair[side], _ = await env.connect(SVC_RC, qpn, qpn + 1, mtu=MTU_CODES[1024], cqn_a=1, cqn_b=1,
                                          timeout=GAP_TIMEOUT, retry=7, ahn=qa.ahn)
        psns[side] = pair[side].start_psn
    print(f"implicit_nak_timeout_on_atomic_exit: {len(SWEEP_NS)} delays, outcomes {seen}, hits at {hits}")
    if hits:
        env.problems.add(f"{len(hits)} of {sum(seen.values())} tries moved una_psn past the fetch-and-add "
                         f"(ACK delays {hits} ns), outcomes {seen}")
    if "implicit NAK before the timeout" not in seen or "dropped" not in seen:
        env.problems.add(f"the sweep did not reach from before the timeout to after the exit: {seen}")
    await _flush_dead(env, holders)
    await env.drain(timeout_ns=100_000.0)
    await finish(env)


# ACK delays after the WRITE at a + 1 left, 10 ns apart, from before the timeout to after the exit
SWEEP_NS = [2800.0 + 10.0 * k for k in range(26)]

SCENARIOS_IMPLICIT_GAP = {
    "implicit_nak_timeout_on_atomic_exit": (implicit_nak_timeout_on_atomic_exit, dict(backpressure=0.0,
                                                                                      jitter_ns=0.0)),
}
