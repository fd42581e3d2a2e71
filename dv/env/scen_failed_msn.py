"""Top-level tests of the MSN that a responder's answers carry after a READ or atomic has failed."""

from env.env import LID_A, LID_B
from env.scenarios import MTU_CODES, _events_match, _events_setup
from env.scen_hosterr import query_qp
from env.scen_read import atomic_region, finish as finish_reads
from env.scen_responder import ABSENT_KEY, NAK_ACCESS, aligned_region
from model import packet as pk
from model.endpoint import ERR, SVC_RC
from model.events import CAUSE_RESP_ACCESS, EV_QP_FATAL

SEND = 0
MTU = 1024
READ_LENGTH = 3000
READ_SPAN = -(-READ_LENGTH // MTU)
PATH = dict(dlid=LID_B, slid=LID_A, pkey=0xFFFF)
# settles every NAK and the move to ERR of a QP whose request failed
ANSWER_NS = 6_000.0


# ------------------------------------------------------------------ helpers
async def responders(env, pairs, base_a, base_b, cqn_a=0x40, cqn_b=0x41):
    """RC QP pairs whose B side has counted two SENDs (MSN 2), with B's answers to them dropped on
    the link from then on so that A never sees answers to requests it did not send."""
    qps = []
    ahn = None
    for k in range(pairs):
        qa, qb = await env.connect(SVC_RC, base_a + k, base_b + k, mtu=MTU_CODES[MTU], cqn_a=cqn_a, cqn_b=cqn_b,
                                   ahn=ahn)
        ahn = qa.ahn
        for _ in range(2):
            env.post_message("A", qa, SEND, 64)
        qps.append((qa, qb))
    for qa, _ in qps:
        await env.ring("A", qa)
    await env.drain(timeout_ns=400_000.0)
    silenced = {qa.qpn for qa, _ in qps}
    env.dirs["BA"].rules.append([lambda i, p: p.dest_qp in silenced, "drop", 1 << 30])
    # these answers follow injected requests, which the shadow judges on its own terms
    env.wire["BA"].loose_acks.update(silenced)
    return qps


def next_psn(qa):
    return pk.psn_add(qa.start_psn, 2)


def read_request(qb, psn, rkey, va=0x1000, length=READ_LENGTH):
    return pk.Packet(opcode=pk.RC | pk.READ_REQUEST, psn=psn, dest_qp=qb.qpn, reth=(va, rkey, length), **PATH)


def atomic_request(qb, psn, op, va, rkey):
    return pk.Packet(opcode=pk.RC | op, psn=psn, dest_qp=qb.qpn, atomic_eth=(va, rkey, 3, 0), **PATH)


def answers(env, qa, since=0.0):
    """B's packets to qa from since on, with the time each left the engine."""
    return [e for e in env.events if e.direction == "BA" and e.packet is not None and e.packet.dest_qp == qa.qpn
            and e.action != "inject" and e.left_ns >= since]


def show(packets):
    return [(f"{p.opcode:#x}", f"{p.psn:#x}", f"{p.aeth[0]:#x}" if p.aeth else None,
             p.aeth[1] if p.aeth else None) for p in packets]


def check_error_naks(env, label, qa, psn, msn, copies, since):
    """From since on, B answers qa with nothing but NAK 0x62 at psn and msn, once, or up to
    copies + 1 times when copies of the request reached B before its QP entered ERR."""
    seen = answers(env, qa, since)
    packets = [e.packet for e in seen]
    good = [p for p in packets if p.op == pk.ACKNOWLEDGE and p.aeth == (NAK_ACCESS, msn) and p.psn == psn]
    if not good or len(good) != len(packets) or len(good) > copies + 1:
        env.problems.add(f"{label}: B answered QP {qa.peer:#x} with (opcode, psn, syndrome, msn) {show(packets)}, "
                         f"expected one{' or more' if copies else ''} of (0x11, {psn:#x}, {NAK_ACCESS:#x}, {msn})")
    print(f"{label}: {[(round(e.left_ns), *show([e.packet])[0]) for e in seen]}")


async def check_err(env, label, qbs):
    for qb in qbs:
        state, _ = await query_qp(env.b, qb.qpn)
        if state != ERR:
            env.problems.add(f"{label}: B's QP {qb.qpn:#x} is in state {state}, expected ERR ({ERR})")


def allow_copies(env):
    # The shadow drops a copy for its QP's state, and the engine may take it as a duplicate
    # before its QP has moved, so only the sum of those counters is compared.
    env.counters_checked = ("CntDupRequests",)
    env.counter_groups.append(("CntRxPackets", "CntDropQpState"))


# ---------------------------------------------------- failed READs of two QPs
async def failed_reads_two_qps(env, build):
    """B's RC QPs 0x60 and 0x61 (MTU 1,024 B) have each answered two SENDs, so their MSN is 2. The
    link then delivers back to back a 3,000 B READ to 0x60 whose R_Key does not exist, the same to
    0x61, and a copy of 0x60's READ. Every answer is NAK 0x62 at the READ's PSN with MSN 2, one for
    0x61 and one or two for 0x60. Both QPs are in ERR 30 us later, and B raises QP_FATAL cause 4 for
    each."""
    await env.setup()
    queues, _ = await _events_setup(env, "B")
    (qa0, qb0), (qa1, qb1) = await responders(env, 2, 0x50, 0x60)
    since = env.sim.now()
    first = read_request(qb0, next_psn(qa0), ABSENT_KEY)
    env.inject("AB", first)
    env.inject("AB", read_request(qb1, next_psn(qa1), ABSENT_KEY))
    env.inject("AB", first.copy(raw=None))
    await env.sim.sleep(ANSWER_NS)
    check_error_naks(env, "READ with an absent R_Key and its copy", qa0, next_psn(qa0), 2, 1, since)
    check_error_naks(env, "READ with an absent R_Key between", qa1, next_psn(qa1), 2, 0, since)
    # long past every NAK, so that a QP still outside ERR is not a matter of time
    await env.sim.sleep(4 * ANSWER_NS)
    await check_err(env, "failed READs", [qb0, qb1])
    _events_match(env, queues["B"], [(EV_QP_FATAL, 0x60, CAUSE_RESP_ACCESS), (EV_QP_FATAL, 0x61, CAUSE_RESP_ACCESS)],
                  "failed READs", ordered=False)
    allow_copies(env)
    await finish_reads(env)


# -------------------------------------------------- failed atomics of two QPs
async def failed_atomics_two_qps(env, build, gaps_ns=(0, 120)):
    """The same with atomics on fresh QP pairs (B from 0x62 on): a fetch-and-add or
    compare-and-swap whose R_Key does not exist or lacks the atomic right to one QP, another such
    atomic to a second QP, and a copy of the first, 0 or 120 ns behind the second. Then four rounds
    of a READ whose R_Key does not exist, one of those atomics to a second QP, and the READ's copy.
    Every answer is NAK 0x62 at the request's PSN with MSN 2, the targets stay unchanged, and every
    QP moves to ERR with QP_FATAL cause 4."""
    await env.setup()
    queues, _ = await _events_setup(env, "B", log_size=6)
    target = atomic_region(env.b, 64)
    no_atomic = aligned_region(env.b, 64, rights=0x7)
    cases = [("fetch-and-add, absent R_Key", pk.FETCH_ADD, target.va, ABSENT_KEY),
             ("compare-and-swap, absent R_Key", pk.CMP_SWAP, target.va + 8, ABSENT_KEY),
             ("fetch-and-add without the atomic right", pk.FETCH_ADD, no_atomic.va, no_atomic.key),
             ("compare-and-swap without the atomic right", pk.CMP_SWAP, no_atomic.va + 8, no_atomic.key)]
    rounds = [(cases[k % 4], cases[(k + 1) % 4], gap) for gap in gaps_ns for k in range(4)]
    # a failed READ, whose copy is answered after its own key check, with a failed atomic between
    read = ("READ, absent R_Key", pk.READ_REQUEST, 0x1000, ABSENT_KEY)
    rounds += [(read, case, 0) for case in cases]
    qps = await responders(env, 2 * len(rounds), 0x52, 0x62)
    fatal = []
    for ((qa0, qb0), (qa1, qb1)), (case, other_case, gap) in zip(zip(qps[::2], qps[1::2]), rounds):
        label, op, va, rkey = case
        other, other_op, other_va, other_key = other_case
        since = env.sim.now()
        if op == pk.READ_REQUEST:
            first = read_request(qb0, next_psn(qa0), rkey, va)
        else:
            first = atomic_request(qb0, next_psn(qa0), op, va, rkey)
        env.inject("AB", first)
        env.inject("AB", atomic_request(qb1, next_psn(qa1), other_op, other_va, other_key))
        if gap:
            await env.sim.sleep(gap)
        env.inject("AB", first.copy(raw=None))
        await env.sim.sleep(ANSWER_NS)
        check_error_naks(env, f"{label} and its copy {gap} ns later", qa0, next_psn(qa0), 2, 1, since)
        check_error_naks(env, f"{other} between ({label})", qa1, next_psn(qa1), 2, 0, since)
        await check_err(env, label, [qb0, qb1])
        fatal += [(EV_QP_FATAL, qb0.qpn, CAUSE_RESP_ACCESS), (EV_QP_FATAL, qb1.qpn, CAUSE_RESP_ACCESS)]
    _events_match(env, queues["B"], fatal, "failed atomics", ordered=False)
    if target.read(0, 16) != bytes(16) or no_atomic.read(0, 16) != bytes(16):
        env.problems.add("a failed atomic changed its target")
    allow_copies(env)
    await finish_reads(env)


# ------------------------------------------- a request behind a failed READ
async def nak_left(env, qa, since, limit_ns=20_000.0):
    """Wait until B's first NAK to qa after since has left the engine."""
    start = env.sim.now()
    while not any(e.packet.op == pk.ACKNOWLEDGE and e.packet.aeth[0] >> 5 == pk.AETH_NAK
                  for e in answers(env, qa, since)):
        if env.sim.now() - start > limit_ns:
            return False
        await env.sim.cycles(1)
    return True


async def requests_behind_failed_read(env, build, gaps_ns=(0, 200, 400), after_nak_ns=tuple(range(0, 901, 150))):
    """B's QPs (MTU 1,024 B, MSN 2 each) take a 3,000 B READ whose R_Key does not exist at PSN p,
    and then a 64 B WRITE Only with AckReq or a 100 B READ of a valid region at p + 3, the PSN that
    follows the READ's response. The later request is handed to the link 0, 200 or 400 ns after
    the READ, or 0 to 900 ns after the READ's NAK has left B. The READ draws NAK 0x62 at p with MSN
    2, and the QP moves to ERR with QP_FATAL cause 4. The later request may be answered if it
    arrives before the QP enters ERR, and then after the NAK and with MSN 3, which counts it and not
    the failed READ: an ACK at p + 3 for the WRITE, a READ response Only at p + 3 for the READ."""
    await env.setup()
    queues, _ = await _events_setup(env, "B", log_size=6)
    source = env.b.reg_mr(100)
    sink = env.b.reg_mr(64)
    kinds = ("WRITE", "READ")
    times = [("after the READ", gap) for gap in gaps_ns] + [("after its NAK", gap) for gap in after_nak_ns]
    qps = await responders(env, len(kinds) * len(times), 0x100, 0x200)
    fatal = []
    for k, (qa, qb) in enumerate(qps):
        kind, (anchor, gap) = kinds[k % len(kinds)], times[k // len(kinds)]
        psn = next_psn(qa)
        later = pk.psn_add(psn, READ_SPAN)
        if kind == "WRITE":
            # zeros, which the region already holds, so that the host image matches the shadow's
            behind = pk.Packet(opcode=pk.RC | pk.WRITE_ONLY, psn=later, dest_qp=qb.qpn, ack_req=1,
                               reth=(sink.va, sink.key, 64), payload=bytes(64), **PATH)
        else:
            behind = read_request(qb, later, source.key, source.va, 100)
        label = f"{kind} {gap} ns {anchor} (QP {qb.qpn:#x})"
        since = env.sim.now()
        env.inject("AB", read_request(qb, psn, ABSENT_KEY))
        if anchor == "after its NAK" and not await nak_left(env, qa, since):
            env.problems.add(f"{label}: no NAK")
        if gap:
            await env.sim.sleep(gap)
        env.inject("AB", behind)
        await env.sim.sleep(ANSWER_NS)
        seen = answers(env, qa, since)
        naks = [e for e in seen if e.packet.op == pk.ACKNOWLEDGE and e.packet.psn == psn]
        rest = [e for e in seen if e not in naks]
        want = pk.ACKNOWLEDGE if kind == "WRITE" else pk.READ_RESP_ONLY
        if len(naks) != 1 or naks[0].packet.aeth != (NAK_ACCESS, 2):
            env.problems.add(f"{label}: answers at the READ's PSN {show([e.packet for e in naks])}, expected one "
                             f"(0x11, {psn:#x}, {NAK_ACCESS:#x}, 2)")
        for e in rest:
            p = e.packet
            if p.op != want or p.psn != later or p.aeth is None or p.aeth[0] != pk.CREDIT_INVALID or p.aeth[1] != 3:
                env.problems.add(f"{label}: answer (opcode, psn, syndrome, msn) {show([p])[0]}, expected "
                                 f"({pk.RC | want:#x}, {later:#x}, 0x1f, 3)")
            if naks and e.left_ns < naks[0].left_ns:
                env.problems.add(f"{label}: the answer at {later:#x} left before the NAK at {psn:#x}")
        if len(rest) > 1:
            env.problems.add(f"{label}: {len(rest)} answers to the later request")
        fatal.append((EV_QP_FATAL, qb.qpn, CAUSE_RESP_ACCESS))
        await check_err(env, label, [qb])
        print(f"{label}: {[(round(e.left_ns - since), *show([e.packet])[0]) for e in seen]}")
    _events_match(env, queues["B"], fatal, "failed READs with a later request", ordered=False)
    # the shadow drops every later request for its QP's state
    env.counters_checked = ("CntDupRequests",)
    env.counter_groups.append(("CntRxPackets", "CntDropQpState"))
    await finish_reads(env)


# ------------------------------------------- a copy right behind a failed READ
async def failed_read_copy_back_to_back(env, build, long_read=16384):
    """B's QPs (MTU 1,024 B, MSN 2 each) take a 3,000 B READ whose key check fails, and a copy of
    it right behind, back to back: an R_Key that does not exist, a READ that runs past the end of
    its region, and a region without the remote read right. Each case runs on an idle responder,
    and again right behind a valid 16 KB READ of another QP, whose response keeps the segmenter
    busy. Each failing QP answers with NAK 0x62 at the READ's PSN with MSN 2, once or twice, and
    nothing else, and moves to ERR with QP_FATAL cause 4. The other QP's response carries MSN 3."""
    await env.setup()
    queues, _ = await _events_setup(env, "B")
    short = env.b.reg_mr(1000)
    no_read = env.b.reg_mr(READ_LENGTH, rights=0xB)
    source = env.b.reg_mr(long_read)
    cases = [("absent R_Key", 0x1000, ABSENT_KEY), ("past the end", short.va, short.key),
             ("without the read right", no_read.va, no_read.key)]
    qps = await responders(env, 3 * len(cases), 0x58, 0x68)
    victims = []
    for k, (label, va, rkey) in enumerate(cases):
        for busy in (False, True):
            qa, qb = qps[3 * k + busy]
            where = "behind another QP's READ" if busy else "on an idle responder"
            since = env.sim.now()
            if busy:
                other_a, other_b = qps[3 * k + 2]
                env.inject("AB", read_request(other_b, next_psn(other_a), source.key, source.va, long_read))
            request = read_request(qb, next_psn(qa), rkey, va)
            env.inject("AB", request)
            env.inject("AB", request.copy(raw=None))
            await env.sim.sleep(ANSWER_NS)
            check_error_naks(env, f"READ {label} and its copy, back to back, {where}", qa, next_psn(qa), 2, 1,
                             since)
            victims.append(qb)
            if busy:
                msns = {e.packet.aeth[1] for e in answers(env, other_a, since) if e.packet.aeth is not None}
                if msns != {3}:
                    env.problems.add(f"{label}: the valid READ of QP {other_b.qpn:#x} answered with MSNs {msns}, "
                                     "expected 3")
    await check_err(env, "READs with a copy behind", victims)
    _events_match(env, queues["B"], [(EV_QP_FATAL, qb.qpn, CAUSE_RESP_ACCESS) for qb in victims],
                  "READs with a copy behind", ordered=False)
    allow_copies(env)
    await finish_reads(env)


# host reads of 200 ns keep the set-up of many QPs short
SCENARIOS_FAILED_MSN = {
    "failed_reads_two_qps": (failed_reads_two_qps, {}),
    "failed_atomics_two_qps": (failed_atomics_two_qps, dict(host_latency_ns=200.0)),
    "requests_behind_failed_read": (requests_behind_failed_read, dict(host_latency_ns=200.0)),
    "failed_read_copy_back_to_back": (failed_read_copy_back_to_back, dict(host_latency_ns=200.0)),
}
