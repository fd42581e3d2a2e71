"""Top-level tests of QP states and flushes, events, UD receive, local invalidation and failed host
accesses."""

from env.scenarios import (SEND, SEND_IMM, SEND_INV, WRITE, WRITE_IMM, MTU_CODES, _cq_ranges, _events_match,
                           _events_setup, _watch, _writes_into, is_rnr_nak, requests_of, responses_to, wait_until)
from env.env import LID_B
from env.events import check_event_writes
from model import packet as pk
from model.endpoint import (CQE_OPCODE, ERR, RESET, RTR, RTS, S_KEY, S_QPC, SQD, SQE, SVC_RC, SVC_UC, SVC_UD,
                            W_LOCAL_INV)
from model.events import EVENT_BYTES, EV_CQ_ERROR, EV_LAST_WQE_REACHED, EV_SQ_DRAINED, Event
from model.pkgdefs import PKG_DEFS as P

ST_OK, ST_LOC_LEN, ST_LOC_QP_OP, ST_LOC_PROT, ST_FLUSH, ST_REM_INV_REQ = 0, 1, 2, 4, 5, 9
RECV_OPS = (SEND, SEND_IMM, SEND_INV, WRITE_IMM)
# every message here completes within a few microseconds, so a failing run ends early
DRAIN_NS = 150_000.0


# ---------------------------------------------------------------- helpers
async def poll_until(env, driver, cq, done, timeout_ns=300_000.0):
    """Poll cq until done(polled) holds; False on time-out."""
    start = env.sim.now()
    while not done(cq.polled):
        if env.sim.now() - start > timeout_ns:
            return False
        await driver.poll_cq(cq, 64, timeout_ns=0.0)
        await env.sim.cycles(64)
    return True


def cqes_of(cq, qpn, recv):
    return [c for c in cq.polled if c["qpn"] == qpn and bool(c["is_recv"]) == recv]


def last_index_seen(cq, qpn, recv, idx):
    return lambda polled: any(c["wqe_idx"] == idx for c in cqes_of(cq, qpn, recv))


def forget(env, side, qpns=(), cqns=()):
    """Take objects that a test has checked by its own rules out of the common checks."""
    driver = env.sides[side].driver
    for qpn in qpns:
        driver.qps.pop(qpn, None)
        env.intent.messages.pop((side, qpn), None)
    for cqn in cqns:
        driver.cqs.pop(cqn, None)


def requests_from(env, direction, dest_qp):
    return [e for e in env.events if e.direction == direction and e.packet is not None and e.action != "inject"
            and e.packet.dest_qp == dest_qp and e.packet.op not in pk.RESPONSE_OPS]


def arrivals(env, direction, dest_qp):
    """Arrival times at the receiving engine of every delivered packet to dest_qp."""
    out = []
    for e in env.events:
        if e.direction == direction and e.packet is not None and e.packet.dest_qp == dest_qp and e.arrivals:
            out.append(env.arrival_ns(e))
    return [t for t in out if t is not None]


def event_log(env, side):
    """(time, Event) of every event entry written, from the host's write log on an engine and from
    the model's own record on a model."""
    if env.mode == "rtl":
        driver = env.sides[side].driver
        lo, hi = driver.eq_base, driver.eq_base + (EVENT_BYTES << 10)
        return [(t, Event.decode(d[:EVENT_BYTES])) for t, a, n, d in env.sides[side].host.watch_log
                if lo <= a < hi]
    return [(e.time_ns, e) for e in env.engines[side].events]


def event_keys(log):
    return [(e.event_type, e.number, e.cause) for _, e in log]


def watch_receives(env, side, qp):
    buffers = qp.srq.posted if qp.srq is not None else qp.recv_posted
    return [piece for rec in buffers.values() for piece in _watch(env, side, rec.mr)]


def watch_writes(env, peer, records):
    return [piece for rec in records if getattr(rec, "dst_mr", None) for piece in _watch(env, peer, rec.dst_mr)]


def check_flushed_sends(env, label, qp, records):
    """Send CQEs of a QP flushed under traffic: signaled WQEs complete with success in SQ order up
    to some WQE, and from it on every WQE posted completes with a flush error, each exactly once.
    Returns the index of the first WQE flushed, or None."""
    got = cqes_of(qp.cq, qp.qpn, False)
    statuses = [c["status"] for c in got]
    first = statuses.index(ST_FLUSH) if ST_FLUSH in statuses else len(got)
    if any(s != ST_OK for s in statuses[:first]) or any(s != ST_FLUSH for s in statuses[first:]):
        env.problems.add(f"{label}: send statuses {statuses}, expected successes then flush errors")
        return None
    boundary = got[first]["wqe_idx"] if first < len(got) else None
    by_idx = {r.idx: r for r in records}
    before = [r.idx for r in records if r.signaled and (boundary is None or r.idx < boundary)]
    after = [r.idx for r in records if boundary is not None and r.idx >= boundary]
    if [c["wqe_idx"] for c in got[:first]] != before or [c["wqe_idx"] for c in got[first:]] != after:
        env.problems.add(f"{label}: send CQE indices {[c['wqe_idx'] for c in got]}, expected {before} with "
                         f"success then {after} flushed")
        return boundary
    for c in got:
        # a flush-error CQE names the WQE only, with opcode 0 and length 0
        rec = by_idx[c["wqe_idx"]]
        opcode, length = (CQE_OPCODE[rec.op], rec.length) if c["status"] == ST_OK else (0, 0)
        if c["opcode"] != opcode or c["byte_len"] != length:
            env.problems.add(f"{label}: CQE idx {c['wqe_idx']} opcode {c['opcode']} length {c['byte_len']}, "
                             f"expected {opcode} and {length}")
    return boundary


def check_flushed_receives(env, label, qp, peer_records, posted):
    """Receive CQEs of a QP flushed under traffic: the peer's messages in order with their data,
    then a flush error for every receive WQE left, in RQ order."""
    got = cqes_of(qp.rcq, qp.qpn, True)
    statuses = [c["status"] for c in got]
    first = statuses.index(ST_FLUSH) if ST_FLUSH in statuses else len(got)
    if any(s != ST_OK for s in statuses[:first]) or any(s != ST_FLUSH for s in statuses[first:]):
        env.problems.add(f"{label}: receive statuses {statuses}, expected successes then flush errors")
        return
    indices = sorted(posted)
    messages = [r for r in peer_records if r.op in RECV_OPS]
    if [c["wqe_idx"] for c in got] != indices:
        env.problems.add(f"{label}: receive CQE indices {[c['wqe_idx'] for c in got]}, expected every posted one "
                         f"{indices} once, in order")
    for c in got[first:]:
        if c["opcode"] != 0x80 or c["byte_len"] != 0:
            env.problems.add(f"{label}: flush CQE idx {c['wqe_idx']} opcode {c['opcode']} length {c['byte_len']}, "
                             "expected 0x80 and 0")
    for c, rec in zip(got[:first], messages):
        buf = posted.get(c["wqe_idx"])
        if c["byte_len"] != rec.length:
            env.problems.add(f"{label}: receive idx {c['wqe_idx']} length {c['byte_len']}, sent {rec.length}")
        elif rec.op != WRITE_IMM and buf is not None and buf.mr.read(buf.offset, rec.length) != rec.data:
            env.problems.add(f"{label}: receive idx {c['wqe_idx']} data differs from the message sent")


def check_sends_delivered(env, label, records, boundary, delivered):
    """Every message that completed with success reached the peer: its receive completed, or its
    WRITE data is in place."""
    receiving = [r for r in records if r.op in RECV_OPS]
    for rec in records:
        if boundary is not None and rec.idx >= boundary:
            break
        if not rec.signaled:
            continue
        if rec.op in RECV_OPS and receiving.index(rec) >= delivered:
            env.problems.add(f"{label}: idx {rec.idx} completed with success but its receive did not")
        if rec.op in (WRITE, WRITE_IMM) and rec.length and rec.dst_mr.read(rec.dst_offset, rec.length) != rec.data:
            env.problems.add(f"{label}: WRITE idx {rec.idx} completed with success but its data is not in place")


def check_no_writes_after(env, label, side, pieces, after_ns):
    late = [(t, a) for t, a, _ in _writes_into(env, side, pieces) if t > after_ns]
    if late:
        env.problems.add(f"{label}: {len(late)} writes landed after the QP entered ERR, the first at "
                         f"{late[0][0]:.0f} ns (ERR at {after_ns:.0f} ns)")


def check_entry_after_cqes(env, monitor, queue, cq):
    """Every event entry is issued after the B response of each CQE of cq issued before it."""
    base = queue.driver.eq_base
    entries = monitor.within([(base, base + (EVENT_BYTES << queue.log_size))])
    cqes = monitor.within([(cq.base, cq.base + 32 * cq.size)])
    for entry in entries:
        early = [c for c in cqes if c["aw"] < entry["aw"] and (c["b"] is None or c["b"] >= entry["aw"])]
        if early:
            env.problems.add(f"{queue.side} event entry issued at {entry['aw']:.0f} ns before the B of the CQE "
                             f"issued at {early[0]['aw']:.0f} ns")


async def timed_modify(env, driver, qp, state, expect=P.CmdStOk):
    start = env.sim.now()
    await driver.modify_qp(qp, state, expect=expect)
    return start, env.sim.now()


# ----------------------------------------------------------------- ERR
async def err_under_traffic(env, build):
    """Both sides send SENDs and WRITEs when MODIFY_QP moves A's QP and then B's to ERR. Each
    side's signaled WQEs complete with success up to some point and every later WQE, those posted
    in ERR included, with a flush error in SQ order. Every receive WQE completes once, the unused
    ones flushed in RQ order. Nothing lands after a QP is in ERR, its packets are dropped and
    counted, no request leaves it, and a command to ERR raises no event."""
    await env.setup()
    queues, monitors = await _events_setup(env, "AB")
    qa, qb = await env.connect(SVC_RC, 210, 211, mtu=MTU_CODES[1024], cqn_a=60, cqn_b=61, sq_log=6, rq_log=6)
    ops = (SEND, WRITE, SEND_IMM, WRITE_IMM)
    sent = {"A": [], "B": []}
    for k in range(24):
        sent["A"].append(env.post_message("A", qa, ops[k % 4], 1500 + 211 * k, signaled=k % 3 != 2))
        if k < 16:
            sent["B"].append(env.post_message("B", qb, ops[(k + 1) % 4], 3000 - 97 * k))
    for side, qp in (("A", qa), ("B", qb)):
        driver = env.sides[side].driver
        for _ in range(4):
            driver.post_recv(qp, driver.reg_mr(4096), 0, 4096)
    pieces = {"A": watch_receives(env, "A", qa) + watch_writes(env, "A", sent["B"]),
              "B": watch_receives(env, "B", qb) + watch_writes(env, "B", sent["A"])}
    await env.ring("A", qa)
    await env.ring("B", qb)
    if not await poll_until(env, env.a, qa.cq, lambda polled: len(polled) >= 5, 200_000.0):
        env.problems.add("A's QP completed fewer than five WQEs before the ERR")
    start_a, err_a = await timed_modify(env, env.a, qa, ERR)
    await env.sim.sleep(5000.0)
    start_b, err_b = await timed_modify(env, env.b, qb, ERR)

    # posted in ERR
    for k in range(3):
        sent["A"].append(env.post_message("A", qa, SEND, 100 + k, post_recv=False, signaled=k != 1))
    await env.a.ring_sq(qa)
    for _ in range(2):
        env.a.post_recv(qa, env.a.reg_mr(256), 0, 256)
    await env.a.ring_rq(qa)

    for side, qp in (("A", qa), ("B", qb)):
        driver = env.sides[side].driver
        ok = await poll_until(env, driver, qp.cq, last_index_seen(qp.cq, qp.qpn, False, sent[side][-1].idx))
        ok &= await poll_until(env, driver, qp.rcq, last_index_seen(qp.rcq, qp.qpn, True, (qp.rq_pi - 1) & 0xFFFF))
        if not ok:
            env.problems.add(f"{side} QP {qp.qpn}: the flush did not complete every WQE within 300 us")
    await env.sim.sleep(5000.0)
    for driver, qp in ((env.a, qa), (env.b, qb)):
        await driver.poll_cq(qp.cq, 256, timeout_ns=0.0)
        await driver.poll_cq(qp.rcq, 256, timeout_ns=0.0)

    flushed = 0
    for side, peer, qp, err in (("A", "B", qa, err_a), ("B", "A", qb, err_b)):
        boundary = check_flushed_sends(env, f"{side} QP {qp.qpn} sends", qp, sent[side])
        check_flushed_receives(env, f"{side} QP {qp.qpn} receives", qp, sent[peer], qp.recv_posted)
        peer_qp = env.sides[peer].driver.qps[qp.peer]
        delivered_at_peer = len([c for c in cqes_of(peer_qp.rcq, peer_qp.qpn, True) if c["status"] == ST_OK])
        check_sends_delivered(env, f"{side} QP {qp.qpn}", sent[side], boundary, delivered_at_peer)
        if boundary is not None and boundary < sent[side][-4].idx:
            flushed += 1
        check_no_writes_after(env, f"{side} QP {qp.qpn}", side, pieces[side], err)
        # a model queues its packets for the link at once, so only an engine's send times say this
        late = [e for e in requests_from(env, "AB" if side == "A" else "BA", qp.peer)
                if e.left_ns > err and env.mode == "rtl"]
        if late:
            env.problems.add(f"{side} QP {qp.qpn} sent psn {late[0].packet.psn:#x} at {late[0].left_ns:.0f} ns, "
                             f"after it entered ERR at {err:.0f} ns")
    if not flushed:
        env.problems.add("every WQE had completed before its QP entered ERR; the traffic was over too soon")

    # packets that reached a QP in ERR are dropped and counted
    for side, qp, start, err in (("A", qa, start_a, err_a), ("B", qb, start_b, err_b)):
        times = arrivals(env, "BA" if side == "A" else "AB", qp.qpn)
        least, most = sum(t > err for t in times), sum(t > start for t in times)
        got = await env.sides[side].driver.counter("CntDropQpState")
        if not least <= got <= most:
            env.problems.add(f"{side} DROP_QP_STATE = {got}, expected {least} to {most} for the packets that "
                             "arrived while the command ran or after it")
    for side in "AB":
        if event_log(env, side):
            env.problems.add(f"{side} wrote events {event_keys(event_log(env, side))} for a MODIFY_QP to ERR")
    forget(env, "A", (210,), (60,))
    forget(env, "B", (211,), (61,))
    env.counter_groups.append(("CntRxPackets", "CntDropQpState"))
    await env.finish()


async def err_on_srq(env, build):
    """A QP on an SRQ enters ERR by command while SENDs arrive. It raises LAST_WQE_REACHED, its
    message in progress, if any, completes with a flush error, and the SRQ's other WQEs stay for a
    second QP on the same SRQ."""
    await env.setup()
    queues, monitors = await _events_setup(env, "B")
    srq = await env.b.create_srq(7, 6, pd=1)
    qa, qb = await env.connect(SVC_RC, 212, 213, mtu=MTU_CODES[512], srq_b=srq, cqn_a=62, cqn_b=63)
    qc, qd = await env.connect(SVC_RC, 214, 215, mtu=MTU_CODES[512], srq_b=srq, cqn_a=64, cqn_b=64)
    sent = [env.post_message("A", qa, SEND, 2500 + 10 * k) for k in range(16)]
    await env.ring("A", qa)
    if not await poll_until(env, env.b, qb.rcq, lambda polled: len(polled) >= 3, 200_000.0):
        env.problems.add("B's QP received fewer than three SENDs before the ERR")
    _, err_b = await timed_modify(env, env.b, qb, ERR)
    await env.sim.sleep(2000.0)
    await timed_modify(env, env.a, qa, ERR)
    await poll_until(env, env.a, qa.cq, last_index_seen(qa.cq, qa.qpn, False, sent[-1].idx))
    await env.sim.sleep(5000.0)
    await env.b.poll_cq(qb.rcq, 64, timeout_ns=0.0)

    boundary = check_flushed_sends(env, "A QP 212 sends", qa, sent)
    got = cqes_of(qb.rcq, qb.qpn, True)
    ok = [c for c in got if c["status"] == ST_OK]
    flushes = [c for c in got if c["status"] == ST_FLUSH]
    if len(ok) + len(flushes) != len(got) or len(flushes) > 1 or got[:len(ok)] != ok:
        env.problems.add(f"B QP 213 receive statuses {[c['status'] for c in got]}, expected successes then at "
                         "most one flush error for a message in progress")
    for c, rec in zip(ok, sent):
        buf = srq.posted.get(c["wqe_idx"])
        if buf is None or c["byte_len"] != rec.length or buf.mr.read(buf.offset, rec.length) != rec.data:
            env.problems.add(f"B QP 213 receive idx {c['wqe_idx']} does not hold A's idx {rec.idx}")
    for c in got:
        if c["wqe_idx"] in srq.posted:
            srq.posted[c["wqe_idx"]].completed += 1
    check_sends_delivered(env, "A QP 212", sent, boundary, len(ok))
    _events_match(env, queues["B"], [(EV_LAST_WQE_REACHED, 213, 0)], "SRQ QP to ERR")
    if "B" in monitors:
        check_event_writes(env, monitors["B"], queues["B"], {})

    forget(env, "A", (212,), (62,))
    forget(env, "B", (213,), (63,))

    # the SRQ still serves the other QP, from the WQEs the first one left
    expected = {c["wqe_idx"] for c in got}
    for k in range(6):
        env.post_message("A", qc, SEND, 700 + k)
    await env.ring("A", qc)
    await env.drain(timeout_ns=DRAIN_NS)
    taken = {c["wqe_idx"] for c in cqes_of(qd.rcq, qd.qpn, True)}
    if taken & expected:
        env.problems.add(f"QP 215 took SRQ WQEs {sorted(taken & expected)} that QP 213 had completed")
    # the SENDs of QP 212 that never arrived leave their SRQ WQEs to QP 215
    await env.finish(check_model=False)


async def err_mid_message(env, build):
    """The last packet of a four-packet SEND is lost, so the receive WQE it took stays open, and the
    receiving QP is then moved to ERR. That WQE and the two posted behind it complete with flush
    errors in RQ order, and the sender's SEND, once its QP is moved to ERR too, with a flush error."""
    await env.setup()
    mtu = 256
    qa, qb = await env.connect(SVC_RC, 310, 311, mtu=MTU_CODES[mtu], cqn_a=102, cqn_b=103, timeout=0)
    last = pk.psn_add(qa.start_psn, 3)
    env.dirs["AB"].rules.append([lambda i, p: p.dest_qp == 311 and p.psn == last, "drop", 100])
    rec = env.post_message("A", qa, SEND, 4 * mtu)
    rec.expect_status = ST_FLUSH
    env.intent.lost.add(("A", qa.qpn, rec.idx))
    for _ in range(2):
        env.b.post_recv(qb, env.b.reg_mr(512), 0, 512)
    await env.ring("A", qa)
    await env.sim.sleep(10_000.0)
    await env.b.modify_qp(qb, ERR)
    await env.a.modify_qp(qa, ERR)
    await poll_until(env, env.b, qb.rcq, lambda polled: len(polled) >= 3, 50_000.0)
    await env.drain(timeout_ns=DRAIN_NS)
    got = [(c["wqe_idx"], c["status"], c["is_recv"]) for c in cqes_of(qb.rcq, qb.qpn, True)]
    if got != [(k, ST_FLUSH, 1) for k in range(3)]:
        env.problems.add(f"B receive CQEs {got}, expected flush errors for receive WQEs 0, 1 and 2, the first "
                         "taken by the SEND whose last packet was lost")
    # the receive side is judged here, and its CQEs against the model
    env.b.qps.pop(311)
    await env.finish()


async def invalid_request_mid_send(env, build):
    """The last packet of a two-packet SEND reaches B with 4 B more than the MTU, an invalid
    request. B answers with NAK code 1 and moves its QP to ERR, and the flush completes the receive
    WQE that the SEND First took (index 0) ahead of the three posted behind it. A's SEND completes
    with status 9."""
    await env.setup()
    mtu = 256
    qa, qb = await env.connect(SVC_RC, 330, 331, mtu=MTU_CODES[mtu], cqn_a=106, cqn_b=107)

    def grow(data):
        p = pk.decode(data)
        p.payload = p.payload + bytes(4)
        p.pad_cnt = None
        p.icrc = None
        return pk.encode(p)

    env.dirs["AB"].rules.append([lambda i, p: p.dest_qp == 331 and p.op == pk.SEND_LAST, grow, 1])
    rec = env.post_message("A", qa, SEND, 2 * mtu, post_recv=False)
    rec.expect_status = ST_REM_INV_REQ
    env.intent.lost.add(("A", qa.qpn, rec.idx))
    for _ in range(4):
        env.b.post_recv(qb, env.b.reg_mr(1024), 0, 1024)
    await env.b.ring_rq(qb)
    await env.ring("A", qa, rq=False)
    await poll_until(env, env.b, qb.rcq, lambda polled: len(cqes_of(qb.rcq, 331, True)) >= 4, 60_000.0)
    await poll_until(env, env.a, qa.cq, lambda polled: len(cqes_of(qa.cq, 330, False)) >= 1, 20_000.0)
    if env.dirs["AB"].stats["mutated"] != 1:
        env.problems.add(f"the link changed {env.dirs['AB'].stats['mutated']} SEND packets, expected 1")
    got = [(c["wqe_idx"], c["status"]) for c in cqes_of(qb.rcq, 331, True)]
    if got != [(k, ST_FLUSH) for k in range(4)]:
        env.problems.add(f"B receive CQEs {got}, expected flush errors for receive WQEs 0 to 3, the first "
                         "taken by the SEND that the invalid request cut")
    got = [(c["wqe_idx"], c["status"]) for c in cqes_of(qa.cq, 330, False)]
    if got != [(rec.idx, ST_REM_INV_REQ)]:
        env.problems.add(f"A send CQEs {got}, expected status 9 for the SEND")
    forget(env, "A", (330,), (106,))
    forget(env, "B", (331,), (107,))
    await env.finish()


async def fatal_then_flush(env, build):
    """A WRITE with a bad R_Key draws a remote access error NAK. The requester's WQE completes with
    status 10, QP_FATAL with cause 1 is written, and then the three WQEs behind it and the two
    posted receive WQEs complete with flush errors. The responder raises QP_FATAL with cause 4 and
    flushes its own two receive WQEs. CQEs, events and MSIs match the model, and on the host port
    the requester's QP_FATAL entry is issued after the B of the CQE of the failed WQE."""
    from model.events import EV_QP_FATAL

    await env.setup()
    queues, monitors = await _events_setup(env, "AB")
    qa, qb = await env.connect(SVC_RC, 320, 321, mtu=MTU_CODES[1024], cqn_a=104, cqn_b=105)
    region = env.b.reg_mr(2048)
    good_key, region.key = region.key, region.key ^ 0x01
    bad = env.post_message("A", qa, WRITE, 2048, dst_mr=region)
    region.key = good_key
    bad.expect_status, bad.may_be_lost = 10, True
    for k in range(3):
        rec = env.post_message("A", qa, (SEND, WRITE, SEND_IMM)[k], 100 + k, post_recv=False, signaled=k != 1)
        rec.expect_status, rec.may_be_lost = ST_FLUSH, True
        env.intent.lost.add(("A", qa.qpn, rec.idx))
    for side, qp in (("A", qa), ("B", qb)):
        driver = env.sides[side].driver
        for _ in range(2):
            driver.post_recv(qp, driver.reg_mr(256), 0, 256)
        await driver.ring_rq(qp)
    await env.a.ring_sq(qa)
    for side, qp in (("A", qa), ("B", qb)):
        driver = env.sides[side].driver
        await poll_until(env, driver, qp.rcq, lambda polled, q=qp: len(cqes_of(q.rcq, q.qpn, True)) >= 2, 100_000.0)
        got = [(c["wqe_idx"], c["status"]) for c in cqes_of(qp.rcq, qp.qpn, True)]
        if got != [(0, ST_FLUSH), (1, ST_FLUSH)]:
            env.problems.add(f"{side} QP {qp.qpn} receive CQEs {got}, expected flush errors for WQEs 0 and 1")
    await env.drain(timeout_ns=DRAIN_NS)
    _events_match(env, queues["A"], [(EV_QP_FATAL, 320, 1)], "remote access error, requester")
    _events_match(env, queues["B"], [(EV_QP_FATAL, 321, 4)], "remote access error, responder")
    for side, qp in (("A", qa), ("B", qb)):
        if side not in monitors:
            continue
        check_event_writes(env, monitors[side], queues[side], {})
        base = env.sides[side].driver.eq_base
        entries = monitors[side].within([(base, base + EVENT_BYTES * 16)])
        cqes = monitors[side].within([(qp.cq.base, qp.cq.base + 32 * qp.cq.size)])
        # the entry follows the B of the CQEs written before the error, and the flush CQEs may land on
        # either side of it
        before_error = cqes[:1] if side == "A" else []
        for cqe in before_error:
            if entries and (cqe["b"] is None or cqe["b"] >= entries[0]["aw"]):
                env.problems.add(f"{side}: the QP_FATAL entry was issued at {entries[0]['aw']:.0f} ns, before the "
                                 f"B of the CQE written before the error")
    # the receive flushes are judged above, and their CQEs against the model
    for side, qp in (("A", qa), ("B", qb)):
        env.sides[side].driver.qps[qp.qpn].peer = None
    # the WRITE's second packet may be checked before or after the responder's QP is in ERR
    env.counter_groups.append(("CntRxPackets", "CntDropQpState"))
    await env.finish()


async def flush_full_cq(env, build):
    """A QP enters ERR with ten receive WQEs posted and a receive CQ of four entries. Four flush
    CQEs fit, the CQ raises CQ_ERROR once and discards the other six, and the QP, already in ERR,
    raises nothing more. Send WQEs posted in ERR then complete with flush errors on the send CQ."""
    await env.setup()
    queues, monitors = await _events_setup(env, "A")
    await env.a.create_cq(71, 2)
    qa, _ = await env.connect(SVC_RC, 220, 221, mtu=MTU_CODES[1024], cqn_a=70, rcqn_a=71, cqn_b=72)
    for _ in range(10):
        env.a.post_recv(qa, env.a.reg_mr(512), 0, 512)
    await env.a.ring_rq(qa)
    await env.sim.sleep(3000.0)
    await env.a.modify_qp(qa, ERR)
    await env.sim.sleep(10_000.0)
    recs = []
    for k in range(5):
        rec = env.post_message("A", qa, (SEND, WRITE)[k % 2], 64 * k, post_recv=False, signaled=k != 2)
        rec.expect_status = ST_FLUSH
        env.intent.lost.add(("A", qa.qpn, rec.idx))
        recs.append(rec)
    await env.a.ring_sq(qa)
    await env.drain(timeout_ns=DRAIN_NS)
    await env.sim.sleep(5000.0)
    rcq = env.a.cqs[71]
    await env.a.poll_cq(rcq, 16, timeout_ns=0.0)
    got = [(c["wqe_idx"], c["status"], c["is_recv"], c["qpn"]) for c in rcq.polled]
    if got != [(k, ST_FLUSH, 1, 220) for k in range(4)]:
        env.problems.add(f"receive CQ holds {got}, expected flush errors for receive WQEs 0 to 3 of QP 220")
    await env.expect_counter("A", "CntCqDiscards", 6)
    _events_match(env, queues["A"], [(EV_CQ_ERROR, 71, 0)], "flush into a full CQ")
    if "A" in monitors:
        check_event_writes(env, monitors["A"], queues["A"], {71: (rcq.base, rcq.base + 32 * rcq.size)})
    env.a.cqs.pop(71)
    env.a.qps[220].rcq = env.a.cqs[70]
    await env.finish()


# ----------------------------------------------------------------- SQD
async def sqd_under_traffic(env, build):
    """MODIFY_QP to SQD while A's QP sends and B sends to it. The WQEs already started complete,
    no new one starts, and SQ_DRAINED is raised once, after the last request sent has been
    acknowledged. A's receive side keeps working. Illegal moves out of SQD fail, SQD to RTS sends
    the rest, and every WQE completes once, in order."""
    await env.setup()
    queues, monitors = await _events_setup(env, "A")
    qa, qb = await env.connect(SVC_RC, 240, 241, mtu=MTU_CODES[256], cqn_a=66, cqn_b=67, sq_log=6)
    for k in range(40):
        env.post_message("A", qa, (WRITE, SEND)[k % 2], 2048 - 3 * k)
    for k in range(16):
        env.post_message("B", qb, SEND, 900 + k)
    await env.ring("A", qa)
    await env.ring("B", qb)
    waited = 0.0
    while len(requests_from(env, "AB", 241)) < 24 and waited < 100_000.0:
        await env.sim.sleep(200.0)
        waited += 200.0
    _, sqd_at = await timed_modify(env, env.a, qa, SQD)
    waited = 0.0
    while not event_log(env, "A") and waited < 200_000.0:
        await env.sim.sleep(500.0)
        waited += 500.0
    await env.sim.sleep(10_000.0)
    await env.a.modify_qp(qa, RTR, expect=P.CmdStBadState)
    await env.a.modify_qp(qa, SQE, expect=P.CmdStBadState)
    await env.a.modify_qp(qa, SQD)
    rts_at = env.sim.now()
    await env.a.modify_qp(qa, RTS)
    await env.drain(timeout_ns=DRAIN_NS)

    log = event_log(env, "A")
    if event_keys(log) != [(EV_SQ_DRAINED, 240, 0)]:
        env.problems.add(f"A events {event_keys(log)}, expected one SQ_DRAINED for QP 240")
    if log:
        drained_at = log[0][0]
        requests = requests_from(env, "AB", 241)
        before = [e for e in requests if e.left_ns < drained_at]
        quiet = [e for e in requests if drained_at <= e.left_ns < rts_at]
        if quiet:
            env.problems.add(f"QP 240 sent psn {quiet[0].packet.psn:#x} after SQ_DRAINED and before RTS")
        if drained_at < sqd_at - 3000.0:
            env.problems.add("SQ_DRAINED came before the MODIFY_QP to SQD")
        if before:
            top = max((e.packet.psn for e in before), key=lambda psn: pk.psn_diff(psn, qa.start_psn))
            acks = [e for e in env.events if e.direction == "BA" and e.packet is not None
                    and e.packet.dest_qp == 240 and e.packet.op == pk.ACKNOWLEDGE and e.arrivals
                    and (env.arrival_ns(e) or drained_at + 1) <= drained_at and pk.psn_diff(e.packet.psn, top) >= 0]
            if not acks:
                env.problems.add(f"SQ_DRAINED at {drained_at:.0f} ns before psn {top:#x}, the last request sent, "
                                 "was acknowledged")
        if not [e for e in requests if e.left_ns >= rts_at]:
            env.problems.add("no request was left for after SQD; the drain stopped nothing")
    if "A" in monitors:
        check_event_writes(env, monitors["A"], queues["A"], {})
        check_entry_after_cqes(env, monitors["A"], queues["A"], qa.cq)
    # the shadow cannot tell which WQEs the engine had started, so its events are not compared
    await env.finish()


# ----------------------------------------------------------------- SQE
async def sqe_uc_ud(env, build):
    """A send error on a UC QP (a bad L_Key) and on a UD QP (a SEND over one MTU) moves each to
    SQE. The failed WQE completes with its error and every later one, those posted in SQE too,
    with a flush error, while B's SENDs keep landing in A's receive queue. SQE to SQE is refused,
    SQE to RTS resumes with new WQEs, and no event is raised."""
    await env.setup()
    queues, monitors = await _events_setup(env, "A")
    mtu = 1024
    qu, qv = await env.connect(SVC_UC, 250, 251, mtu=MTU_CODES[mtu], cqn_a=68, cqn_b=69)
    qd, qe = await env.connect(SVC_UD, 252, 253, mtu=MTU_CODES[mtu], cqn_a=68, cqn_b=69)
    for k in range(10):
        env.post_message("B", qv, SEND, 100 + 50 * k)
        env.post_message("B", qe, SEND_IMM, 30 * k)
    bad_mr = env.a.reg_mr(600)
    bad_mr.key ^= 0x01
    failures = {250: (bad_mr, ST_LOC_PROT, 600), 252: (None, ST_LOC_LEN, mtu + 1)}
    # whether a failed or flushed WQE uses up PSNs is not specified, so the packets after SQE are
    # matched to the model's by their contents
    env.wire["AB"].psn_free_qps |= {251, 253}
    for qp in (qu, qd):
        mr, status, length = failures[qp.qpn]
        for k in range(2):
            env.post_message("A", qp, SEND, 200 + k)
        bad = env.post_message("A", qp, SEND, length, src_mr=mr, post_recv=False)
        bad.expect_status = status
        env.intent.lost.add(("A", qp.qpn, bad.idx))
        for k in range(3):
            rec = env.post_message("A", qp, (SEND, SEND_IMM)[k % 2], 300 + k, post_recv=False, signaled=k != 1)
            rec.expect_status = ST_FLUSH
            env.intent.lost.add(("A", qp.qpn, rec.idx))
    for qp in (qu, qd):
        await env.ring("A", qp)
    await env.ring("B", qv)
    await env.ring("B", qe)
    await env.drain(timeout_ns=DRAIN_NS)
    for qp in (qu, qd):
        rec = env.post_message("A", qp, SEND, 64, post_recv=False)
        rec.expect_status = ST_FLUSH
        env.intent.lost.add(("A", qp.qpn, rec.idx))
        await env.a.ring_sq(qp)
    await env.drain(timeout_ns=DRAIN_NS)
    for qp in (qu, qd):
        await env.a.modify_qp(qp, SQE, expect=P.CmdStBadState)
        await env.a.modify_qp(qp, RTS)
        for k in range(3):
            env.post_message("A", qp, SEND, 500 + k)
            env.post_message("B", qv if qp is qu else qe, SEND, 40 + k)
        await env.ring("A", qp)
        await env.ring("B", qv if qp is qu else qe)
    await env.drain(timeout_ns=DRAIN_NS)
    if event_log(env, "A"):
        env.problems.add(f"A wrote events {event_keys(event_log(env, 'A'))}; a move to SQE raises none")
    await env.finish()


async def sqe_flush_overflow(env, build):
    """A UC QP fails a SEND with a bad L_Key and enters SQE. Six SENDs posted in SQE are flushed by
    their doorbell into a send CQ of four entries that software has not polled, so the fourth
    flush CQE overflows it. The CQ raises CQ_ERROR, the flush CQE's error moves the QP on to ERR
    with QP_FATAL cause 6, its two posted receive WQEs are flushed on their own CQ, and the
    overflowing send CQE and the two behind it are discarded."""
    from model.events import EV_QP_FATAL

    await env.setup()
    queues, monitors = await _events_setup(env, "A")
    scq = await env.a.create_cq(82, 2)
    spare = await env.a.create_cq(84, 4)
    qu, _ = await env.connect(SVC_UC, 258, 259, mtu=MTU_CODES[1024], cqn_a=82, rcqn_a=83, cqn_b=85)
    rcq = env.a.cqs[83]
    for _ in range(2):
        env.a.post_recv(qu, env.a.reg_mr(512), 0, 512)
    await env.a.ring_rq(qu)
    bad_mr = env.a.reg_mr(600)
    bad_mr.key ^= 0x01
    env.a.post_send(qu, SEND, env.payload(600), mr=bad_mr)
    await env.a.ring_sq(qu)
    await env.sim.sleep(10_000.0)
    for k in range(6):
        env.a.post_send(qu, SEND, env.payload(100 + k), mr=env.a.reg_mr(100 + k))
    await env.a.ring_sq(qu)
    await env.sim.sleep(10_000.0)
    await env.drain(timeout_ns=DRAIN_NS)

    sends = [(c["wqe_idx"], c["status"], c["is_recv"]) for c in scq.polled]
    if sends != [(0, ST_LOC_PROT, 0)] + [(k, ST_FLUSH, 0) for k in range(1, 4)]:
        env.problems.add(f"send CQ holds {sends}, expected WQE 0 with status 4 and flush errors for 1 to 3")
    recvs = [(c["wqe_idx"], c["status"], c["is_recv"]) for c in rcq.polled]
    if recvs != [(0, ST_FLUSH, 1), (1, ST_FLUSH, 1)]:
        env.problems.add(f"receive CQ holds {recvs}, expected flush errors for receive WQEs 0 and 1")
    await env.expect_counter("A", "CntCqDiscards", 3)
    await env.a.modify_qp(qu, RTS, expect=P.CmdStBadState)
    _events_match(env, queues["A"], [(EV_CQ_ERROR, 82, 0), (EV_QP_FATAL, 258, 6)], "SQE flush overflow")
    if "A" in monitors:
        check_event_writes(env, monitors["A"], queues["A"], _cq_ranges(env.a))
    # the two CQs hold CQEs of WQEs posted outside the test's intent, so the final checks skip them
    for cqn in (82, 83):
        env.a.cqs.pop(cqn)
    env.a.qps[258].cq = env.a.qps[258].rcq = spare
    await env.finish()


# ----------------------------------------------------------- re-creation
async def qp_recreate(env, build):
    """Each side destroys its QP while a WRITE and SENDs of it are still in flight and creates it
    again at once, with new rings and PSNs. No packet of the old QP leaves after the DESTROY_QP,
    nothing of it lands after the receiver's DESTROY_QP, and the new QP's messages use its own
    receive WQEs and complete as usual."""
    await env.setup()
    mtu = 1024
    old_psn = 0x123456
    qa, qb = await env.connect(SVC_RC, 230, 231, mtu=MTU_CODES[mtu], cqn_a=80, cqn_b=81, psn_a=old_psn,
                               psn_b=0x654321)
    old = [env.post_message("A", qa, WRITE, 48 * mtu)]
    old += [env.post_message("A", qa, SEND, 3 * mtu + 7) for _ in range(3)]
    old.append(env.post_message("A", qa, WRITE, 20 * mtu))
    # more receive WQEs than the old QP takes, so one sits in the receive WQE cache
    for _ in range(3):
        env.b.post_recv(qb, env.b.reg_mr(4096), 0, 4096)
    pieces = watch_receives(env, "B", qb) + watch_writes(env, "B", old)
    await env.ring("A", qa)
    waited = 0.0
    while len(requests_from(env, "AB", 231)) < 8 and waited < 100_000.0:
        await env.sim.cycles(16)
        waited += 48.0
    # the shadows destroy their QPs when the command is written, ahead of the engines, so B's
    # ACKs of the old QP are not checked against them until the old traffic is over
    env.wire["BA"].loose_acks.add(230)
    await env.a.command(P.CmdDestroyQp, 230)
    gone_a = env.sim.now()
    await env.b.command(P.CmdDestroyQp, 231)
    gone_b = env.sim.now()
    forget(env, "A", (230,), (80,))
    forget(env, "B", (231,), (81,))
    new_psn = pk.psn_add(old_psn, 0x1000)
    qa, qb = await env.connect(SVC_RC, 230, 231, mtu=MTU_CODES[mtu], cqn_a=82, cqn_b=83, psn_a=new_psn,
                               psn_b=0x700000, ahn=qa.ahn)
    await env.sim.sleep(5000.0)
    env.wire["BA"].loose_acks.discard(230)
    for k in range(8):
        env.post_message("A", qa, (SEND, WRITE, SEND_IMM)[k % 3], 900 + 300 * k)
        env.post_message("B", qb, (SEND, WRITE)[k % 2], 1200 + 100 * k)
    await env.ring("A", qa)
    await env.ring("B", qb)
    await env.drain(timeout_ns=DRAIN_NS)

    stale = [e for e in requests_from(env, "AB", 231) if e.left_ns > gone_a and env.mode == "rtl"
             and 0 <= pk.psn_diff(e.packet.psn, old_psn) < 0x1000]
    if stale:
        env.problems.add(f"A sent psn {stale[0].packet.psn:#x} of the destroyed QP at {stale[0].left_ns:.0f} ns, "
                         f"after DESTROY_QP ended at {gone_a:.0f} ns")
    late = [(t, a) for t, a, _ in _writes_into(env, "B", pieces) if t > gone_b]
    if late:
        env.problems.add(f"{len(late)} writes of the destroyed QP landed in B's memory after its DESTROY_QP, the "
                         f"first at {late[0][0]:.0f} ns")
    if env.mode == "rtl" and not [e for e in requests_from(env, "AB", 231) if e.left_ns < gone_a]:
        env.problems.add("the old QP sent nothing before it was destroyed")
    env.counter_groups.append(("CntRxPackets", "CntDropQpState"))
    env.extra_counters = ()
    await env.finish()


def host_context(driver, qpn):
    """The QP's context as DESTROY_QP left it in the QP context table."""
    return S_QPC.unpack(S_QPC.from_bytes(bytes(driver.mem.read(driver.qpc_base + 128 * qpn, 96))))


def check_destroyed(env, side, qpn, next_psn, send_idx, epoch=None):
    """The context table holds the QP's final send state, with no active entry, once its DESTROY_QP
    has ended. The endpoint model keeps its contexts to itself, so only an engine is checked."""
    if env.mode != "rtl":
        return None
    ctx = host_context(env.sides[side].driver, qpn)
    common, req = ctx["common"], ctx["req"]
    got = (common["state"], req["next_psn"], req["una_psn"], req["send_idx"], req["sq_ci"], req["active"])
    want = (RESET, next_psn, next_psn, send_idx, send_idx, 0)
    if got != want:
        env.problems.add(f"{side} QP {qpn:#x} after DESTROY_QP: (state, next_psn, una_psn, send_idx, sq_ci, active) "
                         f"= ({', '.join(f'{v:#x}' for v in got)}), expected ({', '.join(f'{v:#x}' for v in want)})")
    if epoch is not None and common["epoch"] != epoch:
        env.problems.add(f"{side} QP {qpn:#x} after DESTROY_QP: epoch {common['epoch']}, expected {epoch}")
    return common["epoch"]


async def destroy_writes_send_state(env, build):
    """Six RC QP pairs (A's QPs 0x41 to 0x46, or 0x21 to 0x26 on a build of 64 QPs, start at PSN
    0x123456, MTU 512 B) each carry a 1,500 B
    SEND and a 700 B WRITE from A and a 600 B SEND and a 300 B WRITE from B. Once every CQE is
    written, each QP is destroyed while it still holds its scheduler entry, some at once and some a
    little later. The QP context read back from host memory after each DESTROY_QP holds the final
    send state (A: next_psn = una_psn = 0x12345B, send_idx = sq_ci = 2) and no active entry. The
    QPs are created again with new PSNs, carry the same traffic and are destroyed again, and host
    memory then holds their new final state and an epoch two above the first destroy's."""
    await env.setup()
    mtu = 512
    count = 6
    plan = {"A": ((SEND, 1500), (WRITE, 700)), "B": ((SEND, 600), (WRITE, 300))}
    packets = {side: sum(-(-n // mtu) for _, n in ops) for side, ops in plan.items()}
    drivers = {"A": env.a, "B": env.b}
    base_a = 0x41 if build.get("MAX_QPS", 65536) > 0x80 else 0x21
    base_b = base_a + 0x10

    async def generation(psn_a, psn_b, cqn_a, cqn_b, epochs):
        pairs = []
        for k in range(count):
            qa, qb = await env.connect(SVC_RC, base_a + k, base_b + k, mtu=MTU_CODES[mtu], cqn_a=cqn_a, cqn_b=cqn_b,
                                       psn_a=psn_a, psn_b=pk.psn_add(psn_b, k), ahn=pairs[0][0].ahn if pairs else None)
            pairs.append((qa, qb))
        for qa, qb in pairs:
            for side, qp in (("A", qa), ("B", qb)):
                for op, n in plan[side]:
                    env.post_message(side, qp, op, n)
        for qa, qb in pairs:
            await env.ring("A", qa)
            await env.ring("B", qb)
        # two send CQEs and one receive CQE per QP on each side
        cqs = {"A": env.a.cqs[cqn_a], "B": env.b.cqs[cqn_b]}
        start = env.sim.now()
        while any(len(cq.polled) < 3 * count for cq in cqs.values()) and env.sim.now() - start < DRAIN_NS:
            for side, cq in cqs.items():
                await drivers[side].poll_cq(cq, 64, timeout_ns=0.0)
            await env.sim.cycles(16)
        if any(len(cq.polled) < 3 * count for cq in cqs.values()):
            env.problems.add(f"CQEs missing before the destroy: A {len(cqs['A'].polled)}, B {len(cqs['B'].polled)}")
        for k, (qa, qb) in enumerate(pairs):
            await env.sim.cycles(40 * (k % 3))
            for side, qp, first in (("A", qa, psn_a), ("B", qb, pk.psn_add(psn_b, k))):
                await drivers[side].command(P.CmdDestroyQp, qp.qpn)
                epoch = epochs.get((side, qp.qpn))
                epochs[(side, qp.qpn)] = check_destroyed(env, side, qp.qpn, pk.psn_add(first, packets[side]),
                                                         len(plan[side]), None if epoch is None else (epoch + 2) % 256)
        return pairs

    epochs = {}
    pairs = await generation(0x123456, 0x654321, 40, 41, epochs)
    forget(env, "A", [qa.qpn for qa, _ in pairs], (40,))
    forget(env, "B", [qb.qpn for _, qb in pairs], (41,))
    await generation(0x200000, 0x700000, 42, 43, epochs)
    await env.finish()



def check_left_state(env, qp, sent, packets, wqes, owed=False):
    """The context that DESTROY_QP left in host memory holds the send state of the QP's last exit,
    with no active entry. A QP that took an RNR NAK or parked on its timer was rewound to its
    first PSN and WQE, and any other QP holds the PSN and WQE after the last ones it cut. Its flush,
    if owed, was dropped by the destroy, so sq_ci is still 0, unless the flush was handed over
    before the destroy. Returns the epoch and the RNR wait and park flags. Only an engine is
    checked, as in check_destroyed."""
    if env.mode != "rtl":
        return None, False, False
    ctx = host_context(env.a, qp.qpn)
    common, req = ctx["common"], ctx["req"]
    rewound = req["rnr_wait"] or not sent
    first = qp.start_psn
    want = (RESET, first if rewound else pk.psn_add(first, packets), first, 0 if rewound else wqes, 0, 0)
    got = (common["state"], req["next_psn"], req["una_psn"], req["send_idx"], req["sq_ci"], req["active"])
    if owed and got[4] == wqes:
        want = want[:4] + (wqes,) + want[5:]
    if got != want:
        env.problems.add(f"A QP {qp.qpn:#x} after DESTROY_QP: (state, next_psn, una_psn, send_idx, sq_ci, active) "
                         f"= ({', '.join(f'{v:#x}' for v in got)}), expected ({', '.join(f'{v:#x}' for v in want)})")
    return common["epoch"], bool(req["rnr_wait"]), bool(req["timer_park"])


async def destroy_in_every_state(env, build, bound_ns=20_000.0):
    """A's RC QPs are destroyed in every state that can keep a scheduler entry busy: waiting for
    ACKs from a peer that drops every request, in SQD with WQEs unacknowledged, in ERR with its
    flush owed behind three idle QPs that flush 4,096 WQEs each, just after an RNR NAK (0, 150, 400
    and 2,000 ns after it was seen leaving the peer), and parked on the transport timer among ten such QPs
    on eight active entries. Every DESTROY_QP ends within 20 us, and host memory then holds the
    QP's final send state (see check_left_state). Each QP and its peer are then created again with
    new PSNs, six pairs at a time, carry a SEND and a WRITE, and are destroyed again, after which
    host memory holds the exact final state and an epoch two above the first destroy's."""
    from env.scen_hosterr import FILLER_WQES, idle_qps, query_qp

    await env.setup()
    mtu = 1024
    dead = set()
    env.dirs["AB"].rules.append([lambda i, p: p.dest_qp in dead, "drop", 1 << 30])
    peer_of = 0x14
    slow = dict(mtu=MTU_CODES[mtu], sq_log=4, rq_log=4, timeout=10, retry=7, cqn_a=40, cqn_b=41)
    cases = []  # (QP, peer QP, packets, WQEs, flush owed)
    longest = [0.0]
    ahn = []

    async def destroy(side, qpn):
        start = env.sim.now()
        await env.sides[side].driver.command(P.CmdDestroyQp, qpn)
        took = env.sim.now() - start
        if took > longest[0]:
            longest[0] = took
        if took > bound_ns:
            env.problems.add(f"{side} QP {qpn:#x}: DESTROY_QP took {took:.0f} ns, bound {bound_ns:.0f} ns")

    def sent(qp):
        return bool(requests_of(env, qp))

    async def dead_pair(qpn, writes):
        qa, qb = await env.connect(SVC_RC, qpn, qpn + peer_of, ahn=ahn[0] if ahn else None, **slow)
        ahn[:] = [qa.ahn]
        dead.add(qb.qpn)
        for _ in range(writes):
            env.post_message("A", qa, WRITE, 1500)
        return qa, qb

    # Waiting for ACKs, and in SQD and in ERR with the same WQEs unacknowledged
    waiting, waiting_peer = await dead_pair(0x10, 2)
    sqd, sqd_peer = await dead_pair(0x11, 2)
    err, err_peer = await dead_pair(0x12, 2)
    for qa in (waiting, sqd, err):
        await env.ring("A", qa)
    if not await wait_until(env, lambda: all(len(requests_of(env, qa)) >= 4 for qa in (waiting, sqd, err)),
                            50_000.0, 100.0):
        env.problems.add("the WRITEs to the dead peers did not all leave")
    await env.a.modify_qp(sqd, SQD)
    fillers = await idle_qps(env, "A", 0x18, 3, FILLER_WQES, 50)
    for qp in fillers:
        await env.a.modify_qp(qp, ERR)
    await env.a.modify_qp(err, ERR)
    # The endpoint model has no QUERY_QP and never owes a flush
    state, owed = await query_qp(env.a, err.qpn) if env.mode == "rtl" else (ERR, 1)
    if (state, owed) != (ERR, 1):
        env.problems.add(f"QP {err.qpn:#x} moved to ERR behind the fillers: (state, flush_owed) = ({state}, {owed}), "
                         f"expected ({ERR}, 1)")
    for qa in (err, sqd, waiting):
        await destroy("A", qa.qpn)
    cases += [(waiting, waiting_peer, 4, 2, False), (sqd, sqd_peer, 4, 2, False), (err, err_peer, 4, 2, True)]

    # Just after an RNR NAK, while the QP rewinds and parks
    for k, delay in enumerate((0.0, 150.0, 400.0, 2000.0)):
        qa, qb = await env.connect(SVC_RC, 0x13 + k, 0x13 + k + peer_of, min_rnr_timer=20, rnr_retry=7,
                                   ahn=ahn[0], **slow)
        env.post_message("A", qa, SEND, 300, post_recv=False)
        await env.ring("A", qa)
        if not await wait_until(env, lambda: any(is_rnr_nak(e.packet) for e in responses_to(env, qa)), 50_000.0,
                                10.0):
            env.problems.add(f"QP {qa.qpn:#x}: no RNR NAK for a SEND to an empty receive queue")
        await env.sim.sleep(delay)
        await destroy("A", qa.qpn)
        cases.append((qa, qb, 1, 1, False))

    # Parked on the transport timer: ten waiting QPs on eight entries, destroyed 45 us on, a few
    # cycles apart
    parked = [await dead_pair(0x20 + k, 1) for k in range(10)]
    for qa, _ in parked:
        await env.ring("A", qa)
    await env.sim.sleep(45_000.0)
    for k, (qa, qb) in enumerate(parked):
        await env.sim.cycles(17 * (k % 4))
        await destroy("A", qa.qpn)
        cases.append((qa, qb, 2, 1, False))

    epochs, seen = {}, set()
    for qa, _, packets, wqes, owed in cases:
        epoch, rnr, park = check_left_state(env, qa, sent(qa), packets, wqes, owed)
        epochs[qa.qpn] = epoch
        seen |= {"rnr"} if rnr and not park else set()
        seen |= {"park"} if park else set()
    if env.mode == "rtl" and seen != {"rnr", "park"}:
        env.problems.add(f"destroyed QPs seen after an RNR NAK or a park: {sorted(seen)}, expected both")
    for _, qb, _, _, _ in cases:
        await destroy("B", qb.qpn)

    # Created again and carried live traffic, six QPs at a time so that no QP waits for an entry
    # and none parks
    dead.clear()
    forget(env, "A", [qa.qpn for qa, _, _, _, _ in cases] + [qp.qpn for qp in fillers], (40, 50, 51, 52))
    forget(env, "B", [qb.qpn for _, qb, _, _, _ in cases], (41,))
    for first in range(0, len(cases), 6):
        again = []
        for k, (qa, qb, _, _, _) in enumerate(cases[first:first + 6], first):
            pair = await env.connect(SVC_RC, qa.qpn, qb.qpn, mtu=MTU_CODES[mtu], cqn_a=42, cqn_b=43,
                                     psn_a=0x300000 + k, psn_b=0x500000 + k, ahn=ahn[0])
            again.append((k, pair[0]))
            env.post_message("A", pair[0], SEND, 1500)
            env.post_message("A", pair[0], WRITE, 700)
        for _, qa in again:
            await env.ring("A", qa)
        cq = env.a.cqs[42]
        start = env.sim.now()
        while len([c for c in cq.polled if not c["is_recv"]]) < 2 * (first + len(again)) and \
                env.sim.now() - start < DRAIN_NS:
            await env.a.poll_cq(cq, 64, timeout_ns=0.0)
            await env.sim.cycles(16)
        for k, qa in again:
            await destroy("A", qa.qpn)
            epoch = epochs[qa.qpn]
            check_destroyed(env, "A", qa.qpn, pk.psn_add(0x300000 + k, 3), 2,
                            None if epoch is None else (epoch + 2) % 256)
    env.result = dict(longest_destroy_ns=longest[0])
    await env.drain(timeout_ns=DRAIN_NS)
    await env.finish(check_model=False)


# --------------------------------------------------- UC and UD completions
async def uc_ud_send_completions(env, build):
    """UC and UD SENDs whose payload is read from host memory complete only once that payload has
    been read: the write address of each send CQE is issued after the last beat of every read of
    the message's payload."""
    await env.setup()
    mtu = 1024
    qu, _ = await env.connect(SVC_UC, 260, 261, mtu=MTU_CODES[mtu], cqn_a=84, cqn_b=85)
    qd, _ = await env.connect(SVC_UD, 262, 263, mtu=MTU_CODES[mtu], cqn_a=84, cqn_b=85)
    if env.mode == "rtl":
        from env.events import ReadMonitor, WriteMonitor

        reads, writes = ReadMonitor(env, "A"), WriteMonitor(env, "A")
    sources = {}
    for k in range(12):
        for qp, length in ((qu, 100 + 700 * k), (qd, 65 + 87 * k)):
            source = env.a.reg_mr(length)
            rec = env.post_message("A", qp, SEND, length, src_mr=source)
            sources[(qp.qpn, rec.idx)] = (source, length)
    await env.ring("A", qu)
    await env.ring("A", qd)
    await env.drain(timeout_ns=DRAIN_NS)
    if env.mode == "rtl":
        cq = env.a.cqs[84]
        for position, cqe in enumerate(cq.polled):
            line = (cq.base + 32 * position) & ~0x3F
            issued = [w["aw"] for w in writes.writes if w["addr"] == line]
            if len(issued) <= (position & 1) or cqe["is_recv"]:
                env.problems.add(f"CQE {position} of CQ 84: no write of its own was seen")
                continue
            aw = issued[position & 1]
            source, length = sources[(cqe["qpn"], cqe["wqe_idx"])]
            for address, n in source.pieces(0, length):
                bursts = reads.covering(address, n)
                late = [b for b in bursts if b["last"] is None or b["last"] > aw]
                if not bursts or late:
                    seen = f"until {late[0]['last']} ns" if late else "never"
                    env.problems.add(f"QP {cqe['qpn']} idx {cqe['wqe_idx']}: CQE issued at {aw:.0f} ns, payload "
                                     f"at {address:#x} read {seen}")
                    break
    await env.finish()


# ------------------------------------------------------- local invalidate
def post_local_invalidate(env, side, qp, key, signaled=True):
    driver = env.sides[side].driver
    rec = driver.post_send(qp, W_LOCAL_INV, b"", imm=key, signaled=signaled)
    env.intent.posted(driver, qp, rec)
    return rec


async def local_invalidate(env, build):
    """A local invalidate WQE on B invalidates one of B's regions, and a WRITE from A with its key
    then fails with a remote access error and places nothing. A local invalidate on A of its own
    source buffer makes a later SEND from that buffer fail with a local protection error, and one
    that names a region of another PD fails itself. Every outcome, key entry and event matches the
    model, and each CQE sits in SQ order."""
    from env.scenarios import _key_invalidated
    from model.events import EV_QP_FATAL

    await env.setup()
    queues, monitors = await _events_setup(env, "AB")
    mtu = 1024
    qa, qb = await env.connect(SVC_RC, 270, 271, mtu=MTU_CODES[mtu], cqn_a=86, cqn_b=87)
    region = env.b.reg_mr(4 * mtu)
    _watch(env, "B", region)
    post_local_invalidate(env, "B", qb, region.key)
    await env.b.ring_sq(qb)
    await env.drain(timeout_ns=DRAIN_NS)
    _key_invalidated(env, env.b, region, "local invalidate")
    write = env.post_message("A", qa, WRITE, 3 * mtu, dst_mr=region)
    write.expect_status, write.may_be_lost = 10, True
    await env.ring("A", qa)
    await env.drain(timeout_ns=DRAIN_NS)
    if any(region.read(0, 4 * mtu)):
        env.problems.add("a WRITE with a key that a local invalidate WQE had invalidated placed data")
    _events_match(env, queues["A"], [(EV_QP_FATAL, 270, 1)], "WRITE after local invalidate, requester")
    _events_match(env, queues["B"], [(EV_QP_FATAL, 271, 4)], "WRITE after local invalidate, responder")

    # the sender's own buffer, posted at once: the SEND ahead of the invalidate completes, the one
    # behind it fails, and the WQE after that is flushed
    qc, _ = await env.connect(SVC_RC, 272, 273, mtu=MTU_CODES[mtu], cqn_a=88, cqn_b=89)
    source = env.a.reg_mr(4000)
    env.post_message("A", qc, SEND, 2000, src_mr=source)
    post_local_invalidate(env, "A", qc, source.key)
    failed = env.post_message("A", qc, SEND, 2000, src_mr=source, src_offset=2000, post_recv=False)
    failed.expect_status = ST_LOC_PROT
    env.intent.lost.add(("A", qc.qpn, failed.idx))
    flushed = env.post_message("A", qc, WRITE, 100, post_recv=False)
    flushed.expect_status, flushed.may_be_lost = ST_FLUSH, True
    env.intent.lost.add(("A", qc.qpn, flushed.idx))
    await env.ring("A", qc)
    await env.drain(timeout_ns=DRAIN_NS)
    _key_invalidated(env, env.a, source, "local invalidate of a source buffer")
    _events_match(env, queues["A"], [(EV_QP_FATAL, 272, 8)], "SEND from an invalidated buffer")

    # a region of another PD is not the QP's to invalidate
    qe, _ = await env.connect(SVC_RC, 274, 275, mtu=MTU_CODES[mtu], cqn_a=90, cqn_b=91)
    other = env.a.reg_mr(256, pd=2)
    bad = post_local_invalidate(env, "A", qe, other.key, signaled=False)
    bad.expect_status = ST_LOC_PROT
    await env.a.ring_sq(qe)
    await env.drain(timeout_ns=DRAIN_NS)
    entry = S_KEY.unpack(S_KEY.from_bytes(env.a.mem.read(env.a.key_base + 64 * (other.key >> 8), 64)))
    if entry["state"] != 1 or entry["generation"] != 0:
        env.problems.add("a local invalidate of another PD's region wrote its key entry")
    _events_match(env, queues["A"], [(EV_QP_FATAL, 274, 8)], "local invalidate of another PD's region")
    for side, monitor in monitors.items():
        check_event_writes(env, monitor, queues[side], {})
    # The WRITE's later packets reach B while its error is on the way, so their split between
    # received and QP-state drops is timing's
    env.counter_groups.append(("CntRxPackets", "CntDropQpState"))
    await env.finish()


# -------------------------------------------------------------- SRQ limit
async def srq_limit(env, build):
    """SRQ_LIMIT is raised once per arm, by the SEND that leaves fewer WQEs posted than the limit,
    and the arm is then spent. An arm above the posted count fires at the next WQE taken, a limit of
    0 disarms, and a limit given to CREATE_SRQ arms as well. Entries, MSIs and the model agree."""
    from model.events import EV_SRQ_LIMIT, REG_SRQ_ARM

    await env.setup()
    queues, monitors = await _events_setup(env, "B")
    eq = queues["B"]
    srq = await env.b.create_srq(9, 5, pd=1)
    armed = await env.b.create_srq(10, 5, pd=1, limit=2)
    qa, qb = await env.connect(SVC_RC, 280, 281, mtu=MTU_CODES[1024], srq_b=srq, cqn_a=92, cqn_b=93)
    qc, qd = await env.connect(SVC_RC, 282, 283, mtu=MTU_CODES[1024], srq_b=armed, cqn_a=92, cqn_b=93)

    def post(qp, count):
        for _ in range(count):
            env.b.post_recv(qp, env.b.reg_mr(4096), 0, 4096)

    async def arm(number, limit):
        await env.b.dev.reg_write(REG_SRQ_ARM, number | limit << 16)

    async def sends(qp, count, label, expected):
        for k in range(count):
            env.post_message("A", qp, SEND, 300 + k, post_recv=False)
        await env.a.ring_sq(qp)
        await env.drain(timeout_ns=DRAIN_NS)
        _events_match(env, eq, expected, label)

    post(qb, 6)
    await env.b.ring_rq(qb)
    await arm(9, 3)
    await sends(qa, 3, "three of six taken, three left", [])
    await sends(qa, 1, "two left, below the limit of 3", [(EV_SRQ_LIMIT, 9, 0)])
    await sends(qa, 1, "one left, the arm spent", [])
    post(qb, 4)
    await env.b.ring_rq(qb)
    await arm(9, 8)
    await sends(qa, 1, "armed above the five posted", [(EV_SRQ_LIMIT, 9, 0)])
    await arm(9, 6)
    await arm(9, 0)
    await sends(qa, 2, "disarmed", [])

    post(qd, 4)
    await env.b.ring_rq(qd)
    await sends(qc, 2, "armed by CREATE_SRQ, two left", [])
    await sends(qc, 1, "armed by CREATE_SRQ, one left", [(EV_SRQ_LIMIT, 10, 0)])
    if "B" in monitors:
        check_event_writes(env, monitors["B"], eq, {})
    await env.finish()


# ------------------------------------------------------------ host errors
def fail_host(env, side, reads=(), writes=()):
    """Make the host answer reads or writes of physical ranges with SLVERR, and tell the models."""
    models = [env.sides[side].model]
    if env.mode == "rtl":
        host = env.sides[side].host
        host.read_errors.extend(reads)
        host.write_errors.extend(writes)
    else:
        models.append(env.engines[side])
    for model in {id(m): m for m in models}.values():
        model.read_errors.extend(reads)
        model.write_errors.extend(writes)


async def host_error_outcomes(env, build):
    """Failed host accesses against the model: an RC SEND whose payload read fails leaves with an
    inverted ICRC, completes with status 2 and moves its QP to ERR with QP_FATAL cause 7, and a WQE
    posted after it is flushed. A UD SEND whose payload read fails completes with status 2 and
    moves its QP to SQE with no event, and SQE to RTS resumes. A failed CQE write raises CQ_ERROR
    with cause 10, the CQ stays usable, and the next CQE takes the next slot."""
    from model.events import EV_CQ_ERROR, EV_QP_FATAL

    await env.setup()
    queues, monitors = await _events_setup(env, "AB")
    mtu = 1024
    drops = 0
    for svc, qpn in ((SVC_RC, 290), (SVC_UD, 292)):
        qp, _ = await env.connect(svc, qpn, qpn + 1, mtu=MTU_CODES[mtu], cqn_a=94, cqn_b=95)
        env.post_message("A", qp, SEND, 300)
        await env.ring("A", qp)
        await env.drain(timeout_ns=DRAIN_NS)
        source = env.a.reg_mr(700)
        fail_host(env, "A", reads=[(address, address + n) for address, n in source.pieces(0, 700)])
        # the packet's payload is what the host returned for the failed read, and whether the
        # flushed WQE uses up a PSN is not specified
        env.wire["AB"].loose_qps.add(qpn + 1)
        env.wire["AB"].psn_free_qps.add(qpn + 1)
        failed = env.post_message("A", qp, SEND, 700, src_mr=source, post_recv=False)
        failed.expect_status = ST_LOC_QP_OP
        env.intent.lost.add(("A", qpn, failed.idx))
        await env.a.ring_sq(qp)
        await env.drain(timeout_ns=DRAIN_NS)
        drops += 1
        flushed = env.post_message("A", qp, SEND, 64, post_recv=False)
        flushed.expect_status = ST_FLUSH
        env.intent.lost.add(("A", qpn, flushed.idx))
        await env.a.ring_sq(qp)
        await env.drain(timeout_ns=DRAIN_NS)
        if svc == SVC_UD:
            await env.a.modify_qp(qp, RTS)
            env.post_message("A", qp, SEND, 200)
            await env.ring("A", qp)
            await env.drain(timeout_ns=DRAIN_NS)
    _events_match(env, queues["A"], [(EV_QP_FATAL, 290, 7)], "failed payload reads")
    await env.expect_counter("B", "CntDropIcrc", drops)

    # a receive CQE write that fails
    qa, qb = await env.connect(SVC_RC, 294, 295, mtu=MTU_CODES[mtu], cqn_a=96, cqn_b=97)
    cq = qb.rcq
    fail_host(env, "B", writes=[(cq.base + 32, cq.base + 64)])
    recs = [env.post_message("A", qa, SEND, 100 + k) for k in range(3)]
    env.intent.lost.add(("A", qa.qpn, recs[1].idx))
    await env.ring("A", qa)
    await poll_until(env, env.b, cq, lambda polled: len(polled) >= 1, 100_000.0)
    await env.sim.sleep(10_000.0)
    _events_match(env, queues["B"], [(EV_CQ_ERROR, cq.cqn, 10)], "failed CQE write")
    # software steps over the slot that was never written
    cq.ci = (cq.ci + 1) & 0xFFFF
    await env.b.dev.reg_write(P.RegCqDoorbell, cq.cqn | cq.ci << 16)
    await env.drain(timeout_ns=DRAIN_NS)
    placed = env.b.qps[295].recv_posted[recs[1].idx]
    if placed.mr.read(placed.offset, recs[1].length) != recs[1].data:
        env.problems.add("the SEND whose CQE write failed was not placed")
    placed.completed += 1
    for side, monitor in monitors.items():
        check_event_writes(env, monitor, queues[side], {cq.cqn: (cq.base, cq.base + 32 * cq.size)})
    if env.mode == "rtl":
        await env.expect_counter("A", "CntHostErrors", 2)
        await env.expect_counter("B", "CntHostErrors", 1)
    await env.finish()


# ------------------------------------------------------------------ UD GRH
async def ud_grh(env, build):
    """UD SENDs with and without a GRH into receive buffers of exactly the size they need. With a
    GRH the 40 GRH bytes as received fill the start of the buffer, the payload follows, the CQE has
    its grh bit set and counts the 40 bytes, and a buffer one byte short completes with a local
    length error. Without a GRH the payload starts at the first byte and the bit is clear. Bytes
    past what was placed are never written."""
    gid_a, gid_b = 0xFE80_0000_0000_0000_0000_0000_0000_00C1, 0xFE80_0000_0000_0000_0000_0000_0000_00D2
    await env.setup(gids_a=[gid_a], gids_b=[gid_b])
    mtu = 1024
    await env.a.create_ah(30, LID_B, sl=2, grh=dict(dgid=gid_b, hop_limit=17, tclass=0x28, flow_label=0xBEEF))
    await env.b.create_ah(30, env.a.lid, grh=dict(dgid=gid_a))
    await env.a.create_ah(31, LID_B)
    await env.b.create_ah(31, env.a.lid)
    pairs = [(True, *await env.connect(SVC_UD, 300, 301, mtu=MTU_CODES[mtu], ahn=30, cqn_a=100, cqn_b=98)),
             (False, *await env.connect(SVC_UD, 302, 303, mtu=MTU_CODES[mtu], ahn=31, cqn_a=100, cqn_b=99))]
    sent = {}
    for grh, qa, qb in pairs:
        head = 40 if grh else 0
        cases = [(n, n + head) for n in (0, 1, 100, mtu - 40, mtu)]
        if grh:
            cases.append((100, 139))
        for n, size in cases:
            mr = env.b.reg_mr(size + 64)
            mr.write(0, b"\xA5" * (size + 64))
            env.b.post_recv(qb, mr, 0, size)
            rec = env.post_message("A", qa, SEND, n, post_recv=False)
            sent.setdefault(qb.qpn, []).append((rec, mr, size))
        watch_receives(env, "B", qb)
        await env.ring("A", qa, rq=True)
    for grh, qa, qb in pairs:
        await poll_until(env, env.b, qb.rcq, lambda polled, q=qb: len(polled) >= len(sent[q.qpn]), 200_000.0)
    raw_requests = {}
    for record in env.capture.records:
        if record.direction == "AB":
            p = pk.decode(record.data)
            raw_requests[(p.dest_qp, p.payload)] = record.data
    for grh, qa, qb in pairs:
        cq = qb.rcq
        got = cq.polled
        if len(got) != len(sent[qb.qpn]):
            env.problems.add(f"QP {qb.qpn}: {len(got)} receive CQEs, expected {len(sent[qb.qpn])}")
        for position, (cqe, (rec, mr, size)) in enumerate(zip(got, sent[qb.qpn])):
            raw = env.b.mem.read(cq.base + 32 * position, 32)
            flag = (raw[2] >> 4) & 1
            head = 40 if grh else 0
            label = f"QP {qb.qpn} SEND of {rec.length} B into {size} B"
            if rec.length + head > size:
                if cqe["status"] != ST_LOC_LEN:
                    env.problems.add(f"{label}: status {cqe['status']}, expected a local length error")
                continue
            if (cqe["status"], cqe["byte_len"], flag, cqe["src_qp"]) != (ST_OK, rec.length + head, int(grh), qa.qpn):
                env.problems.add(f"{label}: status, length, grh and source QP {cqe['status']}, "
                                 f"{cqe['byte_len']}, {flag}, {cqe['src_qp']}, expected 0, {rec.length + head}, "
                                 f"{int(grh)}, {qa.qpn}")
            data = raw_requests.get((qb.qpn, rec.data))
            placed = mr.read(0, size + 64)
            want = (data[8:48] if grh and data else b"") + rec.data
            if data is None or placed[:len(want)] != want:
                env.problems.add(f"{label}: buffer holds {placed[:48].hex()}..., expected the GRH as received "
                                 "and the payload behind it" if grh else f"{label}: payload not at the start")
            if placed[len(want):] != b"\xA5" * (size + 64 - len(want)):
                env.problems.add(f"{label}: bytes written past the datagram")
    forget(env, "B", (301, 303), (98, 99))
    await env.drain(timeout_ns=DRAIN_NS)
    await env.finish()



async def srq_recreate(env, build):
    """An SRQ is destroyed while the second WQE of a pair read from it sits in the receive WQE
    cache, and is created again under its number with a new ring. The new ring first holds one
    WQE, so no pair read brings its WQE 1, and the second SEND finds WQE 1 only in the cache. Both
    SENDs land in the new ring's buffers and nothing lands in the old ones."""
    await env.setup()
    srq = await env.b.create_srq(6, 6, pd=1)
    qa, qb = await env.connect(SVC_RC, 240, 241, mtu=MTU_CODES[1024], cqn_a=86, cqn_b=87, srq_b=srq)
    old = [env.b.reg_mr(2048) for _ in range(3)]
    for mr in old:
        env.b.post_recv(qb, mr, 0, 2048)
    env.post_message("A", qa, SEND, 500, post_recv=False)
    await env.ring("A", qa)
    await env.drain(timeout_ns=DRAIN_NS)

    await env.a.command(P.CmdDestroyQp, 240)
    await env.b.command(P.CmdDestroyQp, 241)
    forget(env, "A", (240,), (86,))
    forget(env, "B", (241,), (87,))
    await env.b.command(P.CmdDestroySrq, 6)
    pieces = [p for mr in old[1:] for p in _watch(env, "B", mr)]
    gone = env.sim.now()
    srq = await env.b.create_srq(6, 6, pd=1)
    qa, qb = await env.connect(SVC_RC, 242, 243, mtu=MTU_CODES[1024], cqn_a=88, cqn_b=89, srq_b=srq)
    env.b.post_recv(qb, env.b.reg_mr(2048), 0, 2048)
    env.post_message("A", qa, SEND, 700, post_recv=False)
    await env.ring("A", qa)
    await env.drain(timeout_ns=DRAIN_NS)
    for _ in range(2):
        env.b.post_recv(qb, env.b.reg_mr(2048), 0, 2048)
    env.post_message("A", qa, SEND, 900, post_recv=False)
    await env.ring("A", qa)
    await env.drain(timeout_ns=DRAIN_NS)
    got = [(c["wqe_idx"], c["status"]) for c in cqes_of(qb.rcq, qb.qpn, True)]
    if got != [(0, ST_OK), (1, ST_OK)]:
        env.problems.add(f"receive CQEs of the new SRQ {got}, expected WQEs 0 and 1 with status 0")
    late = [(t, a) for t, a, _ in _writes_into(env, "B", pieces) if t > gone]
    if late:
        env.problems.add(f"{len(late)} writes landed in buffers of the destroyed SRQ, the first at {late[0][0]:.0f} ns")
    await env.finish()


SCENARIOS_QP = {
    "err_under_traffic": (err_under_traffic, {}),
    "err_on_srq": (err_on_srq, {}),
    "flush_full_cq": (flush_full_cq, {}),
    "err_mid_message": (err_mid_message, {}),
    "fatal_then_flush": (fatal_then_flush, {}),
    "invalid_request_mid_send": (invalid_request_mid_send, {}),
    "sqd_under_traffic": (sqd_under_traffic, {}),
    "sqe_uc_ud": (sqe_uc_ud, {}),
    "sqe_flush_overflow": (sqe_flush_overflow, {}),
    "qp_recreate": (qp_recreate, dict(backpressure=0.0)),
    "destroy_writes_send_state": (destroy_writes_send_state, {}),
    "destroy_in_every_state": (destroy_in_every_state, {}),
    "srq_recreate": (srq_recreate, {}),
    "uc_ud_send_completions": (uc_ud_send_completions, dict(jitter_ns=300.0)),
    "local_invalidate": (local_invalidate, {}),
    "srq_limit": (srq_limit, {}),
    "host_error_outcomes": (host_error_outcomes, {}),
    "ud_grh": (ud_grh, {}),
}
