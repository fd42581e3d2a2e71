"""Top-level tests of parked QPs."""

from env.scen_qp import event_keys, event_log, requests_from
from env.scenarios import SEND, WRITE, MTU_CODES, _events_setup, expect_counters, is_rnr_nak, responses_to, \
    wait_until
from model import packet as pk
from model.endpoint import RTS, SQD, SVC_RC
from model.events import EV_SQ_DRAINED

RECOVERY_COUNTERS = ("CntTimeouts", "CntRewinds", "CntRnrWaits", "CntAckDrops")


async def sqd_rnr_wait(env, build):
    """Two SENDs meet an empty receive queue. The first draws an RNR NAK, so the QP waits out its
    RNR timer, and it enters SQD during the wait. At its wake tick it sends both SENDs again,
    starts nothing posted in SQD, and raises SQ_DRAINED once, after both CQEs. Back in RTS the
    third WQE goes out."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    queues, monitors = await _events_setup(env, "A")
    qa, _ = await env.connect(SVC_RC, 250, 251, mtu=MTU_CODES[512], cqn_a=68, cqn_b=69, min_rnr_timer=9,
                              rnr_retry=7, timeout=10)
    recs = [env.post_message("A", qa, SEND, 300 + 200 * k, post_recv=False) for k in range(2)]
    await env.a.ring_sq(qa)
    if not await wait_until(env, lambda: any(is_rnr_nak(e.packet) for e in responses_to(env, qa)), 100_000.0):
        env.problems.add("no RNR NAK came back for a SEND to an empty receive queue")
    await env.sim.sleep(2_000.0)
    sqd_at = env.sim.now()
    await env.a.modify_qp(qa, SQD)
    env.post_message("A", qa, WRITE, 700)
    await env.a.ring_sq(qa)
    peer = env.b.qps[qa.peer]
    for rec in recs:
        env.b.post_recv(peer, env.b.reg_mr(rec.length), 0, rec.length)
    await env.b.ring_rq(peer)

    # The RNR timer code 9 is 0.24 ms, so the event must come within about twice that
    if not await wait_until(env, lambda: event_log(env, "A"), 600_000.0):
        env.problems.add("no SQ_DRAINED for a QP that entered SQD during an RNR wait")
    log = event_log(env, "A")
    if event_keys(log) != [(EV_SQ_DRAINED, 250, 0)]:
        env.problems.add(f"A events {event_keys(log)}, expected one SQ_DRAINED for QP 250")
    done = await env.a.poll_cq(qa.cq, 3, timeout_ns=2_000.0)
    if [c["wqe_idx"] for c in done] != [recs[0].idx, recs[1].idx]:
        env.problems.add(f"CQEs before RTS {[c['wqe_idx'] for c in done]}, expected the two SENDs only")
    if log:
        drained_at = log[0][0]
        sent = requests_from(env, "AB", 251)
        after = [e for e in sent if sqd_at < e.left_ns]
        if not after or drained_at < max(e.left_ns for e in after):
            env.problems.add("SQ_DRAINED before the SENDs of the RNR wait were sent again")
        if any(e.packet.op in (pk.WRITE_FIRST, pk.WRITE_ONLY) for e in sent if e.left_ns < drained_at):
            env.problems.add("the WRITE posted in SQD was sent before RTS")

    await env.a.modify_qp(qa, RTS)
    await env.drain(timeout_ns=300_000.0)
    await expect_counters(env, "A", CntTimeouts=0)
    await env.finish()


SCENARIOS_PARK = {
    "sqd_rnr_wait": (sqd_rnr_wait, {}),
}
