"""Top-level tests of the MSN of a responder's answers around failed READs and atomics: copies,
failures of several QPs in turn, requests behind a failure and READs still in flight ahead of it."""

from env.scen_failed_msn import (ANSWER_NS, MTU, PATH, READ_LENGTH, allow_copies, answers, atomic_request,
                                 check_err, next_psn, read_request, responders, show)
from env.scen_read import ST_FLUSH, ST_REM_ACCESS, atomic_region, finish as finish_reads, post_read
from env.scen_responder import ABSENT_KEY, NAK_ACCESS, NAK_INVALID, aligned_region
from env.scenarios import MTU_CODES, _events_match, _events_setup
from model import packet as pk
from model.endpoint import SVC_RC
from model.events import CAUSE_REMOTE_NAK, CAUSE_RESP_ACCESS, CAUSE_RESP_INVALID, EV_QP_FATAL

SEND = 0
CAUSE_OF = {NAK_ACCESS: CAUSE_RESP_ACCESS, NAK_INVALID: CAUSE_RESP_INVALID}


# ------------------------------------------------------------------ helpers
def check_only_naks(env, label, qa, psn, syndrome, msn, copies, since):
    """From since on, B answers qa with nothing but the error NAK at psn with msn, at least once
    and at most once for the request and once for each copy."""
    seen = answers(env, qa, since)
    packets = [e.packet for e in seen]
    good = [p for p in packets if p.op == pk.ACKNOWLEDGE and p.psn == psn and p.aeth == (syndrome, msn)]
    if not good or len(good) != len(packets) or len(good) > copies + 1:
        env.problems.add(f"{label}: B answered QP {qa.peer:#x} with (opcode, psn, syndrome, msn) {show(packets)}, "
                         f"expected {'one to ' + str(copies + 1) if copies else 'one'} of "
                         f"(0x11, {psn:#x}, {syndrome:#x}, {msn})")
    print(f"{label}: {[(round(e.left_ns - since), *show([e.packet])[0]) for e in seen]}")


def region_end(mr):
    """The first 8-byte aligned VA at or past the end of a region."""
    return (mr.va + mr.length + 7) & ~7


# ------------------------------------------ failing atomics of two QPs in turn
async def failed_atomics_right_and_bounds(env, build, gaps_ns=(0, 120)):
    """B's RC QPs (MTU 1,024 B, MSN 2 each) take, in pairs, a failing atomic on one QP, a failing
    atomic on a second QP and a copy of the first one, 0 or 120 ns behind the second: first one
    without the atomic right and the second past the end of its region (both NAK 0x62), first a
    misaligned one (NAK 0x61) and the second past the end, and first past the end and the second
    misaligned. Every answer of either QP is its NAK at the atomic's PSN with MSN 2, up to two of
    them for the first QP, the targets stay unchanged, and every QP moves to ERR with QP_FATAL
    cause 4 (0x62) or 5 (0x61)."""
    await env.setup()
    queues, _ = await _events_setup(env, "B", log_size=6)
    target = atomic_region(env.b, 64)
    no_atomic = aligned_region(env.b, 64, rights=0x7)
    short = env.b.reg_mr(64)
    no_right = [("fetch-and-add without the atomic right", pk.FETCH_ADD, no_atomic.va, no_atomic.key, NAK_ACCESS),
                ("compare-and-swap without the atomic right", pk.CMP_SWAP, no_atomic.va + 8, no_atomic.key,
                 NAK_ACCESS)]
    past = [("compare-and-swap past the end", pk.CMP_SWAP, region_end(short), short.key, NAK_ACCESS),
            ("fetch-and-add past the end", pk.FETCH_ADD, region_end(short) + 8, short.key, NAK_ACCESS)]
    misaligned = [("fetch-and-add at a misaligned VA", pk.FETCH_ADD, target.va + 4, target.key, NAK_INVALID),
                  ("compare-and-swap at a misaligned VA", pk.CMP_SWAP, target.va + 12, target.key, NAK_INVALID)]
    rounds = []
    for gap in gaps_ns:
        for k in range(2):
            rounds += [(no_right[k], past[k], gap), (misaligned[k], past[1 - k], gap),
                       (past[k], misaligned[1 - k], gap)]
    qps = await responders(env, 2 * len(rounds), 0x150, 0x250)
    fatal = []
    for ((qa0, qb0), (qa1, qb1)), (first_case, second_case, gap) in zip(zip(qps[::2], qps[1::2]), rounds):
        first_label, first_op, first_va, first_key, first_nak = first_case
        second_label, second_op, second_va, second_key, second_nak = second_case
        since = env.sim.now()
        first = atomic_request(qb0, next_psn(qa0), first_op, first_va, first_key)
        env.inject("AB", first)
        env.inject("AB", atomic_request(qb1, next_psn(qa1), second_op, second_va, second_key))
        if gap:
            await env.sim.sleep(gap)
        env.inject("AB", first.copy(raw=None))
        await env.sim.sleep(ANSWER_NS)
        check_only_naks(env, f"{first_label}, then {second_label}, then the copy {gap} ns later", qa0,
                        next_psn(qa0), first_nak, 2, 1, since)
        check_only_naks(env, f"{second_label} between ({first_label} {gap} ns)", qa1, next_psn(qa1), second_nak, 2,
                        0, since)
        await check_err(env, first_label, [qb0, qb1])
        fatal += [(EV_QP_FATAL, qb0.qpn, CAUSE_OF[first_nak]), (EV_QP_FATAL, qb1.qpn, CAUSE_OF[second_nak])]
    _events_match(env, queues["B"], fatal, "failing atomics in turn", ordered=False)
    for name, region in (("target", target), ("region without the atomic right", no_atomic),
                         ("short region", short)):
        if region.read(0, 64) != bytes(64):
            env.problems.add(f"a failed atomic changed its {name}")
    allow_copies(env)
    await finish_reads(env)


# --------------------------------------- failed READs and copies on three QPs
async def failed_reads_three_qps(env, build):
    """Three rounds on three fresh QP pairs each (B's MTU 1,024 B, MSN 2 each). Each QP takes a
    3,000 B READ that fails its key check (an R_Key that does not exist, a READ past the end of its
    region, a region without the remote read right) and a copy of it, and the six packets are
    interleaved: the three READs and then the copies in the same order, the copies in the reverse
    order, or each copy behind the next QP's READ, all back to back. A fourth round spaces the
    same order 100 ns apart. Every answer of each QP is NAK 0x62 at its READ's PSN with MSN 2, once
    or twice, and each QP moves to ERR with QP_FATAL cause 4."""
    await env.setup()
    queues, _ = await _events_setup(env, "B", log_size=5)
    short = env.b.reg_mr(1000)
    no_read = env.b.reg_mr(READ_LENGTH, rights=0xB)
    cases = [("absent R_Key", 0x1000, ABSENT_KEY), ("past the end", short.va, short.key),
             ("without the read right", no_read.va, no_read.key)]
    # (label, order of the six packets as (QP, copy), gap between them)
    orders = [("READs, then copies", [(0, 0), (1, 0), (2, 0), (0, 1), (1, 1), (2, 1)], 0),
              ("READs, then copies reversed", [(0, 0), (1, 0), (2, 0), (2, 1), (1, 1), (0, 1)], 0),
              ("each copy behind the next READ", [(0, 0), (1, 0), (0, 1), (2, 0), (1, 1), (2, 1)], 0),
              ("READs, then copies, 100 ns apart", [(0, 0), (1, 0), (2, 0), (0, 1), (1, 1), (2, 1)], 100)]
    qps = await responders(env, 3 * len(orders), 0x70, 0x80)
    victims = []
    for k, (label, order, gap) in enumerate(orders):
        group = qps[3 * k:3 * k + 3]
        # the cases turn over from round to round, so each one sits in each place once
        requests = [read_request(qb, next_psn(qa), cases[(j + k) % 3][2], cases[(j + k) % 3][1])
                    for j, (qa, qb) in enumerate(group)]
        since = env.sim.now()
        for n, (j, copy) in enumerate(order):
            if n and gap:
                await env.sim.sleep(gap)
            env.inject("AB", requests[j].copy(raw=None) if copy else requests[j])
        await env.sim.sleep(ANSWER_NS)
        for j, (qa, qb) in enumerate(group):
            check_only_naks(env, f"{label}: QP {qb.qpn:#x}, READ {cases[(j + k) % 3][0]}", qa, next_psn(qa),
                            NAK_ACCESS, 2, 1, since)
            victims.append(qb)
    await env.sim.sleep(4 * ANSWER_NS)
    await check_err(env, "failed READs on three QPs", victims)
    _events_match(env, queues["B"], [(EV_QP_FATAL, qb.qpn, CAUSE_RESP_ACCESS) for qb in victims],
                  "failed READs on three QPs", ordered=False)
    allow_copies(env)
    await finish_reads(env)


# --------------------------------------- a failed READ behind READs in flight
async def failed_read_behind_reads(env, build, lengths=(16384, 16384, 3000)):
    """A's QPs (MTU 1,024 B, four READs outstanding at most) each post three valid READs of 16 KB,
    16 KB and 3,000 B, a 3,000 B READ whose R_Key does not exist, and a fenced SEND. B's responses to the
    valid READs are still being read from host memory when the failing READ arrives, and the link
    delivers that READ twice, back to back. On QP 0x20 that is all. On QP 0x22 a READ of QP 0x24
    whose R_Key does not exist is rung just after, so another QP's READ fails while 0x22's answers
    wait behind its responses. QP 0x26 does the same as 0x20, rung last, and its failing READ is
    delivered once. B's responses to the valid READs carry MSN 1, 2 and 3 (on their
    First, Last or Only packets), its NAK 0x62 at the failing READ's PSN carries MSN 3 once or
    twice (once on 0x27), and nothing follows it. 0x24's NAK carries MSN 0. At A the three READs complete with
    their data, the failing READ with status 10 and the SEND with status 5, and both sides raise
    QP_FATAL for each QP (cause 1 at A, 4 at B)."""
    await env.setup()
    queues, _ = await _events_setup(env, "AB")
    mtu = MTU
    plans = []
    for qpn_a, qpn_b, doubled in ((0x20, 0x21, True), (0x22, 0x23, True), (0x26, 0x27, False)):
        qa, qb = await env.connect(SVC_RC, qpn_a, qpn_b, mtu=MTU_CODES[mtu], cqn_a=0x20, cqn_b=0x21)
        psn, spans = qa.start_psn, []
        for length in lengths:
            post_read(env, "A", qa, length)
            spans.append(psn)
            psn = pk.psn_add(psn, -(-length // mtu))
        failing = post_read(env, "A", qa, READ_LENGTH, rkey=ABSENT_KEY)
        failing.expect_status = ST_REM_ACCESS
        # fenced, so it waits behind the READs and is flushed when the NAK moves the QP to ERR
        flushed = env.a.post_send(qa, SEND, bytes(64), mr=env.a.reg_mr(64), fence=True)
        flushed.expect_status = ST_FLUSH
        env.intent.posted(env.a, qa, flushed)
        env.intent.lost.add(("A", qa.qpn, flushed.idx))
        if doubled:
            env.dirs["AB"].rules.append([lambda i, p, n=qpn_b, at=psn: p.dest_qp == n and p.op == pk.READ_REQUEST
                                         and p.psn == at, "duplicate", 1])
        plans.append((qa, qb, spans, psn, doubled))
    other_a, other_b = await env.connect(SVC_RC, 0x24, 0x25, mtu=MTU_CODES[mtu], cqn_a=0x20, cqn_b=0x21)
    other = post_read(env, "A", other_a, READ_LENGTH, rkey=ABSENT_KEY)
    other.expect_status = ST_REM_ACCESS
    since = env.sim.now()
    await env.ring("A", plans[0][0])
    await env.ring("A", plans[1][0])
    await env.ring("A", other_a)
    await env.ring("A", plans[2][0])
    await env.drain(timeout_ns=60_000.0)

    for qa, qb, spans, failing_psn, doubled in plans:
        seen = answers(env, qa, since)
        label = f"QP {qb.qpn:#x}"
        want = {}
        for n, (start, length) in enumerate(zip(spans, lengths)):
            count = -(-length // mtu)
            for k in range(count):
                want[pk.psn_add(start, k)] = n + 1
        problems = []
        naks = []
        for e in seen:
            p = e.packet
            if p.op == pk.ACKNOWLEDGE and p.psn == failing_psn:
                naks.append(e)
                if p.aeth != (NAK_ACCESS, len(lengths)):
                    problems.append(f"NAK {show([p])[0]}, expected (0x11, {failing_psn:#x}, {NAK_ACCESS:#x}, "
                                    f"{len(lengths)})")
            elif p.psn in want and p.op in (pk.READ_RESP_FIRST, pk.READ_RESP_MIDDLE, pk.READ_RESP_LAST,
                                            pk.READ_RESP_ONLY):
                if naks:
                    problems.append(f"response {show([p])[0]} after the NAK")
                if p.op != pk.READ_RESP_MIDDLE and (p.aeth is None or p.aeth[1] != want[p.psn]):
                    problems.append(f"response {show([p])[0]}, expected MSN {want[p.psn]}")
            else:
                problems.append(f"unexpected answer {show([p])[0]}")
        if not 1 <= len(naks) <= 1 + doubled:
            problems.append(f"{len(naks)} NAKs at {failing_psn:#x}, expected {'one or two' if doubled else 'one'}")
        for problem in problems[:8]:
            env.problems.add(f"{label}: {problem}")
        print(f"{label}: {[(round(e.left_ns - since), *show([e.packet])[0]) for e in seen if e.packet.aeth]}")
    check_only_naks(env, f"QP {other_b.qpn:#x}, failing READ beside", other_a, other_a.start_psn, NAK_ACCESS, 0, 0,
                    since)
    # long past every NAK, so that a QP still outside ERR is not a matter of time
    await env.sim.sleep(4 * ANSWER_NS)
    await check_err(env, "READ behind READs in flight", [plan[1] for plan in plans] + [other_b])
    qas = [plan[0] for plan in plans] + [other_a]
    qbs = [plan[1] for plan in plans] + [other_b]
    _events_match(env, queues["A"], [(EV_QP_FATAL, qa.qpn, CAUSE_REMOTE_NAK) for qa in qas],
                  "READ behind READs in flight, requester", ordered=False)
    _events_match(env, queues["B"], [(EV_QP_FATAL, qb.qpn, CAUSE_RESP_ACCESS) for qb in qbs],
                  "READ behind READs in flight, responder", ordered=False)
    doubled_count = sum(plan[4] for plan in plans)
    if env.dirs["AB"].stats["duplicated"] != doubled_count:
        env.problems.add(f"the link doubled {env.dirs['AB'].stats['duplicated']} READs, expected {doubled_count}")
    allow_copies(env)
    await finish_reads(env)


# ------------------------------- a copy before the failed READ has been cut
async def failed_read_copy_while_busy(env, build, gaps_ns=(0, 60, 120, 240, 480), long_read=65536):
    """A 64 KB READ of another QP keeps B's segmenter busy, and right behind it a QP (MTU 1,024 B,
    MSN 2) takes a 3,000 B READ whose R_Key does not exist and, 0 to 480 ns later, a copy of it.
    The same is done behind two 64 KB READs of two other QPs. Each failing QP answers with NAK 0x62
    at the READ's PSN with MSN 2, once or twice, and nothing else, and moves to ERR with QP_FATAL
    cause 4. The other QPs' responses carry MSN 3."""
    await env.setup()
    queues, _ = await _events_setup(env, "B", log_size=5)
    source = env.b.reg_mr(long_read)
    cases = [(busy, gap) for busy in (1, 2) for gap in gaps_ns]
    qps = await responders(env, sum(busy + 1 for busy, _ in cases), 0x90, 0xA0)
    victims = []
    for busy, gap in cases:
        (qa, qb), others = qps[0], qps[1:busy + 1]
        qps = qps[busy + 1:]
        since = env.sim.now()
        for other_a, other_b in others:
            env.inject("AB", read_request(other_b, next_psn(other_a), source.key, source.va, long_read))
        request = read_request(qb, next_psn(qa), ABSENT_KEY)
        env.inject("AB", request)
        if gap:
            await env.sim.sleep(gap)
        env.inject("AB", request.copy(raw=None))
        await env.sim.sleep(ANSWER_NS + busy * long_read / 12.5)
        check_only_naks(env, f"copy {gap} ns behind the failing READ, behind {busy} 64 KB READs", qa, next_psn(qa),
                        NAK_ACCESS, 2, 1, since)
        victims.append(qb)
        for other_a, other_b in others:
            msns = {e.packet.aeth[1] for e in answers(env, other_a, since) if e.packet.aeth is not None}
            if msns != {3}:
                env.problems.add(f"the valid READ of QP {other_b.qpn:#x} answered with MSNs {msns}, expected 3")
    await check_err(env, "copies of a failing READ behind busy READs", victims)
    _events_match(env, queues["B"], [(EV_QP_FATAL, qb.qpn, CAUSE_RESP_ACCESS) for qb in victims],
                  "copies of a failing READ behind busy READs", ordered=False)
    allow_copies(env)
    await finish_reads(env)


# ------------------------------------ a new request around the failure's NAK
def later_request(kind, qb, psn, regions):
    if kind == "WRITE":
        # zeros, which the region already holds, so that the host image matches the shadow's
        return pk.Packet(opcode=pk.RC | pk.WRITE_ONLY, psn=psn, dest_qp=qb.qpn, ack_req=1,
                         reth=(regions["sink"].va, regions["sink"].key, 64), payload=bytes(64), **PATH)
    if kind == "READ":
        return read_request(qb, psn, regions["source"].key, regions["source"].va, 100)
    # adding zero leaves the target as the shadow keeps it
    return pk.Packet(opcode=pk.RC | pk.FETCH_ADD, psn=psn, dest_qp=qb.qpn,
                     atomic_eth=(regions["target"].va, regions["target"].key, 0, 0), **PATH)


ANSWER_OPS = {"WRITE": pk.ACKNOWLEDGE, "READ": pk.READ_RESP_ONLY, "atomic": pk.ATOMIC_ACK}
# (link hold in ns, 16 KB READs of other QPs streaming, delays in ns)
SWEEPS = ((0.0, 2, tuple(range(0, 1201, 100))), (1500.0, 0, tuple(range(0, 2401, 200))))


async def request_behind_failed_read_swept(env, build, sweeps=SWEEPS, kinds=("WRITE", "READ", "atomic"),
                                           read_length=16384, load_length=16384):
    """B's QPs (MTU 1,024 B, MSN 2 each) take a 16 KB READ (16 PSNs) whose R_Key does not exist at
    PSN p and then, after a delay swept in 100 ns steps (loaded link) or 200 ns steps (held link), a
    new request at p + 16: a 64 B WRITE Only with AckReq, a 100 B READ or a fetch-and-add of zero. In the first sweep two other
    QPs stream 16 KB READ responses on B's link meanwhile, and in the second B's link is held for
    1,500 ns from the failing READ on. The failing READ draws exactly one NAK 0x62 at p with MSN 2,
    and the QP moves to ERR with QP_FATAL cause 4. The later request may be answered if it arrives
    before the QP enters ERR, and then once, after the NAK, at p + 16, with MSN 3, which counts it
    and not the failed READ: an ACK for the WRITE, a READ response Only for the READ, an Atomic
    Acknowledge with original value 0 for the fetch-and-add."""
    import cocotb

    await env.setup()
    samples = [(hold, loaders, kind, delay) for hold, loaders, delays in sweeps for delay in delays
               for kind in kinds]
    queues, _ = await _events_setup(env, "B", log_size=max(6, len(samples).bit_length() + 1))
    regions = dict(source=env.b.reg_mr(100), sink=env.b.reg_mr(64), target=atomic_region(env.b, 8))
    load_source = env.b.reg_mr(load_length)
    load_span = -(-load_length // MTU)
    span = -(-read_length // MTU)
    qps = await responders(env, len(samples), 0x300, 0x400)
    loader_qps = await responders(env, max(loaders for _, loaders, _ in sweeps), 0x1300, 0x1400)
    loader_psn = {qb.qpn: next_psn(qa) for qa, qb in loader_qps}
    fatal = []
    answered = {}
    for (qa, qb), (hold, loaders, kind, delay) in zip(qps, samples):
        psn = next_psn(qa)
        later = pk.psn_add(psn, span)
        for _, lb in loader_qps[:loaders]:
            env.inject("AB", read_request(lb, loader_psn[lb.qpn], load_source.key, load_source.va, load_length))
            loader_psn[lb.qpn] = pk.psn_add(loader_psn[lb.qpn], load_span)
        label = (f"{kind} {delay} ns behind the failing READ, "
                 f"{f'link held {hold:.0f} ns' if hold else f'{loaders} READs streaming'} (QP {qb.qpn:#x})")
        since = env.sim.now()
        env.inject("AB", read_request(qb, psn, ABSENT_KEY, 0x1000, read_length))
        if hold:
            cocotb.start_soon(env.hold_link("BA", hold))
        if delay:
            await env.sim.sleep(delay)
        env.inject("AB", later_request(kind, qb, later, regions))
        await env.sim.sleep(ANSWER_NS + hold + loaders * load_length / 12.5)
        seen = answers(env, qa, since)
        naks = [e for e in seen if e.packet.op == pk.ACKNOWLEDGE and e.packet.psn == psn]
        rest = [e for e in seen if e not in naks]
        if len(naks) != 1 or naks[0].packet.aeth != (NAK_ACCESS, 2):
            env.problems.add(f"{label}: answers at the READ's PSN {show([e.packet for e in naks])}, expected one "
                             f"(0x11, {psn:#x}, {NAK_ACCESS:#x}, 2)")
        for e in rest:
            p = e.packet
            if p.op != ANSWER_OPS[kind] or p.psn != later or p.aeth != (pk.CREDIT_INVALID, 3) or \
                    (kind == "atomic" and p.atomic_ack != 0):
                env.problems.add(f"{label}: answer (opcode, psn, syndrome, msn) {show([p])[0]}, expected "
                                 f"({pk.RC | ANSWER_OPS[kind]:#x}, {later:#x}, 0x1f, 3)")
            if naks and e.left_ns < naks[0].left_ns:
                env.problems.add(f"{label}: the answer at {later:#x} left before the NAK at {psn:#x}")
        if len(rest) > 1:
            env.problems.add(f"{label}: {len(rest)} answers to the later request")
        key = (hold, loaders, kind)
        answered[key] = answered.get(key, 0) + bool(rest)
        fatal.append((EV_QP_FATAL, qb.qpn, CAUSE_RESP_ACCESS))
        await check_err(env, label, [qb])
        print(f"{label}: {[(round(e.left_ns - since), *show([e.packet])[0]) for e in seen]}")
    print(f"later requests answered, by (hold, loaders, kind): {answered}")
    _events_match(env, queues["B"], fatal, "failed READs with a later request", ordered=False)
    allow_copies(env)
    await finish_reads(env)


# host reads of 200 ns keep the set-up of many QPs short
SCENARIOS_MSN_AFTER_FAILURE = {
    "failed_atomics_right_and_bounds": (failed_atomics_right_and_bounds, dict(host_latency_ns=200.0)),
    "failed_reads_three_qps": (failed_reads_three_qps, dict(host_latency_ns=200.0)),
    "failed_read_behind_reads": (failed_read_behind_reads, {}),
    "failed_read_copy_while_busy": (failed_read_copy_while_busy, dict(host_latency_ns=200.0)),
    "request_behind_failed_read_swept": (request_behind_failed_read_swept, dict(host_latency_ns=200.0)),
}
