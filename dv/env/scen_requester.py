"""Top-level tests of the requester and the scheduler: rewinds, RNR waits, doorbells and residency."""

import dataclasses
import random

from env.scenarios import (RECOVERY_COUNTERS, SEND, WRITE, WRITE_IMM, MTU_CODES, _psn_plan, expect_counters,
                           is_rnr_nak, is_seq_nak, rc_ack, requests_of, responses_to, wait_until)
from env.scen_defects import expect_error, hold_tx
from env.scen_load import check_fetch_adds
from env.scen_read import ST_REM_ACCESS, atomic_region, finish as finish_reads, post_atomic, post_read, set_word
from env.scen_responder import ABSENT_KEY
from model import packet as pk
from model.endpoint import ERR, S_CQE, SVC_RC, SVC_UC
from model.pkgdefs import PKG_DEFS as P
from model.read_atomic import W_FETCH_ADD

CYCLE_NS = 3.0
SHORT_TICK = 16
ST_FLUSH = 5


# ------------------------------------------------------------------ helpers
def drop_nth(env, direction, dest_qp, psn, nth):
    """Drop the nth request packet at psn to dest_qp. The rule goes first in the list so that it
    sees every such packet."""
    seen = [0]

    def match(_index, p):
        if p.dest_qp != dest_qp or p.psn != psn or p.op in pk.RESPONSE_OPS:
            return False
        seen[0] += 1
        return seen[0] == nth

    env.dirs[direction].rules.insert(0, [match, "drop", 1])


def watch_cq(env, side, cq):
    host = getattr(env.sides[side], "host", None)
    if host is not None:
        host.watched.append((cq.base, cq.base + (32 << cq.log_size)))


def cqe_times(env, side, qpn):
    """When each send CQE of qpn was written, by WQE index, from the watched CQ writes."""
    times = {}
    host = getattr(env.sides[side], "host", None)
    for at, _, length, data in host.watch_log if host is not None else ():
        for offset in range(0, length - 31, 32):
            cqe = S_CQE.unpack(S_CQE.from_bytes(data[offset:offset + 32]))
            if cqe["qpn"] == qpn and not cqe["is_recv"]:
                times.setdefault(cqe["wqe_idx"], at)
    return times


def check_nothing_after_cqe(env, qa, recs, plan, side="A"):
    """No packet of a WQE leaves after its CQE was written."""
    written = cqe_times(env, side, qa.qpn)
    for rec, psns in zip(recs, plan):
        at = written.get(rec.idx)
        if at is None:
            continue
        late = [e.packet.psn for e in requests_of(env, qa) if e.packet.psn in psns and e.left_ns > at]
        if late:
            env.problems.add(f"QP {qa.qpn} WQE {rec.idx}: PSNs {[hex(n) for n in late]} left after its CQE "
                             f"at {at:.0f} ns")


def message_starts(env, qa):
    return [e.packet for e in requests_of(env, qa)
            if e.packet.op in pk.FIRST_OPS | pk.ONLY_OPS]


def check_sent_once(env, qa, recs):
    """Every WQE of an unreliable QP leaves once, in ring order: the first packets of the messages
    carry the posted payloads in posting order."""
    mtu = 128 << qa.mtu
    got = [p.payload for p in message_starts(env, qa)]
    want = [rec.data[:mtu] for rec in recs]
    if got != want:
        again = len(got) - len(set(got))
        env.problems.add(f"QP {qa.qpn}: {len(got)} messages started for {len(want)} WQEs, {again} started twice")


def reached_before(env, response, request):
    """The response entered the requester before the request left it (or the request never left)."""
    arrival = env.arrival_ns(response)
    return arrival is not None and (request is None or arrival < request.left_ns)


async def connect_many(env, count, first_a, first_b, **kw):
    """Connected RC pairs on one address handle and CQ 0. After the first pair the QPs of the two
    sides are created at once, which halves the set-up time of a test with many QPs."""
    first, _ = await env.connect(SVC_RC, first_a, first_b, **kw)
    psns = [(env.rng.randrange(1 << 24), env.rng.randrange(1 << 24)) for _ in range(count - 1)]

    async def side(driver, own, peer, flip):
        cq = driver.cqs[0]
        made = []
        for i, pair in enumerate(psns, 1):
            psn, epsn = reversed(pair) if flip else pair
            qp = await driver.create_qp(own + i, SVC_RC, cq, cq, ahn=first.ahn, remote_qpn=peer + i, psn=psn,
                                        epsn=epsn, qkey=first.qkey, **kw)
            qp.peer, qp.start_psn, qp.ahn, qp.qkey = peer + i, psn, first.ahn, first.qkey
            made.append(qp)
        return made

    tasks = [env.sim.start(side(env.a, first_a, first_b, False)), env.sim.start(side(env.b, first_b, first_a, True))]
    made = [await env.sim.join(task) for task in tasks]
    return [first] + made[0]


async def set_tick(env, cycles):
    for driver in (env.a, env.b):
        await driver.dev.reg_write(P.RegTimerTick, cycles)


# ---------------------------------------------------------- rewind into a message
async def nak_inside_message_being_cut(env, build):
    """A 2-packet WRITE loses its first packet and recovers. Then a 60-packet WRITE loses its
    seventh packet, and the NAK arrives while the WRITE is still being cut. The QP must go back
    into the WRITE, send every packet of it, and complete it only once its last packet has been
    acknowledged."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    mtu = 256
    qa, _ = await env.connect(SVC_RC, 30, 31, mtu=MTU_CODES[mtu], timeout=10)
    watch_cq(env, "A", qa.cq)
    lengths = (2 * mtu, 60 * mtu)
    plan = _psn_plan(qa.start_psn, mtu, lengths)
    drop_nth(env, "AB", 31, plan[0][0], 1)
    drop_nth(env, "AB", 31, plan[1][6], 1)

    recs = [env.post_message("A", qa, WRITE, lengths[0])]
    await env.ring("A", qa)
    await env.drain(timeout_ns=100_000.0, settle_ns=500.0)
    recs.append(env.post_message("A", qa, WRITE, lengths[1]))
    await env.ring("A", qa)
    await env.drain(timeout_ns=100_000.0)

    # the loss must come while the WRITE is still being cut
    sent = requests_of(env, qa)
    naks = [e for e in responses_to(env, qa) if is_seq_nak(e.packet) and e.packet.psn == plan[1][6]]
    last_first_pass = next((e for e in sent if e.packet.psn == plan[1][-1]), None)
    if not naks or not reached_before(env, naks[0], last_first_pass):
        env.problems.add("the NAK did not reach the requester before the WRITE's last packet left")
    delivered = {e.packet.psn for e in env.events if e.direction == "AB" and e.action == "pass"
                 and e.packet is not None and e.packet.dest_qp == 31}
    missing = [n for n in plan[1] if n not in delivered]
    if missing:
        env.problems.add(f"{len(missing)} packets of the long WRITE never reached the peer, the first at PSN "
                         f"{missing[0]:#x}")
    check_nothing_after_cqe(env, qa, recs, plan)
    await expect_counters(env, "A", CntRewinds=2, CntTimeouts=0)
    await env.finish()


# ------------------------------------------------------ unreliable QP readmitted
async def uc_resend_after_readmission(env, build, rounds=4, mtu=256):
    """A UC QP cuts the last packet of a WQE and leaves the active table while that packet still
    waits for the link, so the WQE has not completed. A doorbell then brings the QP back. It must
    go on with the next WQE, and every WQE leaves once."""
    await env.setup()
    qa, _ = await env.connect(SVC_UC, 21, 22, mtu=MTU_CODES[mtu])
    recs = []
    for k in range(rounds):
        release = hold_tx(env, "A")
        recs.append(env.post_message("A", qa, (SEND, WRITE_IMM)[k % 2], 3 * mtu - 40 + k))
        await env.ring("A", qa)
        await env.sim.sleep(3_000.0 + 1_000.0 * k)
        recs.append(env.post_message("A", qa, (WRITE_IMM, SEND)[k % 2], 2 * mtu + 17 * k))
        await env.ring("A", qa)
        await env.sim.sleep(3_000.0)
        release()
        await env.drain(timeout_ns=60_000.0, settle_ns=2_000.0)
    check_sent_once(env, qa, recs)
    await env.finish()


# ------------------------------------------------------ doorbell meets an exit
async def doorbell_per_wqe(env, build, qps=16, per_qp=8):
    """Sixteen RC QPs each post eight 64 B SENDs, each with its own doorbell. The doorbell of
    each SEND is rung a little after the ACK of the one before it leaves the peer, at delays swept
    over the time the QP's entry takes to leave the active table. Every WQE must be sent and
    completed, and no doorbell is dropped."""
    await env.setup()
    pairs = []
    ahn = None
    for i in range(qps):
        qa, _ = await env.connect(SVC_RC, 2 + i, 40 + i, mtu=MTU_CODES[1024], sq_log=5, rq_log=5, ahn=ahn,
                                  timeout=10)
        ahn = qa.ahn
        pairs.append(qa)
    first = {}
    for qa in pairs:
        first[qa.qpn] = qa.sq_pi
        for k in range(per_qp):
            env.post_message("A", qa, SEND, 64, inline=bool((k + qa.qpn) % 2))
        await env.b.ring_rq(env.b.qps[qa.peer])

    def acks(qa):
        return sum(1 for e in responses_to(env, qa) if e.packet.aeth[0] >> 5 == pk.AETH_ACK)

    async def ring_after_acks(i, qa):
        for k in range(1, per_qp + 1):
            if k > 1 and not await wait_until(env, lambda: acks(qa) >= k - 1, 10_000.0, 10.0):
                return
            await env.sim.sleep(30.0 * ((7 * k + 3 * i) % 30))
            await env.a.dev.reg_write(P.RegSqDoorbell, qa.qpn | (((first[qa.qpn] + k) & 0xFFFF) << 16))

    tasks = [env.sim.start(ring_after_acks(i, qa)) for i, qa in enumerate(pairs)]
    for task in tasks:
        await env.sim.join(task)
    await env.drain(timeout_ns=20_000.0)
    unsent = [qa.qpn for qa in pairs if len(message_starts(env, qa)) < per_qp]
    if unsent:
        env.problems.add(f"QPs {unsent} did not send every WQE")
    await expect_counters(env, "A", CntDoorbellDrops=0)
    await env.finish()


# ------------------------------------------------- NAK after the retransmission
async def seq_nak_after_full_retransmission(env, build):
    """A rewind resends every packet up to the highest PSN sent before it, and in that
    retransmission a packet is lost again. The sequence-error NAK at una_psn that follows must be
    taken, because the retransmission has resent the highest PSN, so recovery needs no timeout."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    await set_tick(env, SHORT_TICK)
    mtu = 256
    qa, _ = await env.connect(SVC_RC, 32, 33, mtu=MTU_CODES[mtu], timeout=10)
    lengths = (10 * mtu, 3 * mtu - 20, 3 * mtu)
    plan = _psn_plan(qa.start_psn, mtu, lengths)
    psns = [n for message in plan for n in message]
    drop_nth(env, "AB", 33, psns[4], 1)
    drop_nth(env, "AB", 33, psns[13], 2)

    # hold the first NAK until all sixteen packets have left
    release = hold_tx(env, "B")
    for op, length in zip((WRITE, SEND, SEND), lengths):
        env.post_message("A", qa, op, length)
    await env.ring("A", qa)
    if not await wait_until(env, lambda: len(requests_of(env, qa)) >= 16, 50_000.0, 100.0):
        env.problems.add("the first pass did not send all sixteen packets")
    await env.sim.sleep(200.0)
    release()
    await env.drain(timeout_ns=200_000.0)

    naks = [e for e in responses_to(env, qa) if is_seq_nak(e.packet) and e.packet.psn == psns[13]]
    resent_top = [e for e in requests_of(env, qa) if e.packet.psn == psns[15]][1:2]
    if not naks or not resent_top or reached_before(env, naks[0], resent_top[0]):
        env.problems.add("the second NAK did not come after the retransmission had resent the highest PSN")
    else:
        arrival = env.arrival_ns(naks[0])
        again = [e for e in requests_of(env, qa) if e.packet.psn == psns[13] and e.left_ns > arrival]
        limit = 2_000 * CYCLE_NS
        if not again or again[0].left_ns - arrival > limit:
            took = f"{(again[0].left_ns - arrival) / CYCLE_NS:.0f} cycles" if again else "never"
            env.problems.add(f"the retransmission to {psns[13]:#x} left {took} after the NAK, limit 2,000 cycles")
    await expect_counters(env, "A", CntRewinds=2, CntTimeouts=0, CntAckDrops=0)
    await env.finish()


# ----------------------------------------------------------- RNR wait in a rewind
async def rnr_wait_keeps_retransmission_end(env, build, writes=8, length=1024, code=9):
    """A timeout rewinds to PSN 0 with PSNs up to 31 sent, and the resend of PSN 0 is answered
    with an RNR NAK. After the wait the retransmission takes PSNs 0 to 11, loses 12, and the peer's
    sequence-error NAK at 12 arrives before the retransmission has resent 31. The NAK must be
    dropped and counted as a repeat, so it spends no retry, and the loss is recovered by the next
    timeout."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    await set_tick(env, SHORT_TICK)
    mtu = 256
    qa, _ = await env.connect(SVC_RC, 34, 35, mtu=MTU_CODES[mtu], timeout=7, retry=3, rnr_retry=7)
    plan = _psn_plan(qa.start_psn, mtu, [length] * writes)
    psns = [n for message in plan for n in message]
    refused = []

    # The peer has its receive WQEs, so the test stands in for the refusal: the resend of PSN 0
    # is dropped and an RNR NAK is put on the link in its place.
    def refuse(_index, p):
        if p.dest_qp != 35 or p.psn != psns[0] or p.op in pk.RESPONSE_OPS or refused:
            return False
        if not any(e.packet is not None and e.packet.dest_qp == 35 and e.packet.psn == psns[0]
                   for e in env.events if e.direction == "AB"):
            return False
        refused.append(p)
        env.inject("BA", rc_ack(env, qa, psns[0], pk.AETH_RNR << 5 | code))
        return True

    env.dirs["AB"].rules.insert(0, [lambda i, p: p.dest_qp == 35 and p.psn == psns[12] and bool(refused), "drop", 1])
    env.dirs["AB"].rules.insert(0, [refuse, "drop", 1])
    drop_nth(env, "AB", 35, psns[0], 1)
    env.dirs["BA"].rules.append([lambda i, p: p.dest_qp == 34 and is_seq_nak(p), "drop", 1])

    # WRITEs, so that the peer answers without waiting for receive WQEs
    for _ in range(writes):
        env.post_message("A", qa, WRITE, length)
    await env.ring("A", qa)
    await env.drain(timeout_ns=200_000.0)

    if not refused:
        env.problems.add("the timeout never resent PSN 0, so no RNR NAK was put on the link")
    naks = [e for e in responses_to(env, qa) if is_seq_nak(e.packet) and e.packet.psn == psns[12]]
    woken = env.arrival_ns(next(e for e in env.events if e.action == "inject")) if refused else None
    top = next((e for e in requests_of(env, qa) if e.packet.psn == psns[-1] and woken is not None
                and e.left_ns > woken), None)
    if not naks or not reached_before(env, naks[0], top):
        env.problems.add("the NAK at PSN 12 did not arrive before the retransmission resent PSN 31")
    await expect_counters(env, "A", CntRnrWaits=1, CntAckDrops=1, CntRewinds=2, CntTimeouts=2)
    await env.finish()


# ---------------------------------------------------- retired WQE still queued
async def no_resend_after_ack_retires(env, build, length=100):
    """The peer stops answering two SENDs, and the timeout resends both. While the second resend
    has its payload read, the peer's ACK of both arrives. Both WQEs complete, software reuses the
    second buffer, and nothing of either WQE may leave or be read after its CQE."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    await set_tick(env, SHORT_TICK)
    qa, _ = await env.connect(SVC_RC, 36, 37, mtu=MTU_CODES[256], timeout=6, retry=7)
    watch_cq(env, "A", qa.cq)
    env.dirs["BA"].rules.append([lambda i, p: p.dest_qp == 36, "drop", 1 << 30])
    sources = [env.a.reg_mr(length) for _ in range(2)]
    recs = [env.post_message("A", qa, SEND, length, src_mr=mr) for mr in sources]
    lines = [(address & ~63, address + n) for address, n in sources[1].pieces(0, length)]
    reads = []
    acked = []

    ar = env.sides["A"].ram_read.ar
    receive = ar.recv

    async def logged():
        request = await receive()
        address = int(request.araddr)
        end = address + 64 * (int(request.arlen) + 1)
        if any(address < high and low < end for low, high in lines):
            reads.append(env.sim.now())
            if len(reads) == 2 and not acked:
                # The timeout has been taken, but its resend may never leave, so the shadow hears
                # of it here unless the resend of PSN 0 has already shown it
                if sum(e.packet.psn == qa.start_psn for e in requests_of(env, qa)) < 2:
                    env.sides["A"].model.timeout(qa.qpn)
                acked.append(env.sim.now())
                env.inject("BA", rc_ack(env, qa, pk.psn_add(qa.start_psn, 1), pk.CREDIT_INVALID, msn=2))
        return request

    ar.recv = logged
    await env.ring("A", qa)
    done = await env.a.poll_cq(qa.cq, 2, timeout_ns=100_000.0, interval_cycles=1)
    if len(done) == 2:
        sources[1].write(0, bytes(255 - b for b in recs[1].data))
    if not acked:
        env.problems.add("the second SEND's payload was never read again, so the ACK was not sent")
    await env.drain(timeout_ns=20_000.0)
    ar.recv = receive

    plan = _psn_plan(qa.start_psn, 256, [length, length])
    check_nothing_after_cqe(env, qa, recs, plan)
    written = cqe_times(env, "A", qa.qpn).get(recs[1].idx)
    late = [at for at in reads if written is not None and at > written]
    if late:
        env.problems.add(f"the second SEND's buffer was read {late[0] - written:.0f} ns after its CQE")
    await env.finish()


# ------------------------------------------------------- many QPs in RNR waits
async def rnr_waiters_leave_room(env, build, qps=68, per_qp=10, code=20, hold_ns=10_000.0):
    """Sixty-eight RC QPs with unlimited RNR retry post ten 64 B SENDs each to peers with no
    receive WQEs, so each QP's first SEND draws an RNR NAK of 2,500 ticks (40,000 cycles). The
    NAKs reach the requester together, when every active entry is taken and four QPs wait in the
    deferred ring. Those four must send within 5,000 cycles, long before the first wait ends. The
    QPs are then moved to ERR, which flushes every WQE."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    await set_tick(env, SHORT_TICK)
    pairs = await connect_many(env, qps, 400, 500, mtu=MTU_CODES[1024], sq_log=4, rq_log=4, rnr_retry=7,
                               min_rnr_timer=code, timeout=14)
    for qa in pairs:
        for _ in range(per_qp):
            expect_error(env, env.post_message("A", qa, SEND, 64, post_recv=False), ST_FLUSH, qpn=qa.qpn)

    # The RNR NAKs are kept on the link while every QP starts and then delivered together, so
    # that every active entry holds a waiting QP and the last QPs are still in the deferred ring.
    # Holding the peer's link instead would overflow its ACK queue and lose some of them.
    held = []
    holding = [True]
    qpns = {qa.qpn for qa in pairs}

    def keep(_index, p):
        if p.dest_qp in qpns and is_rnr_nak(p) and holding[0]:
            held.append(p)
            return True
        return False

    env.dirs["BA"].rules.insert(0, [keep, "drop", 1 << 30])
    for qa in pairs:
        await env.a.ring_sq(qa)
    await env.sim.sleep(hold_ns)
    holding[0] = False
    rx = getattr(env.sides["A"], "rx", None)
    for p in held:
        while rx is not None and rx.full():
            await env.sim.cycles(1)
        env.inject("BA", p)
    refused = {p.dest_qp for p in held}

    start = env.sim.now()
    bound = 5_000 * CYCLE_NS
    await wait_until(env, lambda: all(requests_of(env, qa) for qa in pairs), bound, 500.0)
    silent = [qa.qpn for qa in pairs if not requests_of(env, qa)]
    unanswered = [qa.qpn for qa in pairs if qa.qpn not in silent and qa.qpn not in refused
                  and not any(is_rnr_nak(e.packet) for e in responses_to(env, qa))]
    if unanswered:
        env.problems.add(f"QPs {unanswered} drew no RNR NAK")
    if silent:
        env.problems.add(f"{len(silent)} QPs sent nothing in {(env.sim.now() - start) / CYCLE_NS:.0f} cycles while "
                         f"others waited out RNR NAKs: {silent}")
    for qa in pairs:
        await env.a.modify_qp(qa, ERR)
    await env.drain(timeout_ns=100_000.0)
    await expect_counters(env, "A", CntTimeouts=0)
    await env.finish()


# ------------------------------------------------- late responses under load
PARK_IDLE_NS = 8 * 1024 * CYCLE_NS


def late_responses(env, qpns, victim, rng, late=0.2, drop=0.03, double=0.04):
    """Hold every response to the QPs qpns on the link for a random time, in order per QP. About
    one in five waits past the eight idle periods before a park. Responses to QPs other than the
    victim are sometimes dropped or delivered twice. The victim's responses come within 8 us, so
    its error NAK reaches it before it could park."""
    last = {}
    stats = dict(held=0, late=0, dropped=0, doubled=0)

    async def deliver(p, at, copies):
        await env.sim.sleep(at - env.sim.now())
        for _ in range(copies):
            env.inject("BA", p)

    def hold(_index, p):
        if p.dest_qp not in qpns or p.op not in pk.RESPONSE_OPS:
            return False
        plain = p.dest_qp != victim
        roll = rng.random()
        if plain and roll < drop:
            stats["dropped"] += 1
            return True
        copies = 2 if plain and roll < drop + double else 1
        if plain and rng.random() < late:
            delay = rng.uniform(1.05, 1.6) * PARK_IDLE_NS
            stats["late"] += 1
        else:
            delay = rng.uniform(200.0, 8_000.0)
        # a later response of the QP never overtakes an earlier one
        at = max(env.sim.now() + delay, last.get(p.dest_qp, 0.0) + 10.0)
        last[p.dest_qp] = at
        stats["held"] += 1
        stats["doubled"] += copies - 1
        env.sim.start(deliver(p, at, copies))
        return True

    env.dirs["BA"].rules.insert(0, [hold, "drop", 1 << 30])
    return stats


async def stall_tx(env, side, rng, running, hold_ns=(3_000.0, 25_000.0), run_ns=(1_000.0, 8_000.0)):
    """Hold an engine's link ready low in random bursts while running[0] is set."""
    while running[0]:
        release = hold_tx(env, side)
        await env.sim.sleep(rng.uniform(*hold_ns))
        release()
        await env.sim.sleep(rng.uniform(*run_ns))


def post_mixed(env, rng, qa, count, mtu, target, adds, rd=True):
    """SENDs, WRITEs of two to five packets, READs and fetch-and-adds in random order."""
    kinds = ("send", "write", "read", "add") if rd else ("send", "write")
    for k in range(count):
        kind = rng.choice(kinds)
        signaled = k == count - 1 or rng.random() < 0.85
        if kind == "send":
            env.post_message("A", qa, SEND, rng.randint(1, 3 * mtu), signaled=signaled)
        elif kind == "write":
            env.post_message("A", qa, WRITE, rng.randint(mtu + 1, 5 * mtu), signaled=signaled)
        elif kind == "read":
            post_read(env, "A", qa, rng.randint(1, 3 * mtu))
        else:
            add = rng.randint(1, 1000)
            adds.append((post_atomic(env, "A", qa, W_FETCH_ADD, target, 0, swap_add=add), add))


async def late_responses_under_load(env, build, qps=14, per_qp=8):
    """Fifteen RC QPs of A, more than the active entries, send SENDs, WRITEs, READs and
    fetch-and-adds while A's link ready is held low in bursts of 3 to 25 us. Every response from
    B is held for up to 8 us, about one in five past the eight idle periods of a park, and a few
    are dropped or delivered twice. One QP sends three SENDs and a WRITE, then a WRITE with an
    absent R_Key and two more WRITEs. B answers the bad WRITE with NAK 0x62 and drops the rest in
    ERR, so that WRITE completes with status 10 and the two behind it are flushed. Every other
    signaled WQE completes once with status 0, no request leaves after its WQE's CQE, READ and
    atomic results match, and each QP's PSNs on the link follow the rewinds that NAKs, timeouts
    and parks explain."""
    await env.setup()
    active = build.get("CTX_ENTRIES", 256) // 4
    if env.mode == "rtl" and qps + 1 <= active:
        env.problems.add(f"{qps + 1} QPs do not exceed {active} active entries")
    rng = random.Random(f"late-{env.cfg.seed}")
    mtu = 1024
    pairs = await connect_many(env, qps, 16, 48, mtu=MTU_CODES[mtu], timeout=5, retry=7, max_rd_atomic=1)
    # Short timer and two retries, so that a NAK lost to a park ends in retries exceeded within
    # about 200 us instead of holding the run
    victim, _ = await env.connect(SVC_RC, 16 + qps, 48 + qps, mtu=MTU_CODES[mtu], ahn=pairs[0].ahn, timeout=4,
                                  retry=2, max_rd_atomic=1)

    # A request can wait in the builder for a whole hold, after its timer restarted
    hold_ns, run_ns = (3_000.0, 25_000.0), (1_000.0, 8_000.0)
    env.wire["AB"].start_slack_ns = hold_ns[1] + 10_000.0
    stats = late_responses(env, {qa.qpn for qa in pairs} | {victim.qpn}, victim.qpn, rng)
    running = [True]
    stall = env.sim.start(stall_tx(env, "A", random.Random(rng.random()), running, hold_ns, run_ns))

    targets = []
    for qa in pairs:
        target = atomic_region(env.b, 8)
        set_word(target, 0, 0)
        targets.append((qa, target, []))

    # the victim's bad WRITE at offset 8, behind four messages of two packets
    for _ in range(3):
        env.post_message("A", victim, SEND, 2 * mtu - 100)
    env.post_message("A", victim, WRITE, 2 * mtu - 300)
    bad = env.post_message("A", victim, WRITE, 200, dst_mr=dataclasses.replace(env.b.reg_mr(200), key=ABSENT_KEY))
    bad.expect_status, bad.may_be_lost = ST_REM_ACCESS, True
    for _ in range(2):
        rec = env.post_message("A", victim, WRITE, 1500)
        rec.expect_status, rec.may_be_lost = ST_FLUSH, True

    # two rounds, the second while the first still waits for its responses
    half = per_qp // 2
    for count in (half, per_qp - half):
        for i, (qa, target, adds) in enumerate(targets):
            post_mixed(env, rng, qa, count, mtu, target, adds, rd=i % 3 != 0)
        for qa, _, _ in targets:
            await env.ring("A", qa)
        if count == half:
            await env.ring("A", victim)
            await env.sim.sleep(20_000.0)
    await env.drain(timeout_ns=1_200_000.0, settle_ns=5_000.0)
    running[0] = False
    await env.sim.join(stall)
    await env.drain(timeout_ns=100_000.0)

    for qa, target, adds in targets:
        check_fetch_adds(env, f"QP {qa.qpn}", adds, target)
    naks = [e.packet.psn for e in env.events if e.direction == "BA" and e.action != "inject"
            and e.packet is not None and e.packet.dest_qp == victim.qpn and e.packet.op == pk.ACKNOWLEDGE
            and e.packet.aeth[0] == pk.AETH_NAK << 5 | pk.NAK_REMOTE_ACCESS]
    if pk.psn_add(victim.start_psn, 8) not in naks:
        env.problems.add(f"B sent no NAK 0x62 at PSN {pk.psn_add(victim.start_psn, 8):#x} for the bad WRITE, "
                         f"NAKs 0x62 at {[hex(n) for n in naks]}")
    if not stats["late"] or not stats["dropped"] or not stats["doubled"]:
        env.problems.add(f"the link did not hold, drop and double responses as planned: {stats}")
    timeouts = await env.a.counter("CntTimeouts")
    rewinds = await env.a.counter("CntRewinds")
    env.result = dict(responses_held=stats["held"], responses_late=stats["late"], responses_dropped=stats["dropped"],
                      responses_doubled=stats["doubled"], timeouts=timeouts, rewinds=rewinds)
    env.counter_groups.append(("CntRxPackets", "CntDropQpState"))
    await finish_reads(env)


SCENARIOS_REQUESTER = {
    "nak_inside_message_being_cut": (nak_inside_message_being_cut, {}),
    "uc_resend_after_readmission": (uc_resend_after_readmission, {}),
    "doorbell_per_wqe": (doorbell_per_wqe, dict(host_latency_ns=120.0, jitter_ns=0.0)),
    "seq_nak_after_full_retransmission": (seq_nak_after_full_retransmission, dict(backpressure=0.0, jitter_ns=0.0)),
    "rnr_wait_keeps_retransmission_end": (rnr_wait_keeps_retransmission_end, dict(backpressure=0.0, jitter_ns=0.0)),
    "no_resend_after_ack_retires": (no_resend_after_ack_retires, dict(backpressure=0.0, jitter_ns=0.0)),
    "rnr_waiters_leave_room": (rnr_waiters_leave_room, dict(host_latency_ns=60.0, jitter_ns=120.0)),
    "late_responses_under_load": (late_responses_under_load, {}),
}
