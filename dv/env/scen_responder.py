"""Top-level tests of responder answers, receive flushes, event and MSI writes, and commands."""

import dataclasses

from env.events import EventQueue, WriteMonitor, check_event_writes, event_keys
from env.scenarios import (SEND, WRITE, WRITE_IMM, MTU_CODES, _cq_ranges, _events_match, _events_setup,
                           ack_timeout_ns, requests_of, responses_to, tick_ns, wait_until)
from env.scen_defects import expect_error, statuses
from env.scen_qp import arrivals, cqes_of, fail_host, poll_until
from env.scen_read import atomic_region, finish as finish_reads, post_atomic, post_read, responses
from model import packet as pk
from model.endpoint import ERR, S_KEY, SVC_RC
from model.events import (ARM_ANY, CAUSE_CQ_OVERFLOW, CAUSE_LOCAL_LEN, CAUSE_LOCAL_PROT, CAUSE_REMOTE_NAK,
                          CAUSE_RESP_ACCESS, CAUSE_RESP_INVALID, CAUSE_RETRY, EQ_EN, EV_COMPLETION, EV_CQ_ERROR,
                          EV_QP_FATAL, EVENT_BYTES, MSI_EN, REG_EQ_CTRL, REG_MSI_DATA)
from model.pkgdefs import PKG_DEFS as P
from model.read_atomic import W_CMP_SWAP, W_FETCH_ADD

ST_OK, ST_FLUSH, ST_REM_INV_REQ, ST_REM_ACCESS = 0, 5, 9, 10
ST_LOC_LEN, ST_LOC_PROT, ST_REM_OP = 1, 4, 11
NAK_INVALID = pk.AETH_NAK << 5 | pk.NAK_INVALID_REQ
NAK_ACCESS = pk.AETH_NAK << 5 | pk.NAK_REMOTE_ACCESS
NAK_REMOTE_OP = pk.AETH_NAK << 5 | pk.NAK_REMOTE_OP
CMD_OK, CMD_BAD_OBJECT = 0x02, 0x11
AXI_ID_COMPLETION = range(16, 32)
# every message here completes within a few microseconds, so a failing run ends early
DRAIN_NS = 40_000.0
# a key index that no test registers
ABSENT_KEY = (4000 << 8) | 0x3C


# ------------------------------------------------------------------ helpers
def grow_payload(extra):
    """A link mutation that adds extra zero bytes to a packet's payload and gives it a good ICRC."""
    def change(data):
        p = pk.decode(data)
        p.payload = p.payload + bytes(extra)
        p.pad_cnt = None
        p.icrc = None
        return pk.encode(p)

    return change


def naks_to(env, qp):
    return [e.packet for e in responses_to(env, qp) if e.packet.op == pk.ACKNOWLEDGE
            and e.packet.aeth[0] >> 5 == pk.AETH_NAK]


def check_nak(env, label, qp, psn, syndrome, msn):
    naks = [(p.psn, p.aeth[0], p.aeth[1]) for p in naks_to(env, qp)]
    if naks != [(psn, syndrome, msn)]:
        env.problems.add(f"{label}: NAKs (psn, syndrome, msn) {[(hex(a), hex(b), c) for a, b, c in naks]}, "
                         f"expected [({psn:#x}, {syndrome:#x}, {msn})]")


def check_recv_flush(env, label, qp, indices):
    got = [(c["wqe_idx"], c["status"]) for c in cqes_of(qp.rcq, qp.qpn, True)]
    want = [(i, ST_FLUSH) for i in indices]
    if got != want:
        env.problems.add(f"{label}: QP {qp.qpn} receive CQEs (index, status) {got}, expected {want}")


def post_receives(driver, qp, count, length=512):
    for _ in range(count):
        driver.post_recv(qp, driver.reg_mr(length), 0, length)


def aligned_region(driver, length, rights):
    mr = driver.reg_mr(length + 8, rights=rights)
    return dataclasses.replace(mr, va=mr.va + (-mr.va) % 8, length=length)


async def next_write(env, side, lo, hi, limit_cycles):
    """Wait for the AW handshake of a host write into [lo, hi); its address, or None."""
    from cocotb.triggers import ReadOnly, RisingEdge, Timer

    sig = lambda name: getattr(env.dut, f"{side.lower()}_m_axi_{name}")  # noqa: E731
    for _ in range(limit_cycles):
        await RisingEdge(env.dut.clk)
        await ReadOnly()
        if sig("awvalid").value.is_resolvable and int(sig("awvalid").value) and int(sig("awready").value):
            address = int(sig("awaddr").value)
            if lo <= address < hi:
                await Timer(1, "ns")
                return address
    return None


def forget_peer(env, side, qps):
    """Leave receive CQEs that a test has checked itself out of the common receive checks."""
    for qp in qps:
        env.sides[side].driver.qps[qp.qpn].peer = None


# ----------------------------------------------------- SEND cut by an invalid Last
async def send_last_over_mtu(env, build):
    """An RC SEND First of 256 B takes receive WQE 0 and is placed, and its SEND Last arrives with
    260 B, more than the MTU. The responder answers NAK 0x61 at the Last's PSN, raises QP_FATAL
    cause 5 and writes flush-error CQEs for receive WQEs 0, 1, 2 and 3, WQE 0 first. The requester
    completes the SEND with status 9 and raises QP_FATAL cause 1."""
    await env.setup()
    queues, _ = await _events_setup(env, "AB")
    mtu = 256
    qa, qb = await env.connect(SVC_RC, 30, 31, mtu=MTU_CODES[mtu], cqn_a=30, cqn_b=31)
    last = pk.psn_add(qa.start_psn, 1)
    env.dirs["AB"].rules.append([lambda i, p: p.dest_qp == 31 and p.psn == last, grow_payload(4), 1])
    rec = env.post_message("A", qa, SEND, 2 * mtu)
    expect_error(env, rec, ST_REM_INV_REQ, qpn=qa.qpn)
    post_receives(env.b, qb, 3)
    await env.ring("A", qa)
    await poll_until(env, env.b, qb.rcq, lambda polled: len(cqes_of(qb.rcq, 31, True)) >= 4, 20_000.0)
    await env.sim.sleep(3_000.0)
    await env.b.poll_cq(qb.rcq, 16, timeout_ns=0.0)
    if env.dirs["AB"].stats["mutated"] != 1:
        env.problems.add("the link did not lengthen the SEND Last")
    check_nak(env, "SEND Last over the MTU", qa, last, NAK_INVALID, 0)
    check_recv_flush(env, "SEND Last over the MTU", qb, range(4))
    forget_peer(env, "B", [qb])
    await env.drain(timeout_ns=DRAIN_NS)
    _events_match(env, queues["A"], [(EV_QP_FATAL, 30, CAUSE_REMOTE_NAK)], "invalid Last, requester")
    _events_match(env, queues["B"], [(EV_QP_FATAL, 31, CAUSE_RESP_INVALID)], "invalid Last, responder")
    await env.finish()


# ------------------------------------------------------- error NAKs of atomics
async def atomic_nak_keeps_msn(env, build):
    """On each of three QPs one SEND (MSN 1) is followed by an atomic that fails at the responder:
    a compare-and-swap at a VA that is not a multiple of 8 (NAK 0x61), a fetch-and-add whose R_Key
    lacks the atomic right, and one that lies past its region (NAK 0x62 both). Each NAK carries the
    atomic's PSN and MSN 1, the atomic completes with status 9 or 10, and both sides raise
    QP_FATAL."""
    await env.setup()
    queues, _ = await _events_setup(env, "AB")
    target = atomic_region(env.b, 64)
    no_atomic = aligned_region(env.b, 64, rights=0x7)
    cases = ((W_CMP_SWAP, target, 4, NAK_INVALID, ST_REM_INV_REQ, CAUSE_RESP_INVALID),
             (W_FETCH_ADD, no_atomic, 0, NAK_ACCESS, ST_REM_ACCESS, CAUSE_RESP_ACCESS),
             (W_FETCH_ADD, target, 128, NAK_ACCESS, ST_REM_ACCESS, CAUSE_RESP_ACCESS))
    qps = []
    for k, (op, region, offset, _, status, _) in enumerate(cases):
        qa, qb = await env.connect(SVC_RC, 40 + 2 * k, 41 + 2 * k, mtu=MTU_CODES[1024], cqn_a=40, cqn_b=41)
        env.post_message("A", qa, SEND, 100)
        rec = post_atomic(env, "A", qa, op, region, offset, swap_add=3)
        rec.expect_status = status
        qps.append((qa, qb))
    for qa, _ in qps:
        await env.ring("A", qa)
    await env.drain(timeout_ns=DRAIN_NS)
    for (qa, qb), (op, _, offset, syndrome, _, _) in zip(qps, cases):
        check_nak(env, f"{'compare-and-swap' if op == W_CMP_SWAP else 'fetch-and-add'} at offset {offset}",
                  qa, pk.psn_add(qa.start_psn, 1), syndrome, 1)
    _events_match(env, queues["A"], [(EV_QP_FATAL, qa.qpn, CAUSE_REMOTE_NAK) for qa, _ in qps],
                  "atomic errors, requester", ordered=False)
    _events_match(env, queues["B"], [(EV_QP_FATAL, qb.qpn, case[5]) for (_, qb), case in zip(qps, cases)],
                  "atomic errors, responder", ordered=False)
    if target.read(0, 16) != bytes(16):
        env.problems.add("a failed atomic changed its target")
    await finish_reads(env)


# ------------------------------------------------------- doubled failing requests
def check_repeated_nak(env, label, qp, psn, syndrome, msn):
    """One or two NAKs at psn, because a copy that arrives before the QP enters ERR may draw the
    NAK again, and every one of them with msn."""
    naks = [(p.psn, p.aeth[0], p.aeth[1]) for p in naks_to(env, qp)]
    if not naks or any(nak != (psn, syndrome, msn) for nak in naks) or len(naks) > 2:
        env.problems.add(f"{label}: NAKs (psn, syndrome, msn) {[(hex(a), hex(b), c) for a, b, c in naks]}, "
                         f"expected one or two of ({psn:#x}, {syndrome:#x}, {msn})")
    print(f"{label}: {len(naks)} NAKs")


async def doubled_atomic_nak(env, build):
    """B's QP 59 (MTU 256 B) answers a compare-and-swap at PSN 0 and a 700 B READ at PSNs 1 to 3,
    so its MSN is 2, and A keeps one READ or atomic outstanding. A's fetch-and-add at PSN 4 aims at a VA that is not a multiple of 8, and the
    link delivers it twice, back to back. B's QP 25 takes the same three requests, but its
    fetch-and-add lacks the atomic right. Every NAK of either fetch-and-add carries PSN 4 and MSN
    2, the fetch-and-adds complete with status 9 and 10, and B raises QP_FATAL causes 5 and 4."""
    await env.setup()
    queues, _ = await _events_setup(env, "AB")
    mtu = 256
    target = atomic_region(env.b, 64)
    no_atomic = aligned_region(env.b, 64, rights=0x7)
    cases = ((58, 59, target, 4, NAK_INVALID, ST_REM_INV_REQ, CAUSE_RESP_INVALID),
             (24, 25, no_atomic, 8, NAK_ACCESS, ST_REM_ACCESS, CAUSE_RESP_ACCESS))
    qps = []
    for qpn_a, qpn_b, region, offset, _, status, _ in cases:
        qa, qb = await env.connect(SVC_RC, qpn_a, qpn_b, mtu=MTU_CODES[mtu], cqn_a=58, cqn_b=59, psn_a=0,
                                   max_rd_atomic=1)
        post_atomic(env, "A", qa, W_CMP_SWAP, target, 16 + 8 * len(qps), swap_add=5, compare=0)
        post_read(env, "A", qa, 700)
        rec = post_atomic(env, "A", qa, W_FETCH_ADD, region, offset, swap_add=3)
        rec.expect_status = status
        env.dirs["AB"].rules.append([lambda i, p, n=qpn_b: p.dest_qp == n and p.op == pk.FETCH_ADD,
                                     "duplicate", 1])
        qps.append((qa, qb))
    for qa, _ in qps:
        await env.ring("A", qa)
    await env.drain(timeout_ns=DRAIN_NS)
    if env.dirs["AB"].stats["duplicated"] != len(cases):
        env.problems.add(f"the link doubled {env.dirs['AB'].stats['duplicated']} fetch-and-adds, "
                         f"expected {len(cases)}")
    for (qa, _), case in zip(qps, cases):
        check_repeated_nak(env, f"doubled fetch-and-add of QP {case[1]}", qa, 4, case[4], 2)
    _events_match(env, queues["A"], [(EV_QP_FATAL, qa.qpn, CAUSE_REMOTE_NAK) for qa, _ in qps],
                  "doubled fetch-and-adds, requester", ordered=False)
    _events_match(env, queues["B"], [(EV_QP_FATAL, qb.qpn, case[6]) for (_, qb), case in zip(qps, cases)],
                  "doubled fetch-and-adds, responder", ordered=False)
    if target.read(0, 16) != bytes(16):
        env.problems.add("a failed fetch-and-add changed its target")
    # The model moves its QP to ERR with the NAK and drops each copy for the QP's state. B takes
    # both copies as new, because neither failed fetch-and-add moved the PSN.
    await env.expect_counter("B", "CntDupRequests", 0)
    env.counters_checked = ("CntDupRequests",)
    env.counter_groups.append(("CntRxPackets", "CntDropQpState"))
    await finish_reads(env)


async def doubled_read_nak(env, build):
    """B's QP 57 (MTU 256 B) answers a compare-and-swap at PSN 0 and a 700 B READ at PSNs 1 to 3,
    so its MSN is 2, and A keeps one READ or atomic outstanding. A's 300 B READ at PSN 4 names an R_Key that does not exist, and the link
    delivers it twice, back to back. Every NAK of that READ carries PSN 4, syndrome 0x62 and MSN
    2, the READ completes with status 10, and B raises QP_FATAL cause 4."""
    await env.setup()
    queues, _ = await _events_setup(env, "AB")
    target = atomic_region(env.b, 64)
    qa, qb = await env.connect(SVC_RC, 56, 57, mtu=MTU_CODES[256], cqn_a=56, cqn_b=57, psn_a=0,
                               max_rd_atomic=1)
    post_atomic(env, "A", qa, W_CMP_SWAP, target, 0, swap_add=5, compare=0)
    post_read(env, "A", qa, 700)
    rec = post_read(env, "A", qa, 300, rkey=ABSENT_KEY)
    rec.expect_status = ST_REM_ACCESS
    env.dirs["AB"].rules.append([lambda i, p: p.dest_qp == 57 and p.op == pk.READ_REQUEST and p.psn == 4,
                                 "duplicate", 1])
    await env.ring("A", qa)
    await env.drain(timeout_ns=DRAIN_NS)
    if env.dirs["AB"].stats["duplicated"] != 1:
        env.problems.add("the link did not double the READ with the absent R_Key")
    check_repeated_nak(env, "doubled READ with an absent R_Key", qa, 4, NAK_ACCESS, 2)
    _events_match(env, queues["A"], [(EV_QP_FATAL, qa.qpn, CAUSE_REMOTE_NAK)], "doubled READ, requester")
    _events_match(env, queues["B"], [(EV_QP_FATAL, qb.qpn, CAUSE_RESP_ACCESS)], "doubled READ, responder")
    # The model drops the copy for its QP's state, and B takes it as new, because the READ's failed
    # key check never moved the PSN
    await env.expect_counter("B", "CntDupRequests", 0)
    env.counters_checked = ("CntDupRequests",)
    env.counter_groups.append(("CntRxPackets", "CntDropQpState"))
    await finish_reads(env)


async def doubled_error_naks(env, build, mtu=256):
    """Seven RC QP pairs (A 10 to 22, B 11 to 23, MTU 256 B). Each A QP sends two to five good
    requests (SENDs, a 2-packet WRITE, a 2-packet READ, a fetch-and-add), and then one request
    that B must refuse with an error NAK, which the link delivers twice, back to back: a READ with
    an R_Key that does not exist, a READ past the end of its region, a WRITE with an R_Key that
    does not exist, a fetch-and-add at a VA that is not a multiple of 8, a fetch-and-add with an R_Key
    that does not exist, a SEND longer than its receive buffer, and a SEND whose receive buffer's
    L_Key does not exist. A SEND with no receive posted draws an RNR NAK, not an error NAK, so it
    is not among them. Every NAK that B sends (one, or two when the copy arrives before the QP
    has entered ERR) carries the failed request's PSN, its syndrome and the MSN of the good
    requests alone. Every ACK, READ response and atomic ACK carries the MSN of the good messages
    up to its PSN, also when it answers the copy as a duplicate. A's failed WQEs complete with
    the NAK's status and both sides raise QP_FATAL."""
    await env.setup()
    queues, _ = await _events_setup(env, "AB", log_size=5)
    target = atomic_region(env.b, 128)
    short = env.b.reg_mr(128)

    def bad_read(qa):
        return post_read(env, "A", qa, 300, rkey=ABSENT_KEY)

    def read_past_end(qa):
        return post_read(env, "A", qa, 200, source=short, data=bytes(200))

    def bad_write(qa):
        rec = env.post_message("A", qa, WRITE, 200, dst_mr=dataclasses.replace(env.b.reg_mr(200), key=ABSENT_KEY))
        rec.may_be_lost = True
        return rec

    def misaligned_atomic(qa):
        return post_atomic(env, "A", qa, W_FETCH_ADD, target, 4, swap_add=7)

    def bad_key_atomic(qa):
        return post_atomic(env, "A", qa, W_FETCH_ADD, target, 8, swap_add=7, rkey=ABSENT_KEY)

    def send_too_long(qa):
        rec = env.post_message("A", qa, SEND, 200, recv_size=100)
        rec.expect_recv_status = ST_LOC_LEN
        return rec

    def send_bad_lkey(qa):
        rec = env.post_message("A", qa, SEND, 100, post_recv=False)
        qb = env.b.qps[qa.peer]
        env.b.post_recv(qb, dataclasses.replace(env.b.reg_mr(128), key=ABSENT_KEY), 0, 128)
        rec.expect_recv_status = ST_LOC_PROT
        return rec

    cases = ((bad_read, NAK_ACCESS, ST_REM_ACCESS, CAUSE_RESP_ACCESS),
             (read_past_end, NAK_ACCESS, ST_REM_ACCESS, CAUSE_RESP_ACCESS),
             (bad_write, NAK_ACCESS, ST_REM_ACCESS, CAUSE_RESP_ACCESS),
             (misaligned_atomic, NAK_INVALID, ST_REM_INV_REQ, CAUSE_RESP_INVALID),
             (bad_key_atomic, NAK_ACCESS, ST_REM_ACCESS, CAUSE_RESP_ACCESS),
             (send_too_long, NAK_INVALID, ST_REM_INV_REQ, CAUSE_LOCAL_LEN),
             (send_bad_lkey, NAK_REMOTE_OP, ST_REM_OP, CAUSE_LOCAL_PROT))
    goods = (lambda qa: env.post_message("A", qa, SEND, 100),
             lambda qa: env.post_message("A", qa, WRITE, 300),
             lambda qa: post_read(env, "A", qa, 300),
             lambda qa: post_atomic(env, "A", qa, W_FETCH_ADD, target, 16 + 4 * (qa.qpn - 10), swap_add=1),
             lambda qa: env.post_message("A", qa, SEND, 40))
    runs = []
    for k, (make_bad, syndrome, status, cause) in enumerate(cases):
        qa, qb = await env.connect(SVC_RC, 10 + 2 * k, 11 + 2 * k, mtu=MTU_CODES[mtu], cqn_a=10, cqn_b=11,
                                   max_rd_atomic=1)
        good = [goods[j % len(goods)](qa) for j in range(k, k + 2 + k % 4)]
        spans = [(e.first_psn, pk.psn_add(e.first_psn, e.span - 1)) for e in qa.ledger]
        rec = make_bad(qa)
        rec.expect_status = status
        bad_psn = qa.ledger[-1].first_psn
        env.dirs["AB"].rules.append([lambda i, p, n=qb.qpn, psn=bad_psn: p.dest_qp == n and p.psn == psn,
                                     "duplicate", 1])
        runs.append((qa, qb, make_bad.__name__, len(good), spans, bad_psn, syndrome, cause))
    for qa, *_ in runs:
        await env.ring("A", qa)
    # every READ and atomic waits for the one before it, at several host reads each
    await env.drain(timeout_ns=10 * DRAIN_NS)
    if env.dirs["AB"].stats["duplicated"] != len(cases):
        env.problems.add(f"the link doubled {env.dirs['AB'].stats['duplicated']} requests, expected {len(cases)}")
    for qa, qb, label, count, spans, bad_psn, syndrome, _ in runs:
        check_error_nak_msns(env, f"{label} (QP {qb.qpn})", qa, count, spans, bad_psn, syndrome)
    _events_match(env, queues["A"], [(EV_QP_FATAL, run[0].qpn, CAUSE_REMOTE_NAK) for run in runs],
                  "doubled error NAKs, requester", ordered=False)
    _events_match(env, queues["B"], [(EV_QP_FATAL, run[1].qpn, run[7]) for run in runs],
                  "doubled error NAKs, responder", ordered=False)
    if target.read(0, 16) != bytes(16):
        env.problems.add("a failed fetch-and-add changed its target")
    # The model moves each QP to ERR with its NAK and drops the copy for the QP's state. The
    # engine may take the copy as new or as a duplicate before its QP has moved.
    env.counters_checked = ("CntDupRequests",)
    env.counter_groups.append(("CntRxPackets", "CntDropQpState"))
    await finish_reads(env)


def check_error_nak_msns(env, label, qa, good, spans, bad_psn, syndrome):
    """Answers of B to qa, whose first good messages own the PSN ranges spans and whose request at
    bad_psn drew an error NAK. An ACK at psn carries the count of good messages that end at or
    before it, a READ response or atomic ACK that of the good messages that start at or before it,
    and every NAK, which must be at bad_psn with syndrome, the count of all good messages. A copy
    may draw the same NAK again and nothing else, so an RNR NAK is reported too."""
    base = spans[0][0]
    naks = []
    for e in env.events:
        p = e.packet
        if e.direction != "BA" or p is None or p.dest_qp != qa.qpn or p.aeth is None or e.action == "inject":
            continue
        offset = pk.psn_diff(p.psn, base)
        if p.op == pk.ACKNOWLEDGE and p.aeth[0] >> 5 != pk.AETH_ACK:
            naks.append(p)
            expected = good
        elif p.op == pk.ACKNOWLEDGE:
            expected = sum(1 for _, last in spans if pk.psn_diff(last, base) <= offset)
        else:
            expected = sum(1 for first, _ in spans if pk.psn_diff(first, base) <= offset)
        if p.aeth[1] != expected:
            env.problems.add(f"{label}: opcode {p.opcode:#x} psn {p.psn:#x} syndrome {p.aeth[0]:#x} carries MSN "
                             f"{p.aeth[1]}, expected {expected}")
    shown = [(hex(p.psn), hex(p.aeth[0])) for p in naks]
    if not naks or len(naks) > 2 or any((p.psn, p.aeth[0]) != (bad_psn, syndrome) for p in naks):
        env.problems.add(f"{label}: NAKs (psn, syndrome) {shown}, expected one or two of ({bad_psn:#x}, "
                         f"{syndrome:#x})")
    print(f"{label}: {len(naks)} NAKs {shown}, MSN {good}")


# ------------------------------------------------------------ CREATE_QP fields
async def create_qp_clears_run_time_fields(env, build):
    """CREATE_QP with a parameter block whose msn is 0x5A5A5A and whose resp_res_tail is 11. The
    first SEND is acknowledged with MSN 1, and the READ behind it takes responder resource slot 0
    of its QP and is answered with MSN 2."""
    await env.setup()
    stale = dict(resp=dict(msn=0x5A5A5A), common=dict(resp_res_tail=11))
    qa, qb = await env.connect(SVC_RC, 50, 51, mtu=MTU_CODES[1024], cqn_a=50, cqn_b=51, stale=stale)
    resources = build.get("RESP_RESOURCES", 16)
    host = env.sides["B"].host
    ring = env.b.resp_ring_base
    host.watched.append((ring, ring + 32 * 16 * build.get("MAX_QPS", 65536)))
    env.post_message("A", qa, SEND, 100)
    await env.ring("A", qa)
    await env.drain(timeout_ns=DRAIN_NS)
    post_read(env, "A", qa, 300)
    await env.ring("A", qa, rq=False)
    await env.drain(timeout_ns=DRAIN_NS)
    answers = [(p.op, p.psn, p.aeth[1]) for p in (e.packet for e in responses(env, qa)) if p.aeth]
    want = [(pk.ACKNOWLEDGE, qa.start_psn, 1), (pk.READ_RESP_ONLY, pk.psn_add(qa.start_psn, 1), 2)]
    if answers != want:
        env.problems.add(f"answers (opcode, psn, msn) {answers}, expected {want}")
    slots = sorted({(a - ring) // 32 - 51 * resources for _, a, _, _ in host.watch_log if a >= ring})
    if slots != [0]:
        env.problems.add(f"the READ wrote responder resource slots {slots} of QP 51, expected slot 0")
    await finish_reads(env)


# ------------------------------------------------------------ QP_LIMIT lowered
async def qp_limit_lowered_and_restored(env, build, delays=(0, 100, 200)):
    """An RC QP n sends one SEND, and 0 to 200 cycles after its CQE is written QP_LIMIT is set to
    n. 3,000 cycles later it goes back to MAX_QPS, and a SEND posted then is sent and completes.
    Each delay has a QP of its own, above the QPs of the earlier delays."""
    await env.setup()
    max_qps = build.get("MAX_QPS", 65536)
    host = env.sides["A"].host
    for k, delay in enumerate(delays):
        qa, _ = await env.connect(SVC_RC, 20 + k, 40 + k, mtu=MTU_CODES[1024], cqn_a=20 + k, cqn_b=40)
        ring = (qa.cq.base, qa.cq.base + 32 * qa.cq.size)
        host.watched.append(ring)
        env.post_message("A", qa, SEND, 200)
        await env.ring("A", qa)
        if not await wait_until(env, lambda: any(ring[0] <= a < ring[1] for _, a, _, _ in host.watch_log),
                                20_000.0, 3.0):
            env.problems.add(f"QP {qa.qpn}: no CQE for the first SEND")
        await env.sim.cycles(delay)
        await env.a.dev.reg_write(P.RegQpLimit, qa.qpn)
        await env.sim.cycles(3000)
        await env.a.dev.reg_write(P.RegQpLimit, max_qps)
        env.post_message("A", qa, SEND, 300)
        await env.ring("A", qa)
        await env.drain(timeout_ns=20_000.0)
        sent = len(requests_of(env, qa))
        if sent != 2:
            env.problems.add(f"QP {qa.qpn}, QP_LIMIT lowered {delay} cycles after the CQE: {sent} SENDs left, "
                             "expected 2")
    await env.finish()


# ------------------------------------------------------------ failed DEREG_MR
def key_state(driver, mr):
    entry = driver.key_base + 64 * (mr.key >> 8)
    return S_KEY.unpack(S_KEY.from_bytes(bytes(driver.mem.read(entry, 64))))["state"]


async def dereg_failed_key_write(env, build):
    """A DEREG_MR whose key entry write the host answers with SLVERR ends with status 0x11 and
    changes nothing, for a region whose key a SEND has just used and for one never used. A SEND
    from each region then completes with status 0, a second DEREG_MR succeeds, and only then does
    the host entry read invalid."""
    await env.setup()
    qa, _ = await env.connect(SVC_RC, 60, 61, mtu=MTU_CODES[1024], cqn_a=60, cqn_b=61)
    used, unused = env.a.reg_mr(2048), env.a.reg_mr(2048)
    env.post_message("A", qa, SEND, 1000, src_mr=used)
    await env.ring("A", qa)
    await env.drain(timeout_ns=DRAIN_NS)
    for mr in (used, unused):
        entry = env.a.key_base + 64 * (mr.key >> 8)
        failing = (entry + 3, entry + 7)
        fail_host(env, "A", writes=[failing])
        status = await env.a.command(P.CmdDeregMr, mr.key, expect=None)
        env.sides["A"].host.write_errors.remove(failing)
        env.sides["A"].model.write_errors.remove(failing)
        if status != CMD_BAD_OBJECT or key_state(env.a, mr) != 1:
            env.problems.add(f"DEREG_MR of key {mr.key:#x} with a failed key entry write ended with {status:#x} "
                             f"and left host state {key_state(env.a, mr)}, expected 0x11 and 1")

    for mr in (used, unused):
        env.post_message("A", qa, SEND, 1000, src_mr=mr, src_offset=500)
    await env.ring("A", qa)
    await env.drain(timeout_ns=DRAIN_NS)
    got = statuses(qa.cq, qa.qpn)
    if got != [(k, ST_OK) for k in range(3)]:
        env.problems.add(f"send CQEs (index, status) {got}, expected the SENDs from both regions to succeed")
    for mr in (used, unused):
        status = await env.a.command(P.CmdDeregMr, mr.key, expect=None)
        if status != CMD_OK or key_state(env.a, mr) != 2:
            env.problems.add(f"the second DEREG_MR of key {mr.key:#x} ended with {status:#x} and left host state "
                             f"{key_state(env.a, mr)}, expected 0x02 and 2")
    await env.expect_counter("A", "CntHostErrors", 2)
    await env.finish()


# ------------------------------------------------------- event writes on AXI
async def event_writes_on_completion_ids(env, build):
    """A COMPLETION event of an armed CQ and the QP_FATAL events of a WRITE with a bad R_Key, on
    both engines. Every CQE, event entry and MSI is written on an AXI ID from 16 to 31."""
    await env.setup()
    queues, monitors = await _events_setup(env, "AB")
    qa, qb = await env.connect(SVC_RC, 10, 11, mtu=MTU_CODES[1024], cqn_a=10, cqn_b=11)
    await queues["B"].arm(11, ARM_ANY)
    env.post_message("A", qa, SEND, 200)
    await env.ring("A", qa)
    await env.drain(timeout_ns=DRAIN_NS)
    bad = env.post_message("A", qa, WRITE, 100, dst_mr=dataclasses.replace(env.b.reg_mr(100), key=ABSENT_KEY))
    bad.expect_status, bad.may_be_lost = ST_REM_ACCESS, True
    await env.ring("A", qa)
    await env.drain(timeout_ns=DRAIN_NS)
    _events_match(env, queues["A"], [(EV_QP_FATAL, 10, CAUSE_REMOTE_NAK)], "requester")
    _events_match(env, queues["B"], [(EV_COMPLETION, 11, 0), (EV_QP_FATAL, 11, CAUSE_RESP_ACCESS)], "responder")
    for side, monitor in monitors.items():
        queue = queues[side]
        driver = queue.driver
        ranges = {"CQE": list(_cq_ranges(driver).values()), "event entry": [(queue.base, queue.base + 16 * 1024)],
                  "MSI": [(queue.msi_addr & ~0x3F, (queue.msi_addr & ~0x3F) + 64)]}
        for kind, where in ranges.items():
            writes = monitor.within(where)
            if not writes:
                env.problems.add(f"{side}: no {kind} write seen")
            wrong = sorted({w["id"] for w in writes if w["id"] not in AXI_ID_COMPLETION})
            if wrong:
                env.problems.add(f"{side}: {kind} writes on AXI IDs {wrong}, expected 16 to 31")
        check_event_writes(env, monitor, queue, _cq_ranges(driver))
    await env.finish()


# --------------------------------------------------- MSI behind its entry's B
async def msi_waits_for_entry_b(env, build, retry=1, code=2):
    """The host answers writes on AXI IDs 16 to 31 about 150 cycles after their data and those on
    IDs 0 to 15 about 250 cycles after, and MSI_EN is set. An RC QP exhausts its retries with two
    WQEs behind the failing one, so QP_FATAL cause 2 is raised, and then a CQ of four entries
    overflows, raising CQ_ERROR and QP_FATAL cause 6 on the same queue. Each MSI is issued after
    the B response of every entry it follows, and no MSI is issued without an entry that no
    earlier MSI covered."""
    await env.setup()
    queues, monitors = await _events_setup(env, "A")
    qa, _ = await env.connect(SVC_RC, 12, 13, mtu=MTU_CODES[1024], cqn_a=12, cqn_b=13, timeout=code,
                              retry=retry)
    env.dirs["AB"].rules.append([lambda i, p: p.dest_qp == 13, "drop", 1000])
    for k in range(3):
        rec = env.post_message("A", qa, (WRITE, SEND, WRITE)[k], 300, post_recv=False)
        expect_error(env, rec, 12 if k == 0 else ST_FLUSH, qpn=12)
    await env.ring("A", qa, rq=False)
    limit = (retry + 3) * 2 * ack_timeout_ns(env, code)
    await wait_until(env, lambda: sum(e.packet.psn == qa.start_psn for e in requests_of(env, qa)) > retry, limit)
    await env.sim.sleep(ack_timeout_ns(env, code) + 2 * tick_ns(env))
    env.sides["A"].model.timeout(qa.qpn)
    await env.drain(timeout_ns=limit)
    _events_match(env, queues["A"], [(EV_QP_FATAL, 12, CAUSE_RETRY)], "retries exhausted")

    small = await env.a.create_cq(14, 2)
    qo, _ = await env.connect(SVC_RC, 14, 15, mtu=MTU_CODES[1024], cqn_a=14, cqn_b=13)
    for k in range(6):
        env.post_message("A", qo, WRITE, 64 + k)
    await env.ring("A", qo, rq=False)
    # software never polls the small CQ, and the model judges its CQEs
    env.a.cqs.pop(14)
    env.a.qps.pop(14)
    env.intent.messages[("A", 14)] = []
    model = env.sides["A"].model
    raised = len(model.events)
    await wait_until(env, lambda: len(model.events) >= raised + 2, 40_000.0, 500.0)
    await env.sim.sleep(5_000.0)
    _events_match(env, queues["A"], [(EV_CQ_ERROR, 14, 0), (EV_QP_FATAL, 14, CAUSE_CQ_OVERFLOW)], "CQ overflow")
    env.a.cqs[14] = small
    queue = queues["A"]
    line = queue.msi_addr & ~0x3F
    for write in monitors["A"].within([(queue.base, queue.base + 16 * 1024), (line, line + 64)]):
        kind = "MSI" if write["addr"] == line else "entry"
        print(f"{kind} AW {write['aw']:.0f} ns, B {write['b']} ns, ID {write['id']}")
    check_event_writes(env, monitors["A"], queue, _cq_ranges(env.a))
    env.a.cqs.pop(14)
    await env.finish(check_model=False)


# ------------------------------------------------- MSI registers at issue time
async def _completion_entry(env, queue, qa, cqn, limit_cycles=20_000):
    """Arm cqn, send one SEND to it, and return once the COMPLETION entry's AW has been seen."""
    await queue.arm(cqn, ARM_ANY)
    env.post_message("A", qa, SEND, 64)
    await env.ring("A", qa)
    return await next_write(env, "B", queue.base, queue.base + (EVENT_BYTES << queue.log_size), limit_cycles)


async def msi_registers_at_issue(env, build):
    """Event queue 1 of B, with MSI_EN, and host writes answered 120 cycles after their data. A
    COMPLETION entry is written for an armed CQ of queue 1, and as soon as its AW is seen software
    clears MSI_EN: no MSI may follow. Then, with MSI_EN set again, software changes MSI_DATA as
    soon as the next entry's AW is seen: the MSI carries the new value."""
    await env.setup()
    queue = EventQueue(env, "B", 4, msi=True, eqn=1)
    await queue.start()
    monitor = WriteMonitor(env, "B")
    host = env.sides["B"].host
    host.watched += [(queue.msi_addr, queue.msi_addr + 4), (queue.base, queue.base + (EVENT_BYTES << 4))]
    # the shadow writes its MSI when it raises the event, which is earlier than the engine may
    env.memory_exempt["B"] = [(queue.msi_addr, 4)]
    await env.b.create_cq(17, 6, eqn=1)
    qa, qb = await env.connect(SVC_RC, 16, 17, mtu=MTU_CODES[1024], cqn_a=16, cqn_b=17)
    control = queue.reg(REG_EQ_CTRL)

    since = env.sim.now()
    if await _completion_entry(env, queue, qa, 17) is None:
        env.problems.add("no COMPLETION entry for the first SEND")
    await env.b.dev.reg_write(control, queue.log_size | (1 << 8))
    cleared_at = env.sim.now()
    readback = await env.b.dev.reg_read(control)
    await env.drain(timeout_ns=DRAIN_NS)
    await env.sim.sleep(2_000.0)
    line = (queue.msi_addr & ~0x3F, (queue.msi_addr & ~0x3F) + 64)
    msis = monitor.within([line], since)
    if readback & MSI_EN or msis:
        env.problems.add(f"MSI_EN cleared at {cleared_at:.0f} ns (EQ_CTRL reads {readback:#x}), yet MSIs were "
                         f"issued at {[round(m['aw']) for m in msis]} ns")

    await queue.control(True, True)
    since = env.sim.now()
    new_data = queue.msi_data ^ 0x5A5A
    if await _completion_entry(env, queue, qa, 17) is None:
        env.problems.add("no COMPLETION entry for the second SEND")
    await env.b.dev.reg_write(queue.reg(REG_MSI_DATA), new_data)
    changed_at = env.sim.now()
    await env.drain(timeout_ns=DRAIN_NS)
    await env.sim.sleep(2_000.0)
    msis = monitor.within([line], since)
    data = [int.from_bytes(d[:4], "little") for t, a, n, d in host.watch_log if t >= since and a == queue.msi_addr]
    if len(msis) != 1 or data != [new_data]:
        env.problems.add(f"MSI_DATA changed to {new_data:#x} at {changed_at:.0f} ns, then {len(msis)} MSIs at "
                         f"{[round(m['aw']) for m in msis]} ns wrote {[hex(d) for d in data]}")
    elif msis[0]["aw"] < changed_at:
        env.problems.add(f"the MSI was issued at {msis[0]['aw']:.0f} ns, before MSI_DATA changed, so the case "
                         "was not met")
    entries = monitor.within([(queue.base, queue.base + (EVENT_BYTES << 4))])
    if any(w["b"] is not None and w["b"] <= changed_at for w in entries[-1:]):
        env.problems.add("the entry's B came before MSI_DATA changed, so the case was not met")
    await env.finish()


async def msi_registers_swept(env, build, cycle_ns=3.0):
    """Event queue 1 of B, with MSI_EN, host writes answered 120 cycles after their data and host
    reads in 150 ns. RC QP 0x31 of B has its receive CQ armed on queue 1. A sends eight 4,096 B
    WRITEs on QP 0x36, and once their placement has started a 16 B SEND on QP 0x31, so placement
    writes are in flight while the COMPLETION entry waits for its B and the MSI for those writes.
    Software clears MSI_EN 0 to 312 cycles after the entry's AW, one try each 12 cycles, and sets it
    again after each try. Then it changes MSI_DATA instead. No MSI is issued after the write that
    cleared MSI_EN is answered, an MSI issued after the MSI_DATA write is answered carries the new
    value, and one issued before the write started carries the old one."""
    await env.setup()
    queue = EventQueue(env, "B", 6, msi=True, eqn=1)
    await queue.start()
    monitor = WriteMonitor(env, "B")
    host = env.sides["B"].host
    eq_range = (queue.base, queue.base + (EVENT_BYTES << queue.log_size))
    host.watched += [(queue.msi_addr, queue.msi_addr + 4), eq_range]
    # the shadow writes its MSI when it raises the event, which is earlier than the engine may
    env.memory_exempt["B"] = [(queue.msi_addr, 4)]
    await env.b.create_cq(0x31, 7, eqn=1)
    qa, _ = await env.connect(SVC_RC, 0x30, 0x31, mtu=MTU_CODES[1024], cqn_a=0x30, cqn_b=0x31)
    qw, _ = await env.connect(SVC_RC, 0x35, 0x36, mtu=MTU_CODES[1024], cqn_a=0x35, cqn_b=0x36)
    control = queue.reg(REG_EQ_CTRL)
    line = (queue.msi_addr & ~0x3F, (queue.msi_addr & ~0x3F) + 64)
    outcomes = {}

    for kind in ("MSI_EN", "MSI_DATA"):
        for offset in range(0, 313, 12):
            label = f"{kind} written {offset} cycles after the entry's AW"
            since = env.sim.now()
            await queue.arm(0x31, ARM_ANY)
            for _ in range(8):
                env.post_message("A", qw, WRITE, 4096)
            await env.ring("A", qw)
            # The SEND goes once the WRITEs' placement has started, so that its entry and MSI meet
            # placement writes still waiting for their B
            while not any(w["id"] < 16 for w in monitor.writes if w["aw"] >= since):
                await env.sim.sleep(30.0)
            env.post_message("A", qa, SEND, 16)
            await env.ring("A", qa)
            if await next_write(env, "B", *eq_range, 20_000) is None:
                env.problems.add(f"{label}: no COMPLETION entry")
                continue
            await env.sim.sleep(offset * cycle_ns)
            old_data, new_data = queue.msi_data, queue.msi_data ^ 0x00770000
            started = env.sim.now()
            if kind == "MSI_EN":
                await env.b.dev.reg_write(control, queue.log_size | EQ_EN)
            else:
                await env.b.dev.reg_write(queue.reg(REG_MSI_DATA), new_data)
                queue.msi_data = new_data
            answered = env.sim.now()
            await env.drain(timeout_ns=DRAIN_NS)
            await env.sim.sleep(2_000.0)

            entries = queue.poll()
            await queue.consume()
            if event_keys(entries) != [(EV_COMPLETION, 0x31, 0)]:
                env.problems.add(f"{label}: entries {event_keys(entries)}")
            msis = monitor.within([line], since)
            data = [int.from_bytes(d[:4], "little") for t, a, n, d in host.watch_log
                    if t >= since and a == queue.msi_addr]
            if len(msis) > 1 or len(data) != len(msis):
                env.problems.add(f"{label}: {len(msis)} MSI AWs and {len(data)} MSI data beats")
                continue
            for msi, value in zip(msis, data):
                if kind == "MSI_EN" and msi["aw"] > answered:
                    env.problems.add(f"{label}: MSI issued at {msi['aw']:.0f} ns, after MSI_EN was cleared at "
                                     f"{answered:.0f} ns")
                elif msi["aw"] > answered and value != new_data:
                    env.problems.add(f"{label}: MSI issued at {msi['aw']:.0f} ns wrote {value:#x}, after MSI_DATA "
                                     f"became {new_data:#x} at {answered:.0f} ns")
                elif msi["aw"] < started and value != old_data:
                    env.problems.add(f"{label}: MSI issued at {msi['aw']:.0f} ns wrote {value:#x}, expected "
                                     f"{old_data:#x}")
                writes = monitor.within([eq_range], since)
                early = [e for e in writes if e["aw"] < msi["aw"] and (e["b"] is None or e["b"] >= msi["aw"])]
                if early:
                    env.problems.add(f"{label}: MSI issued at {msi['aw']:.0f} ns before the B of its entry")
            if not msis:
                outcomes.setdefault(kind, set()).add("no MSI")
            elif msis[0]["aw"] < started:
                outcomes.setdefault(kind, set()).add("MSI before the write")
            elif msis[0]["aw"] > answered:
                outcomes.setdefault(kind, set()).add("MSI after the write")
            if kind == "MSI_EN":
                await queue.control(True, True)
    # Both orders must occur, or the sweep missed the time the MSI is held
    wanted = {"MSI_EN": {"MSI before the write", "no MSI"},
              "MSI_DATA": {"MSI before the write", "MSI after the write"}}
    for kind, want in wanted.items():
        if not want <= outcomes.get(kind, set()):
            env.problems.add(f"{kind}: the tries gave {sorted(outcomes.get(kind, set()))}, expected {sorted(want)}")
    await env.finish()


# ------------------------------------------------ flushes behind access errors
async def flushes_after_access_errors(env, build, qps=14):
    """Fourteen RC QPs on B with four receive WQEs each and host reads of 300 to 400 cycles. A sends
    each a 6,000 B READ, and once every READ request has left, QPs 2, 6, 10 and 14 a WRITE whose
    R_Key does not exist, and QPs 4, 8 and 12 a fetch-and-add and a 64 B SEND. Each WRITE draws NAK
    0x62 at its PSN with MSN 1, and its QP raises QP_FATAL cause 4 and flushes its four receive
    WQEs. A later MODIFY_QP
    of QP 1 to ERR flushes its four receive WQEs too."""
    await env.setup()
    queues, _ = await _events_setup(env, "AB", log_size=5)
    target = atomic_region(env.b, 8 * qps)
    # A's QPs sit above B's, below MAX_QPS on the minimum build
    base = 100 if build.get("MAX_QPS", 65536) > 128 else 20
    pairs = {}
    for n in range(1, qps + 1):
        pairs[n] = await env.connect(SVC_RC, base + n, n, cqn_a=base, cqn_b=base + 1,
                                     max_rd_atomic=min(4, build.get("RESP_RESOURCES", 16)))
    failing = [2, 6, 10, 14]
    for qa, qb in pairs.values():
        post_read(env, "A", qa, 6000)
        post_receives(env.b, qb, 4)
        await env.b.ring_rq(qb)
    for qa, _ in pairs.values():
        await env.a.ring_sq(qa)
    await wait_until(env, lambda: all(requests_of(env, qa) for qa, _ in pairs.values()), 20_000.0, 100.0)
    for n, (qa, qb) in pairs.items():
        if n in failing:
            bad = env.post_message("A", qa, WRITE, 200, dst_mr=dataclasses.replace(env.b.reg_mr(200),
                                                                                   key=ABSENT_KEY))
            bad.expect_status, bad.may_be_lost = ST_REM_ACCESS, True
        elif n % 4 == 0:
            post_atomic(env, "A", qa, W_FETCH_ADD, target, 8 * n, swap_add=n)
            env.post_message("A", qa, SEND, 64, post_recv=False)
    for qa, _ in pairs.values():
        await env.a.ring_sq(qa)
    victims = [pairs[n][1] for n in failing]
    flushed = lambda polled: sum(1 for c in polled if c["status"] == ST_FLUSH) >= 4 * len(victims)  # noqa: E731
    await poll_until(env, env.b, victims[0].rcq, flushed, 60_000.0)
    for qb in victims:
        check_recv_flush(env, "WRITE with an absent R_Key", qb, range(4))
    await env.drain(timeout_ns=DRAIN_NS)
    for n in failing:
        qa = pairs[n][0]
        writes = [e.packet.psn for e in requests_of(env, qa) if e.packet.op == pk.WRITE_ONLY]
        if writes:
            check_nak(env, f"QP {n}, WRITE with an absent R_Key", qa, writes[0], NAK_ACCESS, 1)
    _events_match(env, queues["A"], [(EV_QP_FATAL, base + n, CAUSE_REMOTE_NAK) for n in failing],
                  "absent R_Keys, requester", ordered=False)
    _events_match(env, queues["B"], [(EV_QP_FATAL, n, CAUSE_RESP_ACCESS) for n in failing],
                  "absent R_Keys, responder", ordered=False)

    later = pairs[1][1]
    await env.b.modify_qp(later, ERR)
    await poll_until(env, env.b, later.rcq, lambda polled: len(cqes_of(later.rcq, 1, True)) >= 4, 20_000.0)
    check_recv_flush(env, "MODIFY_QP to ERR", later, range(4))
    forget_peer(env, "B", victims + [later])
    env.counter_groups.append(("CntRxPackets", "CntDropQpState"))
    await finish_reads(env)


# ------------------------------------------------ answers across a rewind
def check_answer_order(env, qa):
    """Every ACK and NAK to qa leaves after the READ responses at earlier PSNs, and ACKs leave in
    PSN order."""
    start = qa.start_psn
    read_ops = (pk.READ_RESP_FIRST, pk.READ_RESP_MIDDLE, pk.READ_RESP_LAST, pk.READ_RESP_ONLY)
    seen = [e.packet for e in sorted(responses(env, qa), key=lambda e: e.left_ns)]
    last_ack = None
    for k, p in enumerate(seen):
        if p.op != pk.ACKNOWLEDGE:
            continue
        offset = pk.psn_diff(p.psn, start)
        later = [q.psn for q in seen[k + 1:] if q.op in read_ops and pk.psn_diff(q.psn, start) < offset]
        if later:
            env.problems.add(f"ACK psn {p.psn:#x} msn {p.aeth[1]} left before the READ response at psn {later[0]:#x}")
            return
        if last_ack is not None and offset < last_ack[0]:
            env.problems.add(f"ACK psn {p.psn:#x} msn {p.aeth[1]} left after the ACK at psn "
                             f"{pk.psn_add(start, last_ack[0]):#x} msn {last_ack[1]}")
            return
        last_ack = (offset, p.aeth[1])


async def acks_in_order_across_rewind(env, build, offsets=(-1500.0, -300.0, 300.0),
                                      read_latency_ns=6000.0):
    """B's QP 64 (MTU 2,048 B) takes from A one-packet READs, the first round at PSNs 0xFFFFEF and
    0xFFFFF0, a WRITE with immediate behind them and a SEND with SE. B's host reads take 6 us, so
    the READ responses wait. Meanwhile B's own two WRITEs of the round are lost on the link, and
    once A's READs and WRITE have reached B the test puts a sequence-error NAK on the link, which
    rewinds B's requester. Each round rings A's SEND at another offset from the NAK. Every ACK must
    leave after the READ responses at earlier PSNs, and the ACKs in PSN order."""
    await env.setup()
    mtu = 2048
    qa, qb = await env.connect(SVC_RC, 65, 64, mtu=MTU_CODES[mtu], cqn_a=64, cqn_b=64, psn_a=0xFFFFEF)
    env.sides["B"].ram_read.latency_ns = read_latency_ns
    sent = 0
    for r, offset in enumerate(offsets):
        env.dirs["BA"].rules.append([lambda i, p: p.dest_qp == 65 and p.op not in pk.RESPONSE_OPS, "drop", 2])
        for _ in range(2):
            env.post_message("B", qb, WRITE, 2000)
        await env.ring("B", qb, rq=False)
        if not await wait_until(env, lambda: env.dirs["BA"].stats["dropped"] == 2 * (r + 1), 40_000.0, 100.0):
            env.problems.add(f"round {r}: B's two WRITEs never left")

        post_read(env, "A", qa, 2000)
        post_read(env, "A", qa, 2000)
        env.post_message("A", qa, WRITE_IMM, 64)
        await env.ring("A", qa)
        sent += 3
        if not await wait_until(env, lambda: len(requests_of(env, qa)) >= sent, 20_000.0, 30.0):
            env.problems.add(f"round {r}: A's READs and WRITE never left")
        await env.sim.sleep(1_000.0)
        nak = pk.Packet(opcode=pk.RC | pk.ACKNOWLEDGE, psn=pk.psn_add(qb.start_psn, 2 * r), dest_qp=64,
                        aeth=(pk.AETH_NAK << 5 | pk.NAK_PSN_SEQ, 0), dlid=env.b.lid, slid=env.a.lid, pkey=0xFFFF)
        if offset >= 0:
            env.inject("AB", nak)
            await env.sim.sleep(offset)
        env.post_message("A", qa, SEND, 64, inline=True, solicited=True)
        await env.ring("A", qa)
        sent += 1
        if offset < 0:
            await env.sim.sleep(-offset)
            env.inject("AB", nak)
        await env.drain(timeout_ns=DRAIN_NS)
    rewinds = await env.b.counter("CntRewinds")
    if rewinds != len(offsets):
        env.problems.add(f"B's requester rewound {rewinds} times on {len(offsets)} sequence NAKs")
    check_answer_order(env, qa)
    await finish_reads(env, counters=False)


# ------------------------------------------------- error NAK under load
async def access_nak_under_load(env, build, qps=16, rounds=2):
    """Sixteen RC QPs of B (48 to 63) take READs, WRITEs, SENDs and fetch-and-adds from A. QP 54 takes
    four 2-packet SENDs from PSN 0, then a WRITE Only at PSN 8 whose R_Key does not exist, with no
    READ of its own pending. B answers NAK 0x62 at PSN 8 with MSN 4 before its QP enters ERR, A's
    WRITE completes with status 10, and the two sides raise QP_FATAL causes 1 and 4. Each other QP
    takes `rounds` rounds of one of each."""
    await env.setup()
    queues, _ = await _events_setup(env, "AB", log_size=5)
    mtu = 1024
    target = atomic_region(env.b, 8 * qps)
    victim = None
    pairs = []
    for k in range(qps):
        qa, qb = await env.connect(SVC_RC, 16 + k, 48 + k, mtu=MTU_CODES[mtu], cqn_a=1, cqn_b=2,
                                   psn_a=0 if 48 + k == 54 else None, timeout=5, retry=1, max_rd_atomic=1)
        pairs.append((qa, qb))
        if qb.qpn == 54:
            victim = qa
    for qa, qb in pairs:
        if qa is victim:
            for _ in range(4):
                env.post_message("A", qa, SEND, 2 * mtu - 100)
            bad = env.post_message("A", qa, WRITE, 200, dst_mr=dataclasses.replace(env.b.reg_mr(200),
                                                                                   key=ABSENT_KEY))
            bad.expect_status, bad.may_be_lost = ST_REM_ACCESS, True
            continue
        for j in range(rounds):
            post_read(env, "A", qa, 3000 + 100 * j)
            env.post_message("A", qa, WRITE, 2500)
            env.post_message("A", qa, SEND, 1500)
            post_atomic(env, "A", qa, W_FETCH_ADD, target, 8 * (qa.qpn - 16), swap_add=1)
    for qa, _ in pairs:
        await env.ring("A", qa)
    await env.drain(timeout_ns=175_000.0 * rounds)
    check_nak(env, "WRITE with an absent R_Key under load", victim, 8, NAK_ACCESS, 4)
    _events_match(env, queues["A"], [(EV_QP_FATAL, victim.qpn, CAUSE_REMOTE_NAK)], "access error, requester")
    _events_match(env, queues["B"], [(EV_QP_FATAL, 54, CAUSE_RESP_ACCESS)], "access error, responder")
    env.counter_groups.append(("CntRxPackets", "CntDropQpState"))
    await finish_reads(env)


async def access_nak_three_rounds(env, build):
    """The same with three rounds of traffic on the other QPs."""
    await access_nak_under_load(env, build, rounds=3)


SCENARIOS_RESPONDER = {
    "send_last_over_mtu": (send_last_over_mtu, {}),
    "atomic_nak_keeps_msn": (atomic_nak_keeps_msn, {}),
    "doubled_atomic_nak": (doubled_atomic_nak, {}),
    "doubled_read_nak": (doubled_read_nak, {}),
    "doubled_error_naks": (doubled_error_naks, {}),
    "create_qp_clears_run_time_fields": (create_qp_clears_run_time_fields, {}),
    "qp_limit_lowered_and_restored": (qp_limit_lowered_and_restored, {}),
    "dereg_failed_key_write": (dereg_failed_key_write, {}),
    "event_writes_on_completion_ids": (event_writes_on_completion_ids, {}),
    "msi_waits_for_entry_b": (msi_waits_for_entry_b, dict(host_write_latency_ns=450.0, write_jitter_ns=60.0,
                                                          low_id_write_extra_ns=300.0)),
    "msi_registers_at_issue": (msi_registers_at_issue, dict(host_write_latency_ns=360.0)),
    "msi_registers_swept": (msi_registers_swept, dict(host_write_latency_ns=360.0, host_latency_ns=150.0)),
    "flushes_after_access_errors": (flushes_after_access_errors, dict(host_latency_ns=900.0, jitter_ns=300.0)),
    "acks_in_order_across_rewind": (acks_in_order_across_rewind, {}),
    "access_nak_under_load": (access_nak_under_load, {}),
    "access_nak_three_rounds": (access_nak_three_rounds, {}),
}
