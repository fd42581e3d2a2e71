"""Top-level tests of error completions, READ depth and lengths, timer codes and host errors."""

import random

from env.scenarios import (RECOVERY_COUNTERS, SEND, SEND_IMM, SEND_INV, WRITE, WRITE_IMM, MTU_CODES, _events_match,
                           _events_setup, _key_invalidated, expect_counters, is_rnr_nak, is_seq_nak, requests_of,
                           responses_to, wait_until)
from env.scen_qp import DRAIN_NS, cqes_of, fail_host, forget
from env.scen_read import FILL, _rewrite_wqe, finish as finish_reads, post_read
from model import packet as pk
from model.endpoint import ERR as ERR_STATE, SVC_RC, SVC_UC, rnr_ticks
from model.events import EV_CQ_ERROR, EV_QP_FATAL
from model.pkgdefs import PKG_DEFS as P

ST_OK, ST_LOC_QP_OP, ST_LOC_PROT, ST_FLUSH, ST_BAD_RESP = 0, 2, 4, 5, 7
CAUSE_RETRY, CAUSE_LOCAL_OP, CAUSE_LOCAL_PROT, CAUSE_HOST_BUS = 2, 7, 8, 10


# ------------------------------------------------------------------ helpers
def hold_tx(env, side):
    """Stop an engine's link stream until the returned function is called."""
    from env.rtl import pause_generator

    tx = env.sides[side].tx
    tx.set_pause_generator(None)
    tx.pause = True

    def release():
        tx.pause = False
        if env.cfg.backpressure:
            tx.set_pause_generator(pause_generator(random.Random(env.rng.random()), env.cfg.backpressure))

    return release


def statuses(cq, qpn, recv=False):
    return [(c["wqe_idx"], c["status"]) for c in cqes_of(cq, qpn, recv)]


def expected_statuses(env, side, qpn):
    return [(r.idx, getattr(r, "expect_status", ST_OK)) for r in env.intent.messages.get((side, qpn), [])
            if r.signaled or getattr(r, "expect_status", ST_OK)]


def expect_error(env, rec, status, side="A", qpn=None):
    """A send WQE that completes in error and whose message never reaches the peer's software."""
    rec.expect_status = status
    env.intent.lost.add((side, qpn, rec.idx))


def aligned_source(driver, length, align=4096):
    """A region and an offset in it whose virtual address starts a 4 KB page, so that each packet
    of up to one MTU is read or written in a single burst."""
    mr = driver.reg_mr(length + align)
    return mr, (-mr.va) % align


def phys(mr, offset, length):
    return [(address, address + n) for address, n in mr.pieces(offset, length)]


def resize_payload(length):
    """A link mutation that cuts a packet's payload to length bytes and gives it a good ICRC."""
    def change(data):
        p = pk.decode(data)
        p.payload = p.payload[:length]
        p.pad_cnt = None
        p.icrc = None
        return pk.encode(p)

    return change


def forget_requester(env, side, qpns):
    """Leave a requester's QPs and CQs out of the common checks but keep their messages, which
    the peer's receive checks still use."""
    driver = env.sides[side].driver
    for qpn in qpns:
        qp = driver.qps.pop(qpn)
        driver.cqs.pop(qp.cq.cqn, None)


# ------------------------------------------------------- local error behind ACKs
async def defect_local_err_behind_acks(env, build):
    """Three RC QPs send two SENDs and two WRITEs while the peer's ACKs are held back, then a WQE
    that fails its local checks, then two more WQEs. The failed WQE has an L_Key that names no
    region on the first QP, a buffer that runs 400 B past its region on the second (and is
    unsignaled there), and a region of another PD on the third. Nothing of the failed WQE or
    later ones leaves. The earlier WQEs complete with status 0 once the ACKs arrive, then the
    failed WQE with status 4 and QP_FATAL cause 8, then the later two with flush errors, the
    unsignaled one included. Every signaled WQE gets one CQE, in SQ order."""
    await env.setup()
    queues, _ = await _events_setup(env, "A")
    mtu = 1024
    cases = []
    for k in range(3):
        qa, _ = await env.connect(SVC_RC, 20 + 2 * k, 21 + 2 * k, mtu=MTU_CODES[mtu], cqn_a=30 + k, cqn_b=33)
        cases.append(qa)
    release = hold_tx(env, "B")
    held_at = env.sim.now()
    slots = []
    for k, qa in enumerate(cases):
        for op, length, signaled in ((SEND, 2000, True), (WRITE, 3000, k != 1), (SEND_IMM, 100, False),
                                     (WRITE, 500, True)):
            env.post_message("A", qa, op, length, signaled=signaled)
        source = env.a.reg_mr(800, pd=2 if k == 2 else 1)
        bad = env.post_message("A", qa, SEND, 800, src_mr=source, post_recv=False, signaled=k != 1)
        if k == 0:
            _rewrite_wqe(env.a, qa, bad, lkey=(3900 << 8) | 0x5A)
        elif k == 1:
            _rewrite_wqe(env.a, qa, bad, laddr=source.va + 400)
        expect_error(env, bad, ST_LOC_PROT, qpn=qa.qpn)
        slot = qa.sq_base + 128 * (bad.idx & ((1 << qa.sq_log) - 1))
        slots.append(slot)
        env.sides["A"].host.watched_reads.append((slot, slot + 128))
        for op, length, signaled in ((SEND, 300, True), (WRITE, 200, False)):
            expect_error(env, env.post_message("A", qa, op, length, signaled=signaled, post_recv=False), ST_FLUSH,
                         qpn=qa.qpn)
        await env.ring("A", qa)
    await env.sim.sleep(40_000.0)
    released_at = env.sim.now()
    release()
    await env.drain(timeout_ns=DRAIN_NS)
    # the failed WQEs must have been read while the ACKs were held, or the case was not met
    log = env.sides["A"].host.read_log
    fetched = [slot for slot in slots if any(t < released_at and slot <= a < slot + 128 for t, a, _ in log)]
    if len(fetched) < len(slots):
        env.problems.add(f"{len(fetched)} of the {len(slots)} failed WQEs were read before the ACKs were let go")

    # seven PSNs: 2 + 3 + 1 + 1 packets
    for qa in cases:
        got, want = statuses(qa.cq, qa.qpn), expected_statuses(env, "A", qa.qpn)
        if got != want:
            env.problems.add(f"QP {qa.qpn}: send CQEs (index, status) {got}, expected {want}")
        sent = requests_of(env, qa)
        beyond = [e.packet.psn for e in sent if pk.psn_diff(e.packet.psn, qa.start_psn) >= 7]
        if beyond:
            env.problems.add(f"QP {qa.qpn}: requests at psn {beyond} from the failed WQE on")
        answers = responses_to(env, qa)
        if sent and answers and min(e.left_ns for e in answers) < max(e.left_ns for e in sent):
            env.problems.add(f"QP {qa.qpn}: an ACK left before the last request, so none was held back "
                             f"(hold from {held_at:.0f} ns)")
    _events_match(env, queues["A"], [(EV_QP_FATAL, 20, CAUSE_LOCAL_PROT), (EV_QP_FATAL, 22, CAUSE_LOCAL_PROT),
                                     (EV_QP_FATAL, 24, CAUSE_LOCAL_PROT)], "local errors behind ACKs", ordered=False)
    await _local_err_behind_dead_peer(env, queues["A"])
    await env.finish()


async def _local_err_behind_dead_peer(env, queue, retry=1, code=3):
    """The same behind WQEs whose peer never answers. The oldest ends with status 12 once the
    retries are spent, and the QP's ERR flushes the other outstanding one, the failed WQE and the
    WQE behind it. Only the retry-exceeded QP_FATAL is raised."""
    from env.scenarios import ack_timeout_ns, tick_ns

    qa, _ = await env.connect(SVC_RC, 26, 27, mtu=MTU_CODES[1024], cqn_a=34, cqn_b=33, retry=retry, timeout=code)
    env.dirs["AB"].rules.append([lambda i, p: p.dest_qp == 27, "drop", 1 << 30])
    for op, length, signaled, status in ((WRITE, 2000, True, 12), (WRITE, 500, False, ST_FLUSH)):
        expect_error(env, env.post_message("A", qa, op, length, signaled=signaled), status, qpn=26)
    source = env.a.reg_mr(800)
    bad = env.post_message("A", qa, SEND, 800, src_mr=source, post_recv=False)
    _rewrite_wqe(env.a, qa, bad, lkey=(3901 << 8) | 0x5A)
    expect_error(env, bad, ST_FLUSH, qpn=26)
    expect_error(env, env.post_message("A", qa, SEND, 300, post_recv=False), ST_FLUSH, qpn=26)
    await env.a.ring_sq(qa)
    limit = (retry + 3) * 2 * ack_timeout_ns(env, code)
    await wait_until(env, lambda: sum(e.packet.psn == qa.start_psn for e in requests_of(env, qa)) > retry, limit)
    await env.sim.sleep(ack_timeout_ns(env, code) + 2 * tick_ns(env))
    # the timeout that spends the count sends nothing, so the shadow hears of it here
    env.sides["A"].model.timeout(qa.qpn)
    await env.drain(timeout_ns=limit)
    got, want = statuses(qa.cq, 26), expected_statuses(env, "A", 26)
    if got != want:
        env.problems.add(f"QP 26 behind a dead peer: send CQEs (index, status) {got}, expected {want}")
    _events_match(env, queue, [(EV_QP_FATAL, 26, CAUSE_RETRY)], "local error behind a dead peer")


# ---------------------------------------------------------- READ response length
async def defect_read_resp_length(env, build):
    """READ responses whose length the link changes, with a good ICRC: a Middle one beat (64 B)
    short on one QP, and a Last of 4 B where the READ needs 100 on the other. Each READ completes
    with status 7 though unsignaled, its QP goes to ERR, so a SEND posted after it is flushed, and
    no byte of the changed packet reaches the local buffer."""
    await env.setup()
    mtu = 1024
    qm, _ = await env.connect(SVC_RC, 40, 41, mtu=MTU_CODES[mtu], cqn_a=34, cqn_b=36)
    ql, _ = await env.connect(SVC_RC, 42, 43, mtu=MTU_CODES[mtu], cqn_a=35, cqn_b=36)
    rules = env.dirs["BA"].rules
    rules.append([lambda i, p: p.dest_qp == 40 and p.op == pk.READ_RESP_MIDDLE, resize_payload(mtu - 64), 1])
    rules.append([lambda i, p: p.dest_qp == 42 and p.op == pk.READ_RESP_LAST, resize_payload(4), 1])
    cases = ((qm, post_read(env, "A", qm, 3 * mtu + 100, signaled=False), mtu),
             (ql, post_read(env, "A", ql, 2 * mtu + 100, signaled=False), 2 * mtu))
    for qa, rec, _ in cases:
        rec.expect_status = ST_BAD_RESP
        await env.a.ring_sq(qa)
    await env.drain(timeout_ns=DRAIN_NS)
    if env.dirs["BA"].stats["mutated"] != 2:
        env.problems.add(f"the link changed {env.dirs['BA'].stats['mutated']} READ responses, expected 2")

    for qa, rec, cut in cases:
        got = statuses(qa.cq, qa.qpn)
        if got != [(rec.idx, ST_BAD_RESP)]:
            env.problems.add(f"QP {qa.qpn}: CQEs {got}, expected status 7 for the READ at index {rec.idx}")
        tail = rec.sink.read(cut, rec.length - cut)
        if tail != bytes([FILL]) * len(tail):
            written = next(i for i, b in enumerate(tail) if b != FILL)
            env.problems.add(f"QP {qa.qpn}: the READ's buffer changed at byte {cut + written}, in or after the "
                             "changed response")
        probe = env.post_message("A", qa, SEND, 64, post_recv=False)
        expect_error(env, probe, ST_FLUSH, qpn=qa.qpn)
        await env.a.ring_sq(qa)
    await env.drain(timeout_ns=DRAIN_NS)
    # a response right behind the changed one may still find its QP in RTS
    env.counter_groups.append(("CntRxPackets", "CntDropQpState"))
    await finish_reads(env)


# ------------------------------------------------------------- sixteen READs
async def defect_sixteen_reads(env, build):
    """A QP with max_rd_atomic 16, against a responder that grants its 16 resources, posts
    seventeen 1 KB READs while the responder's link is held. Sixteen requests leave before the
    first response arrives and the seventeenth only after it. All complete with no timeout,
    rewind or duplicate. The READs are one packet each, so the responses the responder holds
    stay well inside its read-response window."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    mtu = 4096
    qa, _ = await env.connect(SVC_RC, 50, 51, mtu=MTU_CODES[mtu], cqn_a=37, max_rd_atomic=16, timeout=12)
    release = hold_tx(env, "B")
    for _ in range(17):
        post_read(env, "A", qa, 1024)
    await env.a.ring_sq(qa)
    if not await wait_until(env, lambda: len(requests_of(env, qa)) >= 16, 30_000.0, 200.0):
        env.problems.add(f"{len(requests_of(env, qa))} READ requests left while the responder was held, "
                         "expected 16")
    await env.sim.sleep(3_000.0)
    release()
    await env.drain(timeout_ns=DRAIN_NS)

    answers = [env.arrival_ns(e) for e in responses_to_reads(env, qa)]
    first = min((t for t in answers if t is not None), default=None)
    sent = requests_of(env, qa)
    if first is None or len(sent) != 17:
        env.problems.add(f"{len(sent)} READ requests and {len(answers)} responses, expected 17 of each")
    else:
        early = sum(1 for e in sent if e.left_ns < first)
        if early != 16:
            env.problems.add(f"{early} READ requests left before the first response arrived, expected 16")
    await expect_counters(env, "B", CntDupRequests=0)
    await finish_reads(env)


def responses_to_reads(env, qp):
    return [e for e in env.events if e.direction == "BA" and e.packet is not None and e.packet.dest_qp == qp.qpn
            and e.packet.op in (pk.READ_RESP_FIRST, pk.READ_RESP_MIDDLE, pk.READ_RESP_LAST, pk.READ_RESP_ONLY)]


# ------------------------------------------------------------- timer codes
TICK_CYCLES = 1


async def defect_timeout_codes(env, build):
    """With TIMER_TICK at one cycle, the ACK of a WRITE on a QP with timeout code 16 is lost. The
    retransmission leaves 2^16 ticks after the last request, within one tick plus the host read
    of its payload. On another QP a SEND meets an empty receive queue at a responder whose RNR
    timer code is 31, and it is sent again 491.52 ms later scaled to the tick (120,000 ticks),
    within one tick plus the reads of its admission."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    await env.a.dev.reg_write(P.RegTimerTick, TICK_CYCLES)
    tick = env.sides["A"].model.tick_ns()
    lead = env.sides["A"].model.regs[P.RegRecoveryLead] * 3.0
    # The retransmission reads its payload after the timer fires, and after an RNR wait the QP
    # may also have to be admitted again, which reads its context and WQE first.
    host_read = env.cfg.host_latency_ns + env.cfg.jitter_ns
    late = tick + 2 * host_read + 300.0
    rnr_late = tick + 4 * host_read + 1000.0
    code = 16
    qt, _ = await env.connect(SVC_RC, 60, 61, mtu=MTU_CODES[1024], cqn_a=38, timeout=code)
    qr, qr_peer = await env.connect(SVC_RC, 62, 63, mtu=MTU_CODES[1024], cqn_a=39, timeout=20, min_rnr_timer=31,
                                    rnr_retry=7)
    env.dirs["BA"].rules.append([lambda i, p: p.dest_qp == 60 and p.op == pk.ACKNOWLEDGE, "drop", 1])
    env.post_message("A", qt, WRITE, 1000)
    send = env.post_message("A", qr, SEND, 500, post_recv=False)
    await env.a.ring_sq(qt)
    await env.a.ring_sq(qr)
    if not await wait_until(env, lambda: any(is_rnr_nak(e.packet) for e in responses_to(env, qr)), 50_000.0, 500.0):
        env.problems.add("no RNR NAK came back for a SEND to an empty receive queue")
    buffer = env.b.reg_mr(send.length)
    env.b.post_recv(env.b.qps[63], buffer, 0, send.length)
    await env.b.ring_rq(env.b.qps[63])
    await env.drain(timeout_ns=(120_000 + 1000) * tick + 100_000.0)

    programmed = (1 << code) * tick
    sent = requests_of(env, qt)
    if len(sent) != 2 or sent[1].packet.psn != qt.start_psn:
        env.problems.add(f"QP 60 sent psns {[e.packet.psn for e in sent]}, expected {qt.start_psn} twice")
    else:
        gap = sent[1].left_ns - sent[0].left_ns
        env.result = dict(timeout_16_us=gap / 1000, timeout_16_target_us=programmed / 1000)
        if not programmed - tick - lead <= gap <= programmed + late:
            env.problems.add(f"timeout code 16: retransmission {gap:.0f} ns after the request, expected "
                             f"{programmed:.0f} ns (2^16 ticks of {tick:.0f} ns)")

    naks = [e for e in responses_to(env, qr) if is_rnr_nak(e.packet)]
    again = [e for e in requests_of(env, qr) if e.packet.psn == qr.start_psn]
    delay = rnr_ticks(31) * tick
    if len(naks) != 1 or len(again) != 2:
        env.problems.add(f"QP 62: {len(naks)} RNR NAKs and {len(again)} sends of the SEND, expected 1 and 2")
    elif env.arrival_ns(naks[0]) is not None:
        wait = again[1].left_ns - env.arrival_ns(naks[0])
        env.result = dict(getattr(env, "result", None) or {}, rnr_31_us=wait / 1000, rnr_31_target_us=delay / 1000)
        if not delay - tick <= wait <= delay + rnr_late:
            env.problems.add(f"RNR code 31: resent {wait:.0f} ns after the NAK arrived, expected {delay:.0f} ns "
                             f"({rnr_ticks(31)} ticks of {tick:.0f} ns)")
    await expect_counters(env, "A", CntTimeouts=1, CntRnrWaits=1)
    await env.finish()


# ------------------------------------------------------------- repeated NAK
async def _nak_duplicated(env):
    """A lost request whose sequence NAK the link delivers twice, on a QP with one retry. The
    copy is no new loss, so the QP rewinds once and spends its one retry once: a second rewind
    would find the count spent and end the QP with status 12."""
    qa, _ = await env.connect(SVC_RC, 70, 71, mtu=MTU_CODES[1024], cqn_a=40, retry=1, timeout=10)
    lost = pk.psn_add(qa.start_psn, 4)
    env.dirs["AB"].rules.append([lambda i, p: p.dest_qp == 71 and p.psn == lost, "drop", 1])
    env.dirs["BA"].rules.append([lambda i, p: p.dest_qp == 70 and is_seq_nak(p), "duplicate", 1])
    for _ in range(10):
        env.post_message("A", qa, WRITE, 1000)
    await env.ring("A", qa)
    await env.drain(timeout_ns=DRAIN_NS)
    if env.dirs["BA"].stats["duplicated"] != 1:
        env.problems.add("the sequence NAK was not duplicated")
    sends = {}
    for e in requests_of(env, qa):
        sends[e.packet.psn] = sends.get(e.packet.psn, 0) + 1
    want = {pk.psn_add(qa.start_psn, k): 1 + (k >= 4) for k in range(10)}
    if sends != want:
        env.problems.add(f"QP 70 sends per psn {sends}, expected {want} (one rewind to {lost})")


async def _ack_after_rewind(env):
    """Sixteen 4-packet WRITEs are posted while the peer's link is held. The first eight go out,
    which is as many sent and unacknowledged WQEs as a QP may have, the QP times out once and
    rewinds, and the hold ends after eight packets have been sent again. The held ACKs name PSNs
    that were sent before the rewind and lie beyond the send point. Each retires its WQEs, and no
    request at or before an ACK's PSN leaves once that ACK has been taken."""
    mtu = 4096
    messages, packets = 16, 4
    qa, _ = await env.connect(SVC_RC, 72, 73, mtu=MTU_CODES[mtu], cqn_a=41, timeout=3, retry=7)
    release = hold_tx(env, "B")
    for _ in range(messages):
        env.post_message("A", qa, WRITE, packets * mtu)
    await env.ring("A", qa)
    first_pass = P.SentWqeLimit * packets
    if not await wait_until(env, lambda: len(requests_of(env, qa)) >= first_pass + 8, 200_000.0, 200.0):
        env.problems.add(f"QP 72 sent {len(requests_of(env, qa))} requests, no retransmission of eight after a "
                         "timeout")
    release()
    await env.drain(timeout_ns=DRAIN_NS)
    acks = [e for e in responses_to(env, qa) if e.packet.aeth[0] >> 5 == pk.AETH_ACK]
    sent = requests_of(env, qa)
    # a packet already handed to the builder when the ACK came may still leave
    slack = 4_000.0
    for ack in acks:
        taken = env.arrival_ns(ack)
        if taken is None:
            continue
        stale = [e.packet.psn for e in sent if e.left_ns > taken + slack
                 and pk.psn_diff(e.packet.psn, ack.packet.psn) <= 0]
        if stale:
            env.problems.add(f"QP 72: psns {stale[:4]} sent after the ACK at {ack.packet.psn} had arrived")
            break
    if len(sent) - messages * packets >= first_pass:
        env.problems.add(f"QP 72 sent all {first_pass} packets of the first pass again; the held ACKs retired "
                         "nothing")


async def defect_repeated_nak(env, build):
    """A sequence NAK duplicated by the link, then ACKs for PSNs sent before a rewind."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    await _nak_duplicated(env)
    await expect_counters(env, "A", CntRewinds=1, CntTimeouts=0)
    await expect_counters(env, "B", CntSeqNaks=1)
    await _ack_after_rewind(env)
    # the recovery counters of the second part depend on where the send point stood
    env.extra_counters = ()
    await expect_counters(env, "A", CntRewinds=2, CntTimeouts=1)
    await env.finish()


# ----------------------------------------------------- SEND with Invalidate, links full
async def defect_send_inv_links_full(env, build, qps=4, rounds=4, length=64 << 10):
    """Both engines stream large WRITEs at each other on four QPs each, and behind each WRITE a
    QP sends a SEND with Invalidate naming a region of the receiver, so every engine receives them
    while its own transmit path is full. Everything completes within the bound, each receive CQE
    has status 0, inv_valid set and its R_Key, and each named key ends invalid. The responder may
    answer a SEND with Invalidate with an RNR NAK while it has no room, which the shadow cannot
    foresee, so the counters are not compared with the model's."""
    await env.setup()
    mtu = 4096
    bound_ns = 400_000.0
    pairs = []
    for i in range(qps):
        pair = await env.connect(SVC_RC, 80 + 2 * i, 81 + 2 * i, mtu=MTU_CODES[mtu], cqn_a=42, cqn_b=42,
                                 sq_log=5, rq_log=5, timeout=10, min_rnr_timer=1, rnr_retry=7)
        pairs.append(pair)
    named = {"A": [], "B": []}
    for _ in range(rounds):
        for pair in pairs:
            for src, qp in zip("AB", pair):
                _, receiver = env.pair_of(src)
                region = receiver.reg_mr(4096)
                named[receiver.name].append(region)
                env.post_message(src, qp, WRITE, length)
                env.post_message(src, qp, SEND_INV, 256, imm=region.key)
    start = env.sim.now()
    for qx, qy in pairs:
        await env.ring("A", qx)
        await env.ring("B", qy)
    await env.drain(timeout_ns=bound_ns)
    env.result = dict(send_inv_links_full_us=(env.sim.now() - start) / 1000)
    for side, regions in named.items():
        driver = env.sides[side].driver
        for region in regions:
            _key_invalidated(env, driver, region, f"{side} key {region.key:#x}")
    for qx, qy in pairs:
        for side, qp in (("A", qx), ("B", qy)):
            got = [(c["status"], c["inv_valid"]) for c in cqes_of(qp.rcq, qp.qpn, True)]
            if got != [(ST_OK, 1)] * rounds:
                env.problems.add(f"{side} QP {qp.qpn} receive CQEs (status, inv_valid) {got}, expected "
                                 f"{rounds} of (0, 1)")
    await env.finish(counters=False)


# ------------------------------------------------------------ host errors
async def defect_host_errors_burst(env, build):
    """Six QPs meet a failed host access within a few cycles of each other. At A, payload reads of
    an RC SEND, an RC WRITE and the middle packet of a three-packet UC SEND fail: the RC WQEs
    complete with status 2 and QP_FATAL cause 7, and the UC SEND with status 2 and its QP in SQE.
    At B, the first receive CQE write of a CQ fails (CQ_ERROR cause 10), and the placement writes
    of a SEND and of a WRITE without immediate fail: the SEND's receive CQE has status 4, and both
    QPs go to ERR with QP_FATAL cause 10. HOST_ERRORS counts three at each engine, one per failed
    request, because each request is a single burst inside one 4 KB page."""
    await env.setup()
    queues, _ = await _events_setup(env, "AB")
    mtu = 1024
    cq_ok = 44
    pairs = {}
    for qpn, svc in ((100, SVC_RC), (102, SVC_RC), (104, SVC_UC), (106, SVC_RC), (108, SVC_RC), (110, SVC_RC)):
        pairs[qpn] = await env.connect(svc, qpn, qpn + 1, mtu=MTU_CODES[mtu], cqn_a=qpn // 2, cqn_b=cq_ok,
                                       rcqn_b=qpn // 2)
    reads, writes = [], []

    # failed payload reads
    for qpn, op, length, bad in ((100, SEND, 512, (0, 512)), (102, WRITE, 512, (0, 512)),
                                 (104, SEND, 3 * mtu, (mtu, mtu))):
        qa = pairs[qpn][0]
        source, offset = aligned_source(env.a, length)
        reads += phys(source, offset + bad[0], bad[1])
        rec = env.post_message("A", qa, op, length, src_mr=source, src_offset=offset)
        expect_error(env, rec, ST_LOC_QP_OP, qpn=qpn)
        env.wire["AB"].spoiled_qps.add(qpn + 1)
        env.wire["AB"].loose_qps.add(qpn + 1)

    # a receive CQE write
    cq = pairs[106][1].rcq
    writes.append((cq.base, cq.base + 32))
    lost_cqe, kept = (env.post_message("A", pairs[106][0], SEND, 300 + k) for k in range(2))
    env.intent.lost.add(("A", 106, lost_cqe.idx))

    # placement writes of a SEND and of a WRITE
    qa, qb = pairs[108]
    buffer, offset = aligned_source(env.b, 512)
    env.b.post_recv(qb, buffer, offset, 512)
    writes += phys(buffer, offset, 512)
    placed = env.post_message("A", qa, SEND, 512, post_recv=False)
    placed.expect_recv_status = ST_LOC_PROT
    target, offset = aligned_source(env.b, 512)
    writes += phys(target, offset, 512)
    lost_write = env.post_message("A", pairs[110][0], WRITE, 512, dst_mr=target, dst_offset=offset)
    lost_write.may_be_lost = True
    env.memory_exempt.setdefault("B", []).extend([(lo, hi - lo) for lo, hi in writes[1:]])
    # the requester's outcome depends on whether the responder acknowledged before it failed
    env.wire["BA"].loose_acks.update({108, 110})

    fail_host(env, "A", reads=reads)
    fail_host(env, "B", writes=writes)
    for qpn in (100, 102, 104, 106, 108, 110):
        await env.ring("A", pairs[qpn][0])
    await env.sim.sleep(30_000.0)
    _events_match(env, queues["A"], [(EV_QP_FATAL, 100, CAUSE_LOCAL_OP), (EV_QP_FATAL, 102, CAUSE_LOCAL_OP)],
                  "failed payload reads", ordered=False)
    _events_match(env, queues["B"], [(EV_CQ_ERROR, cq.cqn, CAUSE_HOST_BUS), (EV_QP_FATAL, 109, CAUSE_HOST_BUS),
                                     (EV_QP_FATAL, 111, CAUSE_HOST_BUS)], "failed writes", ordered=False)
    # software steps over the CQE slot that was never written
    cq.ci = 1
    await env.b.dev.reg_write(P.RegCqDoorbell, cq.cqn | cq.ci << 16)
    forget_requester(env, "A", (108, 110))
    await env.drain(timeout_ns=DRAIN_NS)

    got = statuses(pairs[104][0].cq, 104)
    if got != [(0, ST_LOC_QP_OP)]:
        env.problems.add(f"UC SEND whose middle packet's read failed: CQEs {got}, expected status 2")
    got = statuses(qb.rcq, qb.qpn, recv=True)
    if got != [(0, ST_LOC_PROT)]:
        env.problems.add(f"SEND whose placement failed: receive CQEs {got}, expected status 4")
    if env.b.qps[106 + 1].recv_posted[lost_cqe.idx].mr.read(0, lost_cqe.length) != lost_cqe.data:
        env.problems.add("the SEND whose receive CQE write failed was not placed")
    env.b.qps[106 + 1].recv_posted[lost_cqe.idx].completed += 1
    await expect_counters(env, "A", CntHostErrors=3)
    await expect_counters(env, "B", CntHostErrors=3)
    await env.finish()


async def defect_placement_write_error(env, build):
    """At B, the placement write of the middle packet of a three-packet SEND fails, and so does
    the only placement write of a WRITE with immediate on another QP. Each message's receive CQE
    has status 4, each QP goes to ERR with QP_FATAL cause 10, and the receive WQE posted behind
    the SEND is flushed. Nothing of the failed write is kept by the host, and bytes placed after
    the QP entered ERR are not judged."""
    await env.setup()
    queues, _ = await _events_setup(env, "B")
    mtu = 1024
    qa, qb = await env.connect(SVC_RC, 120, 121, mtu=MTU_CODES[mtu], cqn_a=60, cqn_b=61)
    qc, qd = await env.connect(SVC_RC, 122, 123, mtu=MTU_CODES[mtu], cqn_a=62, cqn_b=63)
    buffer, offset = aligned_source(env.b, 3 * mtu)
    env.b.post_recv(qb, buffer, offset, 3 * mtu)
    spare = env.b.reg_mr(256)
    env.b.post_recv(qb, spare, 0, 256)
    failed = phys(buffer, offset + mtu, mtu)
    env.post_message("A", qa, SEND, 3 * mtu, post_recv=False)
    target, toffset = aligned_source(env.b, 700)
    failed += phys(target, toffset, 700)
    env.post_message("A", qc, WRITE_IMM, 700, dst_mr=target, dst_offset=toffset)
    env.memory_exempt.setdefault("B", []).extend(buffer.pieces(0, buffer.length) + target.pieces(0, target.length))
    env.wire["BA"].loose_acks.update({120, 122})
    fail_host(env, "B", writes=failed)
    await env.b.ring_rq(qb)
    await env.ring("A", qa, rq=False)
    await env.ring("A", qc)
    await env.sim.sleep(30_000.0)
    await env.b.poll_cq(qb.rcq, 4, timeout_ns=20_000.0)
    await env.b.poll_cq(qd.rcq, 4, timeout_ns=0.0)

    got = statuses(qb.rcq, 121, recv=True)
    if got != [(0, ST_LOC_PROT), (1, ST_FLUSH)]:
        env.problems.add(f"SEND with a failed placement: receive CQEs {got}, expected status 4, then a flush")
    got = statuses(qd.rcq, 123, recv=True)
    if [status for _, status in got] != [ST_LOC_PROT]:
        env.problems.add(f"WRITE with immediate with a failed placement: receive CQEs {got}, expected status 4")
    if env.mode == "rtl":
        host = env.sides["B"].host
        if any(host.read(lo, hi - lo) != bytes(hi - lo) for lo, hi in failed):
            env.problems.add("the host kept bytes of a failed placement write")
    _events_match(env, queues["B"], [(EV_QP_FATAL, 121, CAUSE_HOST_BUS), (EV_QP_FATAL, 123, CAUSE_HOST_BUS)],
                  "failed placement writes", ordered=False)
    await expect_counters(env, "B", CntHostErrors=2)
    forget(env, "A", (120, 122), (60, 62))
    forget(env, "B", (121, 123), (61, 63))
    # the SEND's last packet finds its QP in ERR if the engine moved it there at the failed write
    env.counter_groups.append(("CntRxPackets", "CntDropQpState"))
    await env.finish()


async def defect_owed_placement_write_error(env, build):
    """The failed middle placement write of a three-packet SEND at B, as in
    defect_placement_write_error, while B's flush note register holds the note of one of four
    QPs that software has just moved to ERR with 1,500 posted receives each. The SEND's QP
    therefore owes its flush. The receive WQE that the SEND had claimed still completes with
    status 4 and the one behind it with status 5, and the three long flushes match the model. A
    QUERY_QP of the SEND's QP as soon as it is in ERR must show the owed flush, or the test did
    not reach its case."""
    await env.setup()
    queues, _ = await _events_setup(env, "B")
    mtu = 1024
    fill = 1500
    qa, qb = await env.connect(SVC_RC, 124, 125, mtu=MTU_CODES[mtu], cqn_a=68, cqn_b=69)
    fillers = []
    for k in range(4):
        _, fb = await env.connect(SVC_RC, 140 + 2 * k, 141 + 2 * k, mtu=MTU_CODES[mtu],
                                  cqn_a=70 + 2 * k, cqn_b=71 + 2 * k, rq_log=12, cq_log=12)
        spare = env.b.reg_mr(64)
        for _ in range(fill):
            env.b.post_recv(fb, spare, 0, 64)
        await env.b.ring_rq(fb)
        fillers.append(fb)
    buffer, offset = aligned_source(env.b, 3 * mtu)
    env.b.post_recv(qb, buffer, offset, 3 * mtu)
    spare = env.b.reg_mr(256)
    env.b.post_recv(qb, spare, 0, 256)
    failed = phys(buffer, offset + mtu, mtu)
    env.post_message("A", qa, SEND, 3 * mtu, post_recv=False)
    env.memory_exempt.setdefault("B", []).extend(buffer.pieces(0, buffer.length))
    env.wire["BA"].loose_acks.add(124)
    fail_host(env, "B", writes=failed)
    await env.b.ring_rq(qb)

    # The completion unit queues two notes, the next waits in the register and the last is owed
    for fb in fillers:
        await env.b.modify_qp(fb, ERR_STATE)
    await env.ring("A", qa, rq=False)
    owed = None
    start = env.sim.now()
    while owed is None and env.sim.now() - start < 30_000.0:
        await env.b.command(P.CmdQueryQp, 125)
        result = await env.b.dev.reg_read(P.RegCmdResult)
        if result & 7 == ERR_STATE:
            owed = bool(result & 8)
    if owed is None:
        env.problems.add("the SEND's QP did not reach ERR within 30 us")
    elif not owed:
        env.problems.add("the SEND's QP did not owe its flush, so the note register was free")
    # The owed flush is handed over after the long flushes ahead of it
    await env.b.poll_cq(qb.rcq, 2, timeout_ns=400_000.0)

    got = statuses(qb.rcq, 125, recv=True)
    if got != [(0, ST_LOC_PROT), (1, ST_FLUSH)]:
        env.problems.add(f"SEND with a failed placement and an owed flush: receive CQEs {got}, "
                         "expected status 4, then a flush")
    if env.mode == "rtl":
        host = env.sides["B"].host
        if any(host.read(lo, hi - lo) != bytes(hi - lo) for lo, hi in failed):
            env.problems.add("the host kept bytes of a failed placement write")
    _events_match(env, queues["B"], [(EV_QP_FATAL, 125, CAUSE_HOST_BUS)], "failed placement write")
    await expect_counters(env, "B", CntHostErrors=1)
    forget(env, "A", (124,), (68,))
    forget(env, "B", (125,), (69,))
    env.counter_groups.append(("CntRxPackets", "CntDropQpState"))
    await env.finish()


async def defect_page_table_read_error(env, build):
    """Every read of the page table of a SEND's source region fails. As the host error table of
    the interface gives for a local buffer, the SEND completes with status 4 (local protection
    error) within 200 us and its QP goes to ERR with QP_FATAL cause 8, while a second QP keeps
    sending its messages. The model has no page-table reads, so the failing QP is left out of the
    common checks and judged here."""
    from env.events import event_keys
    from model.endpoint import S_KEY

    await env.setup()
    queues, _ = await _events_setup(env, "A")
    mtu = 1024
    qa, _ = await env.connect(SVC_RC, 130, 131, mtu=MTU_CODES[mtu], cqn_a=64, cqn_b=65)
    healthy, _ = await env.connect(SVC_RC, 132, 133, mtu=MTU_CODES[mtu], cqn_a=66, cqn_b=67)
    source = env.a.reg_mr(2 * mtu)
    entry = S_KEY.unpack(S_KEY.from_bytes(env.a.mem.read(env.a.key_base + 64 * (source.key >> 8), 64)))
    table = entry["pt_addr"] & ~63
    fail_host(env, "A", reads=[(table, table + 128)])
    env.wire["AB"].loose_qps.add(131)
    env.wire["AB"].spoiled_qps.add(131)
    rec = env.post_message("A", qa, SEND, 2 * mtu, src_mr=source)
    await env.ring("A", qa)
    for k in range(8):
        env.post_message("A", healthy, (SEND, WRITE)[k % 2], 1500 + 100 * k)
    await env.ring("A", healthy)
    start = env.sim.now()

    got, events = [], []
    while env.sim.now() - start < 200_000.0 and not (got and events):
        await env.a.poll_cq(qa.cq, 1, timeout_ns=0.0)
        got = cqes_of(qa.cq, 130, False)
        events += [e for e in event_keys(queues["A"].poll()) if e[1] == 130]
        await env.sim.sleep(1_000.0)
    if not got:
        env.problems.add("a SEND whose page-table reads fail had no CQE after 200 us")
    elif got[0]["status"] != ST_LOC_PROT or got[0]["wqe_idx"] != rec.idx:
        env.problems.add(f"a SEND whose page-table reads fail completed with status {got[0]['status']} "
                         f"for WQE {got[0]['wqe_idx']}, expected status {ST_LOC_PROT} for WQE {rec.idx}")
    if not any(e[0] == EV_QP_FATAL and e[2] == 8 for e in events):
        env.problems.add(f"a SEND whose page-table reads fail raised {events}, expected QP_FATAL cause 8")
    forget(env, "A", (130,), (64,))
    forget(env, "B", (131,), (65,))
    await env.drain(timeout_ns=DRAIN_NS)
    env.counter_groups.append(("CntRxPackets", "CntDropIcrc"))
    await env.finish()


async def defect_page_table_offset(env, build):
    """Regions whose page tables start inside a 64 B line, at 0x08 to 0x38 past its start, for
    4 KB and 2 MB pages. WRITEs from such regions read their local buffers in later pages, and
    WRITEs and SENDs of the peer are placed through such regions. The payloads and the placed
    bytes must match the model, which reads entry p at the table's address plus 8 p."""
    await env.setup()
    mtu = 1024
    qa, qb = await env.connect(SVC_RC, 140, 141, mtu=MTU_CODES[mtu])
    page = 4096
    for pt_offset in (0x08, 0x20, 0x38):
        source = env.a.reg_mr(6 * page, pt_offset=pt_offset)
        target = env.b.reg_mr(6 * page, pt_offset=0x40 - pt_offset)
        start = page - source.va % page
        # Inside page 3, and across pages 4 and 5
        env.post_message("A", qa, WRITE, 2000, src_mr=source, src_offset=start + 2 * page + 100,
                         dst_mr=target, dst_offset=start + 3 * page + 64)
        env.post_message("A", qa, WRITE, 1500, src_mr=source, src_offset=start + 4 * page - 700,
                         dst_mr=target, dst_offset=start + 2 * page + 8)
        receive = env.a.reg_mr(6 * page, pt_offset=pt_offset)
        env.post_message("B", qb, SEND, 3000, dst_mr=receive, dst_offset=page - receive.va % page + 3 * page - 1000)
    large = env.a.reg_mr(3 << 21, page_2m=True, pt_offset=0x10)
    remote = env.b.reg_mr(3 << 21, page_2m=True, pt_offset=0x30)
    edge = (1 << 21) - large.va % (1 << 21)
    env.post_message("A", qa, WRITE, 1800, src_mr=large, src_offset=edge + (1 << 21) - 900,
                     dst_mr=remote, dst_offset=edge + (1 << 21) + 300)
    await env.ring("A", qa)
    await env.ring("B", qb)
    await env.drain()
    await env.finish()


async def defect_dereg_write_error(env, build):
    """DEREG_MR of a region whose key entry write the host fails once ends with status 0x11 and
    changes nothing: a SEND and a WRITE from the region then complete with success, and a second
    DEREG_MR succeeds and leaves the entry invalid with the next generation."""
    from env.scen_qp import fail_host
    from env.scenarios import _key_invalidated

    await env.setup()
    qa, _ = await env.connect(SVC_RC, 150, 151, mtu=MTU_CODES[1024])
    region = env.a.reg_mr(3 * 4096)
    env.post_message("A", qa, SEND, 500, src_mr=region)
    await env.ring("A", qa)
    await env.drain()
    entry = env.a.key_base + 64 * (region.key >> 8)
    fail_host(env, "A", writes=[(entry, entry + 64)])
    await env.a.command(P.CmdDeregMr, region.key, expect=P.CmdStBadObject)
    env.sides["A"].model.write_errors.remove((entry, entry + 64))
    env.sides["A"].host.write_errors.remove((entry, entry + 64))
    env.post_message("A", qa, SEND, 700, src_mr=region, src_offset=4000)
    env.post_message("A", qa, WRITE, 900, src_mr=region, src_offset=100)
    await env.ring("A", qa)
    await env.drain()
    await env.a.dereg_mr(region)
    _key_invalidated(env, env.a, region, "the second DEREG_MR")
    await env.finish()


# ------------------------------------------------------------- parked QPs
async def defect_park_two_acks(env, build, dead=9):
    """A QP's two WRITEs reach the peer, whose ACKs are lost, while QPs with a dead peer keep every
    active entry busy, so the QP parks on its transport timer. Two ACKs then arrive back to back,
    the first for the first WRITE and the second for both, so the second comes before the QP is
    admitted again. Both WRITEs complete within 100 us of the first ACK, not after the 4.2 ms
    timeout."""
    from env.scen_park import LONG_TIMEOUT, _dead_qps, _flush_dead, _post_dead
    from env.scenarios import rc_ack

    env.extra_counters = ()
    await env.setup()
    qa, _ = await env.connect(SVC_RC, 41, 51, mtu=MTU_CODES[1024], sq_log=4, timeout=LONG_TIMEOUT, retry=7,
                              cqn_a=1, cqn_b=1)
    stuck = await _dead_qps(env, dead, 10, 20, qa.ahn)
    held = [lambda i, p: p.dest_qp == qa.qpn and p.op == pk.ACKNOWLEDGE, "drop", 1 << 30]
    env.dirs["BA"].rules.append(held)
    recs = [env.post_message("A", qa, WRITE, 1500) for _ in range(2)]
    await env.ring("A", qa)
    if not await wait_until(env, lambda: len(requests_of(env, qa)) >= 4, 50_000.0):
        env.problems.add("the two WRITEs did not reach the peer")
    await env.sim.sleep(3_000.0)
    _post_dead(env, stuck)
    for q in stuck:
        await env.a.ring_sq(q)
    active = build.get("CTX_ENTRIES", 256) // 4
    if not await wait_until(env, lambda: all(requests_of(env, q) for q in stuck), 200_000.0):
        env.problems.add("QPs with a dead peer were never admitted, so no entry holder parked")
    timeouts = await env.a.counter("CntTimeouts")
    if not dead + 1 - active <= timeouts <= dead + 1:
        env.problems.add(f"{timeouts} parks, expected {dead + 1 - active} to {dead + 1}")

    held[2] = 0
    answered_at = env.sim.now()
    env.inject("BA", rc_ack(env, qa, pk.psn_add(qa.start_psn, 1), pk.CREDIT_INVALID, msn=1))
    env.inject("BA", rc_ack(env, qa, pk.psn_add(qa.start_psn, 3), pk.CREDIT_INVALID, msn=2))
    done = await env.a.poll_cq(env.a.cqs[1], 2, timeout_ns=200_000.0)
    took = env.sim.now() - answered_at
    env.result = dict(two_acks_to_cqes_us=took / 1000)
    if [(c["wqe_idx"], c["status"]) for c in done] != [(r.idx, ST_OK) for r in recs]:
        env.problems.add(f"CQEs after the two ACKs {[(c['wqe_idx'], c['status']) for c in done]}, expected both "
                         "WRITEs with status 0")
    elif took > 100_000.0:
        env.problems.add(f"the WRITEs completed {took / 1000:.0f} us after the first ACK, limit 100 us")
    await _flush_dead(env, stuck)
    await env.drain(timeout_ns=300_000.0)
    again = [e for e in requests_of(env, qa) if e.left_ns > answered_at]
    if any(pk.psn_diff(e.packet.psn, qa.start_psn) not in range(4) for e in again):
        env.problems.add(f"resent PSNs {[hex(e.packet.psn) for e in again]} outside the two WRITEs")
    # the shadow has no parks, and its QP retires the WRITEs on the ACKs themselves
    await env.finish(check_model=False)


SCENARIOS_DEFECTS = {
    "defect_local_err_behind_acks": (defect_local_err_behind_acks, dict(backpressure=0.0)),
    "defect_read_resp_length": (defect_read_resp_length, {}),
    "defect_sixteen_reads": (defect_sixteen_reads, dict(backpressure=0.0)),
    "defect_timeout_codes": (defect_timeout_codes, dict(backpressure=0.0, jitter_ns=0.0)),
    "defect_repeated_nak": (defect_repeated_nak, dict(backpressure=0.0)),
    "defect_send_inv_links_full": (defect_send_inv_links_full, {}),
    "defect_host_errors_burst": (defect_host_errors_burst, {}),
    "defect_placement_write_error": (defect_placement_write_error, {}),
    "defect_owed_placement_write_error": (defect_owed_placement_write_error, {}),
    "defect_page_table_read_error": (defect_page_table_read_error, {}),
    "defect_page_table_offset": (defect_page_table_offset, {}),
    "defect_dereg_write_error": (defect_dereg_write_error, {}),
    "defect_park_two_acks": (defect_park_two_acks, {}),
}
