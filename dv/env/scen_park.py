"""Top-level tests of parked QPs: SQD during an RNR wait, and QPs parked on their transport timer."""

from env.scen_qp import event_keys, event_log, requests_from
from env.scenarios import SEND, WRITE, MTU_CODES, _events_setup, expect_counters, is_rnr_nak, rc_ack, responses_to, \
    rnr_waits_free_the_store, wait_until
from model import packet as pk
from model.endpoint import ERR, RTS, SQD, SVC_RC
from model.events import EV_SQ_DRAINED

ST_FLUSH = 5
# A long ACK timeout (code 10 is 2^10 ticks, 4.2 ms), so that no timeout expires during a test
LONG_TIMEOUT = 10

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


async def _dead_qps(env, count, first_qpn, first_peer, ahn):
    """QPs whose peer drops every request, each with one WRITE that will be flushed."""
    qps = []
    for i in range(count):
        qa, _ = await env.connect(SVC_RC, first_qpn + i, first_peer + i, mtu=MTU_CODES[1024], sq_log=4, rq_log=4,
                                  timeout=LONG_TIMEOUT, retry=7, ahn=ahn)
        qps.append(qa)
    peers = {qa.peer for qa in qps}
    env.dirs["AB"].rules.append([lambda i, p: p.dest_qp in peers, "drop", 1 << 30])
    return qps


def _post_dead(env, qps):
    for qa in qps:
        rec = env.post_message("A", qa, WRITE, 1500)
        rec.expect_status = ST_FLUSH
        env.intent.lost.add(("A", qa.qpn, rec.idx))


async def _flush_dead(env, qps):
    for qa in qps:
        await env.a.modify_qp(qa, ERR)


async def timeouts_park(env, build, dead=10, messages=12):
    """More QPs than active entries send to a peer that drops every request, so each waits on its
    transport timer. Each asks to park once another QP waits for an entry, and gives its entry
    up. A QP with a live peer then sends its messages, and must finish within twice the time it
    takes alone plus 30 us, where without the parks it would wait for the 4.2 ms timeouts."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    active = build.get("CTX_ENTRIES", 256) // 4
    if env.mode == "rtl" and dead <= active:
        env.problems.add(f"{dead} waiting QPs do not fill {active} active entries")
    live, _ = await env.connect(SVC_RC, 40, 50, mtu=MTU_CODES[1024], sq_log=5, cqn_a=1, cqn_b=1)
    stuck = await _dead_qps(env, dead, 10, 20, live.ahn)

    async def live_run():
        done = len([c for c in env.a.cqs[1].polled if c["qpn"] == live.qpn and not c["is_recv"]]) + messages
        for k in range(messages):
            env.post_message("A", live, (WRITE, SEND)[k % 2], 2048)
        start = env.sim.now()
        await env.ring("A", live)
        while env.sim.now() - start < 1_000_000.0:
            await env.a.poll_cq(env.a.cqs[1], messages, timeout_ns=0.0)
            if len([c for c in env.a.cqs[1].polled if c["qpn"] == live.qpn and not c["is_recv"]]) >= done:
                break
            await env.sim.sleep(500.0)
        return env.sim.now() - start

    alone = await live_run()
    _post_dead(env, stuck)
    for qa in stuck:
        await env.a.ring_sq(qa)
    await env.sim.sleep(2_000.0)
    beside = await live_run()
    bound = 2 * alone + 30_000.0
    env.result = dict(live_qp_alone_us=alone / 1000, live_qp_beside_dead_us=beside / 1000)
    if beside > bound:
        env.problems.add(f"the live QP took {beside / 1000:.0f} us for {messages} messages beside {dead} QPs with a "
                         f"dead peer, {alone / 1000:.0f} us alone (bound {bound / 1000:.0f} us)")
    # Entry holders park until every QP with work has been admitted, once each, and no timeout has
    # expired. Those admitted after the deferred ring emptied wait in place. The endpoint model
    # has no active entries, so it never parks.
    timeouts = await env.a.counter("CntTimeouts")
    least = dead + 1 - active if env.mode == "rtl" else 0
    most = dead if env.mode == "rtl" else 0
    if not least <= timeouts <= most:
        env.problems.add(f"{timeouts} early timeouts, expected one per parked QP, {least} to {most}")
    await expect_counters(env, "A", CntRewinds=timeouts)
    await _flush_dead(env, stuck)
    await env.drain(timeout_ns=300_000.0)
    # the shadow has no active table, so it never parks and counts no early timeout
    await env.finish(check_model=False)


async def late_ack_after_park(env, build, dead=9):
    """A QP's two WRITEs reach its peer, but the ACK is held back while QPs with a dead peer keep
    every active entry busy, so the QP parks on its transport timer. The ACK then arrives. It
    wakes the QP at once, the QP sends both WRITEs again, and the peer's answer to them retires
    both WQEs, long before the 4.2 ms timeout would have."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    qa, _ = await env.connect(SVC_RC, 41, 51, mtu=MTU_CODES[1024], sq_log=4, timeout=LONG_TIMEOUT, retry=7,
                              cqn_a=1, cqn_b=1)
    stuck = await _dead_qps(env, dead, 10, 20, qa.ahn)
    held = [lambda i, p: p.dest_qp == qa.qpn and p.op == pk.ACKNOWLEDGE, "drop", 1 << 30]
    env.dirs["BA"].rules.append(held)
    recs = [env.post_message("A", qa, WRITE, 1500) for _ in range(2)]
    await env.ring("A", qa)
    if not await wait_until(env, lambda: len(requests_from(env, "AB", qa.peer)) >= 4, 50_000.0):
        env.problems.add("the two WRITEs did not reach the peer")
    await env.sim.sleep(3_000.0)
    _post_dead(env, stuck)
    for q in stuck:
        await env.a.ring_sq(q)
    # Entry holders park until every QP has been admitted. The QP with the held ACK has waited
    # longest, so it parks first, and only its resend below shows that it did.
    active = build.get("CTX_ENTRIES", 256) // 4
    needed = dead + 1 - active

    def all_sent():
        return all(requests_from(env, "AB", q.peer) for q in stuck)

    if not await wait_until(env, all_sent, 200_000.0):
        env.problems.add("QPs with a dead peer were never admitted, so no entry holder parked")
    timeouts = await env.a.counter("CntTimeouts")
    if env.mode == "rtl" and not needed <= timeouts <= dead + 1:
        env.problems.add(f"{timeouts} parks, expected {needed} to {dead + 1}")

    # The ACK that the peer sent for the last WRITE, which the link held back
    last = pk.psn_add(qa.start_psn, 3)
    held[2] = 0
    answered_at = env.sim.now()
    env.inject("BA", rc_ack(env, qa, last, pk.CREDIT_INVALID, msn=2))
    done = await env.a.poll_cq(env.a.cqs[1], 2, timeout_ns=200_000.0)
    took = env.sim.now() - answered_at
    env.result = dict(late_ack_to_cqes_us=took / 1000)
    if [c["wqe_idx"] for c in done] != [r.idx for r in recs] or any(c["status"] for c in done):
        env.problems.add(f"CQEs after the late ACK {[(c['wqe_idx'], c['status']) for c in done]}, expected both "
                         "WRITEs with status 0")
    elif took > 100_000.0:
        env.problems.add(f"the WRITEs completed {took / 1000:.0f} us after the late ACK, limit 100 us")
    await _flush_dead(env, stuck)
    await env.drain(timeout_ns=300_000.0)
    # The ACK of the first resent packet covers both WRITEs, so the rest of the resend may follow
    # the CQEs. Every resent packet is one the peer already had. The endpoint model never parks,
    # so its QP retires both WRITEs on the late ACK and sends nothing again.
    again = [e for e in requests_from(env, "AB", qa.peer) if e.left_ns > answered_at]
    first = [e.left_ns for e in again if e.packet.psn == qa.start_psn]
    if env.mode != "rtl":
        if again:
            env.problems.add(f"the endpoint model resent PSNs {[hex(e.packet.psn) for e in again]} after the ACK")
    elif not first or first[0] > answered_at + took:
        env.problems.add("the QP did not send from una_psn again between the late ACK and its CQEs, so it was "
                         "not parked")
    if any(pk.psn_diff(e.packet.psn, qa.start_psn) not in range(4) for e in again):
        env.problems.add(f"resent PSNs {[hex(e.packet.psn) for e in again]} outside the two WRITEs")
    await expect_counters(env, "B", CntDupRequests=len(again))
    # the shadow has no parks, and its QP would have retired the WRITEs on the ACK itself
    await env.finish(check_model=False)


async def rnr_waits_beyond_wake_list(env, build):
    """Thirty-six QPs wait on RNR NAKs, twenty more than the wake list holds. Waiting in place,
    those twenty would hold about ten WQE store entries each, more than the 160 entries of the
    store, so every one of them must give up its entry. A free QP must still get through."""
    await rnr_waits_free_the_store(env, build, waiting=36, per_qp=10, free_qpns=(200, 240))


SCENARIOS_PARK = {
    "sqd_rnr_wait": (sqd_rnr_wait, {}),
    "timeouts_park": (timeouts_park, {}),
    "late_ack_after_park": (late_ack_after_park, {}),
    "rnr_waits_beyond_wake_list": (rnr_waits_beyond_wake_list, {}),
}
