"""RDMA READ and atomic scenarios, on two models or on two engines."""

import dataclasses

from env.env import LID_A, LID_B
from env.scenarios import (RECOVERY_COUNTERS, _await_cqe, _key_invalidated, _watch, _writes_into, expect_counters,
                           rc_ack, requests_of, resends, wait_until)
from model import packet as pk
from model.endpoint import SVC_RC, SVC_UC, SVC_UD
from model.read_atomic import MASK64, W_CMP_SWAP, W_FETCH_ADD, W_READ

SEND, WRITE = 0, 3
MTU_CODES = {256: 1, 512: 2, 1024: 3, 2048: 4, 4096: 5}
FILL = 0xA5
ST_LOC_LEN, ST_LOC_QP_OP, ST_LOC_PROT = 1, 2, 4
ST_FLUSH, ST_BAD_RESP, ST_REM_INV_REQ, ST_REM_ACCESS = 5, 7, 9, 10


# --------------------------------------------------------------------------- posting
def post_read(env, src, qp, length, source=None, source_offset=0, signaled=True, fence=False, data=None,
              rkey=None):
    """A READ of length bytes from a region of the peer, which software there fills first. The
    local buffer starts filled with FILL, so bytes that were never placed show."""
    sender, receiver = env.pair_of(src)
    data = env.payload(length) if data is None else data
    if source is None:
        source = receiver.reg_mr(max(source_offset + length, 1))
    if length:
        source.write(source_offset, data)
    sink = sender.reg_mr(max(length, 1))
    rec = sender.post_send(qp, W_READ, bytes([FILL]) * length, mr=sink, signaled=signaled, fence=fence,
                           raddr=source.va + source_offset, rkey=source.key if rkey is None else rkey)
    rec.expect = data
    rec.sink = sink
    rec.qpn = qp.qpn
    env.intent.posted(sender, qp, rec)
    return rec


def post_atomic(env, src, qp, op, target, offset, swap_add, compare=0, signaled=True, fence=False, length=8,
                rkey=None):
    """A compare-and-swap or fetch-and-add on the 8 bytes at offset in the peer's region target.
    The original value lands in an 8-byte local buffer that starts filled with FILL."""
    sender, _ = env.pair_of(src)
    sink = sender.reg_mr(max(length, 8))
    rec = sender.post_send(qp, op, bytes([FILL]) * length, mr=sink, signaled=signaled, fence=fence,
                           raddr=target.va + offset, rkey=target.key if rkey is None else rkey,
                           swap_add=swap_add & MASK64, compare=compare & MASK64)
    rec.sink = sink
    rec.qpn = qp.qpn
    env.intent.posted(sender, qp, rec)
    return rec


def atomic_region(driver, length):
    """A registered region whose first byte is 8-byte aligned, as atomic targets must be."""
    mr = driver.reg_mr(length + 8)
    return dataclasses.replace(mr, va=mr.va + (-mr.va) % 8, length=length)


def returned(rec):
    return int.from_bytes(rec.sink.read(0, 8), "little")


def word(mr, offset=0):
    return int.from_bytes(mr.read(offset, 8), "little")


def set_word(mr, offset, value):
    mr.write(offset, (value & MASK64).to_bytes(8, "little"))


def check_reads(env):
    """Each READ that completed with success has the source's bytes in its local buffer."""
    for (name, qpn), recs in env.intent.messages.items():
        for rec in recs:
            if rec.op != W_READ or getattr(rec, "expect_status", 0) or not rec.length:
                continue
            got = rec.sink.read(0, rec.length)
            if got != rec.expect:
                first = next(i for i, (x, y) in enumerate(zip(got, rec.expect)) if x != y)
                env.problems.add(f"{name} QP {qpn} READ idx {rec.idx} ({rec.length} B): local buffer differs "
                                 f"from the source at byte {first}")


def watch_order(env, side, recs, cq):
    """Log the engine's writes into the local buffers of recs and into the ring of cq (only on
    the engines, whose host memory sees each write)."""
    if env.mode != "rtl":
        return
    host = env.sides[side].host
    for rec in recs:
        host.watched.extend((a, a + n) for a, n in rec.sink.pieces(0, max(rec.length, 1)))
    host.watched.append((cq.base, cq.base + 32 * cq.size))


def check_data_before_cqe(env, side, recs, cq):
    """The last write of each READ's data or atomic's value landed before its CQE was written."""
    if env.mode != "rtl":
        return
    log = env.sides[side].host.watch_log
    for rec in recs:
        position = next((i for i, c in enumerate(cq.polled) if c["wqe_idx"] == rec.idx and not c["is_recv"]
                         and c["qpn"] == rec.qpn), None)
        if position is None or not rec.length:
            continue
        slot = cq.base + 32 * (position & (cq.size - 1))
        cqe_time = min((t for t, a, n, _ in log if a <= slot < a + n), default=None)
        pieces = rec.sink.pieces(0, rec.length)
        data_time = max((t for t, a, n, _ in log if any(a < lo + m and lo < a + n for lo, m in pieces)),
                        default=None)
        if cqe_time is None or data_time is None or data_time > cqe_time:
            env.problems.add(f"{side} WQE {rec.idx}: last data write at {data_time} ns, CQE written at {cqe_time} ns")


def expect_values(env, label, got, expected):
    if got != expected:
        env.problems.add(f"{label}: {got if not isinstance(got, int) else hex(got)}, expected "
                         f"{expected if not isinstance(expected, int) else hex(expected)}")


async def finish(env, **kw):
    check_reads(env)
    await env.finish(**kw)


def responses(env, qp, direction="BA"):
    """Response packets to qp, as they left the responder, in order."""
    return [e for e in env.events if e.direction == direction and e.packet is not None
            and e.packet.dest_qp == qp.qpn and e.packet.op in pk.RESPONSE_OPS and e.action != "inject"]


def request_packet(env, qp, psn, direction="AB"):
    for e in requests_of(env, qp, direction):
        if e.packet.psn == psn:
            return e.packet
    return None


# --------------------------------------------------------------------------- traffic
async def read_atomic_basic(env, build):
    """READs of 0, 1, MTU-1, MTU, MTU+1 and 3 MTU+5 B both ways, then compare-and-swap that hits
    and misses and fetch-and-add that wraps at 2^64, all checked against values the test computes."""
    await env.setup()
    mtu = 1024
    qa, qb = await env.connect(SVC_RC, 2, 3, mtu=MTU_CODES[mtu])
    reads = []
    for n in (0, 1, mtu - 1, mtu, mtu + 1, 3 * mtu + 5):
        reads.append(post_read(env, "A", qa, n))
        post_read(env, "B", qb, n)
    watch_order(env, "A", reads, qa.cq)
    await env.ring("A", qa, rq=False)
    await env.ring("B", qb, rq=False)
    await env.drain()
    target = atomic_region(env.b, 64)
    start = [0x0123456789ABCDEF, MASK64 - 2, 17, 0]
    for i, value in enumerate(start):
        set_word(target, 8 * i, value)
    hit = post_atomic(env, "A", qa, W_CMP_SWAP, target, 0, swap_add=0x1111, compare=start[0])
    miss = post_atomic(env, "A", qa, W_CMP_SWAP, target, 8, swap_add=0x2222, compare=5)
    wrap = post_atomic(env, "A", qa, W_FETCH_ADD, target, 8, swap_add=7)
    add = post_atomic(env, "A", qa, W_FETCH_ADD, target, 16, swap_add=1 << 40)
    again = post_atomic(env, "A", qa, W_FETCH_ADD, target, 16, swap_add=3)
    watch_order(env, "A", [hit, miss, wrap, add, again], qa.cq)
    await env.ring("A", qa, rq=False)
    await env.drain()
    check_data_before_cqe(env, "A", reads + [hit, miss, wrap, add, again], qa.cq)
    expect_values(env, "compare-and-swap that hits returned", returned(hit), start[0])
    expect_values(env, "compare-and-swap that misses returned", returned(miss), start[1])
    expect_values(env, "fetch-and-add returned", returned(wrap), start[1])
    expect_values(env, "fetch-and-add returned", returned(add), 17)
    expect_values(env, "second fetch-and-add returned", returned(again), 17 + (1 << 40))
    expect_values(env, "word 0", word(target, 0), 0x1111)
    expect_values(env, "word 1", word(target, 8), (start[1] + 7) & MASK64)
    expect_values(env, "word 2", word(target, 16), 17 + (1 << 40) + 3)
    expect_values(env, "word 3", word(target, 24), 0)
    await finish(env)


async def read_mtu_sweep(env, build):
    """READs around one and several MTUs at every MTU, and an atomic between them."""
    await env.setup()
    target = atomic_region(env.b, 8 * len(MTU_CODES))
    qpn = 16
    adds = []
    for i, (mtu, code) in enumerate(MTU_CODES.items()):
        qa, _ = await env.connect(SVC_RC, qpn, qpn + 1, mtu=code)
        qpn += 2
        for n in (mtu - 1, mtu, mtu + 1):
            post_read(env, "A", qa, n)
        adds.append(post_atomic(env, "A", qa, W_FETCH_ADD, target, 8 * i, swap_add=mtu))
        post_read(env, "A", qa, 3 * mtu + 5)
        await env.ring("A", qa, rq=False)
    await env.drain()
    for i, (mtu, rec) in enumerate(zip(MTU_CODES, adds)):
        expect_values(env, f"fetch-and-add at MTU {mtu} returned", returned(rec), 0)
        expect_values(env, f"counter at MTU {mtu}", word(target, 8 * i), mtu)
    await finish(env)


async def read_large(env, build):
    """READs of several MiB at the largest and the smallest MTU (run with a fast host)."""
    await env.setup()
    qa, _ = await env.connect(SVC_RC, 20, 21, mtu=MTU_CODES[4096])
    qc, _ = await env.connect(SVC_RC, 22, 23, mtu=MTU_CODES[256])
    post_read(env, "A", qa, (3 << 20) + 13)
    post_read(env, "A", qc, (1 << 20) + 1)
    await env.ring("A", qa, rq=False)
    await env.ring("A", qc, rq=False)
    await env.drain(timeout_ns=4_000_000.0)
    await finish(env)


async def read_psn_wrap(env, build):
    """A READ whose response PSNs cross 2^24, then an atomic and a WRITE after the wrap."""
    await env.setup()
    mtu = 256
    qa, _ = await env.connect(SVC_RC, 40, 41, mtu=MTU_CODES[mtu], psn_a=(1 << 24) - 3)
    target = atomic_region(env.b, 8)
    set_word(target, 0, 1000)
    post_read(env, "A", qa, 6 * mtu + 9)
    add = post_atomic(env, "A", qa, W_FETCH_ADD, target, 0, swap_add=24)
    env.post_message("A", qa, WRITE, 2 * mtu)
    post_read(env, "A", qa, mtu)
    await env.ring("A", qa, rq=False)
    await env.drain()
    psns = sorted({e.packet.psn for e in responses(env, qa) if e.packet.op in (
        pk.READ_RESP_FIRST, pk.READ_RESP_MIDDLE, pk.READ_RESP_LAST, pk.READ_RESP_ONLY)})
    first = [pk.psn_add(qa.start_psn, k) for k in range(7)]
    if not set(first) <= set(psns):
        env.problems.add(f"READ response PSNs {psns}, expected {first} among them")
    expect_values(env, "fetch-and-add after the wrap returned", returned(add), 1000)
    expect_values(env, "counter", word(target), 1024)
    await finish(env)


# --------------------------------------------------------------------------- duplicates
async def read_duplicate_mid_response(env, build):
    """A long READ loses a response packet in its middle. The requester takes the next packet as
    an implicit NAK and asks again from the lost PSN, while the responder is still sending the
    first response, which it cuts short there. A second READ's request is duplicated by the link,
    so the duplicate restarts at its first PSN. Data, CQEs and one rewind per loss are checked."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    mtu = 256
    qa, _ = await env.connect(SVC_RC, 50, 51, mtu=MTU_CODES[mtu], timeout=10)
    first = qa.start_psn
    lost = pk.psn_add(first, 9)
    env.dirs["BA"].rules.append([lambda i, p: p.dest_qp == 50 and p.psn == lost and p.op == pk.READ_RESP_MIDDLE,
                                 "drop", 1])
    post_read(env, "A", qa, 40 * mtu)
    await env.ring("A", qa, rq=False)
    await env.drain()
    second = pk.psn_add(first, 40)
    env.dirs["AB"].rules.append([lambda i, p: p.dest_qp == 51 and p.psn == second and p.op == pk.READ_REQUEST,
                                 "duplicate", 1])
    post_read(env, "A", qa, 24 * mtu + 100)
    await env.ring("A", qa, rq=False)
    await env.drain()
    sent = [(e.packet.psn, e.packet.reth[2]) for e in requests_of(env, qa) if e.packet.op == pk.READ_REQUEST]
    expected = [(first, 40 * mtu), (lost, 31 * mtu), (second, 24 * mtu + 100)]
    if sent != expected:
        env.problems.add(f"READ requests {[(hex(n), m) for n, m in sent]}, expected {[(hex(n), m) for n, m in expected]}")
    await expect_counters(env, "A", CntRewinds=1, CntTimeouts=0)
    await expect_counters(env, "B", CntDupRequests=2, CntSeqNaks=0)
    await finish(env)


async def atomic_duplicate(env, build):
    """A fetch-and-add is duplicated by the link while the original waits for its host read, and
    put on the link again after it completed. It runs once, and every answer carries the original
    value."""
    await env.setup()
    qa, _ = await env.connect(SVC_RC, 52, 53, mtu=MTU_CODES[1024])
    target = atomic_region(env.b, 16)
    set_word(target, 8, 41)
    psn = qa.start_psn
    env.dirs["AB"].rules.append([lambda i, p: p.dest_qp == 53 and p.op == pk.FETCH_ADD, "duplicate", 1])
    add = post_atomic(env, "A", qa, W_FETCH_ADD, target, 8, swap_add=1)
    swap = post_atomic(env, "A", qa, W_CMP_SWAP, target, 0, swap_add=0xFEED, compare=0)
    await env.ring("A", qa, rq=False)
    await env.drain()
    original = request_packet(env, qa, psn)
    if original is None:
        env.problems.add("the fetch-and-add request never left")
    else:
        env.inject("AB", original.copy(raw=None))
        await env.sim.sleep(5000.0)
    # A copy that finds the original still pending is dropped, because the original's ACK answers
    # it, so the link's copy may go unanswered. The late copy is always answered.
    answers = [e.packet for e in responses(env, qa) if e.packet.op == pk.ATOMIC_ACK and e.packet.psn == psn]
    if len(answers) not in (2, 3) or any(p.atomic_ack != 41 for p in answers):
        env.problems.add(f"atomic ACKs at psn {psn:#x}: {[hex(p.atomic_ack) for p in answers]}, expected two or "
                         "three, each with 0x29")
    expect_values(env, "fetch-and-add returned", returned(add), 41)
    expect_values(env, "compare-and-swap returned", returned(swap), 0)
    expect_values(env, "counter", word(target, 8), 42)
    expect_values(env, "swapped word", word(target, 0), 0xFEED)
    # every copy that draws no answer is counted as dropped
    await expect_counters(env, "B", CntDupRequests=2, CntDupDrops=3 - len(answers))
    await finish(env)


async def atomic_then_write(env, build):
    """On one QP: a READ then a WRITE with AckReq; a fetch-and-add, then a WRITE to the same
    address, then a SEND; and a compare-and-swap followed by a WRITE over it and a SEND. The WRITE's
    ACK leaves after the READ response, the atomics read the old values, the WRITEs win, each SEND
    completes at the responder after the atomic before it has written, and nothing is sent again."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    qa, qb = await env.connect(SVC_RC, 54, 55, mtu=MTU_CODES[512])
    target = atomic_region(env.b, 64)
    set_word(target, 0, 5)
    set_word(target, 32, 9)
    read = post_read(env, "A", qa, 1200)
    env.post_message("A", qa, WRITE, 700)
    add = post_atomic(env, "A", qa, W_FETCH_ADD, target, 0, swap_add=100)
    env.post_message("A", qa, WRITE, 8, dst_mr=target, dst_offset=0, data=(777).to_bytes(8, "little"))
    env.post_message("A", qa, SEND, 300)
    swap = post_atomic(env, "A", qa, W_CMP_SWAP, target, 32, swap_add=0xAB, compare=9)
    env.post_message("A", qa, WRITE, 16, dst_mr=target, dst_offset=32, data=bytes(range(16)))
    env.post_message("A", qa, SEND, 0)
    watch_order(env, "A", [read, add, swap], qa.cq)
    if env.mode == "rtl":
        env.sides["B"].host.watched.extend((a, a + n) for a, n in target.pieces(0, 64))
        env.sides["B"].host.watched.append((qb.rcq.base, qb.rcq.base + 32 * qb.rcq.size))
    await env.ring("A", qa)
    await env.drain()
    expect_values(env, "fetch-and-add returned", returned(add), 5)
    expect_values(env, "compare-and-swap returned", returned(swap), 9)
    expect_values(env, "word after the WRITE", word(target, 0), 777)
    expect_values(env, "bytes after the second WRITE", target.read(32, 16), bytes(range(16)))
    check_data_before_cqe(env, "A", [read, add, swap], qa.cq)
    if env.mode == "rtl":
        log = env.sides["B"].host.watch_log
        for offset, position in ((0, 0), (32, 1)):
            word_at = target.pieces(offset, 8)[0][0]
            first_write = min((t for t, a, n, _ in log if a <= word_at < a + n), default=None)
            slot = qb.rcq.base + 32 * position
            cqe_time = min((t for t, a, n, _ in log if a <= slot < a + n), default=None)
            if first_write is None or cqe_time is None or first_write > cqe_time:
                env.problems.add(f"SEND {position} completed at {cqe_time} ns, the atomic before it wrote at "
                                 f"{first_write} ns")
    await expect_counters(env, "A", CntRewinds=0, CntTimeouts=0)
    await finish(env)


async def atomics_seventeen_qps(env, build, qps=17):
    """Seventeen QPs fetch-and-add one counter at once, and the link duplicates every atomic. Each
    adds a different power of two, so every returned value names the additions before it: the
    values must form one order of execution. Then the first atomic is sent again after sixteen
    later ones and is answered from the resource ring with its first value."""
    await env.setup()
    target = atomic_region(env.b, 8)
    base = 1 << 60
    set_word(target, 0, base)
    pairs = []
    ahn = None
    for i in range(qps):
        qa, _ = await env.connect(SVC_RC, 60 + i, 100 + i, mtu=MTU_CODES[1024], sq_log=2, rq_log=2, ahn=ahn,
                                  cq_log=6)
        ahn = qa.ahn
        pairs.append(qa)
    env.dirs["AB"].rules.append([lambda i, p: p.op == pk.FETCH_ADD, "duplicate", qps])
    recs = [post_atomic(env, "A", qa, W_FETCH_ADD, target, 0, swap_add=1 << i) for i, qa in enumerate(pairs)]
    for qa in pairs:
        await env.a.ring_sq(qa)
    await env.drain()
    values = [returned(rec) - base for rec in recs]
    seen = 0
    for value in sorted(values):
        if value != seen:
            env.problems.add(f"returned values {[hex(v) for v in values]} do not form one order of execution")
            break
        seen |= 1 << values.index(value)
    expect_values(env, "counter", word(target), base + (1 << qps) - 1)
    first = request_packet(env, pairs[0], pairs[0].start_psn)
    if first is not None:
        env.inject("AB", first.copy(raw=None))
        await env.sim.sleep(5000.0)
        answers = [e.packet.atomic_ack for e in responses(env, pairs[0]) if e.packet.op == pk.ATOMIC_ACK]
        if answers[-1:] != [base + values[0]]:
            env.problems.add(f"late duplicate answered {[hex(a) for a in answers]}, expected {base + values[0]:#x} "
                             "last")
    expect_values(env, "counter after the late duplicate", word(target), base + (1 << qps) - 1)
    await expect_counters(env, "B", CntDupRequests=qps + 1)
    await finish(env)


# --------------------------------------------------------------------------- errors and limits
async def read_then_bad_write(env, build, length=1 << 20):
    """A 1 MiB READ followed by a WRITE with a bad R_Key on the same QP: the READ completes with
    its data, the WRITE fails with a remote access error, and both QPs go to ERR."""
    await env.setup()
    qa, qb = await env.connect(SVC_RC, 56, 57, mtu=MTU_CODES[4096])
    post_read(env, "A", qa, length)
    good = env.b.reg_mr(64)
    rec = env.post_message("A", qa, WRITE, 64, dst_mr=good)
    rec.expect_status = ST_REM_ACCESS
    rec.may_be_lost = True
    # the key names an index nobody registered
    rec.rkey = (good.key & 0xFF) | (4000 << 8)
    _rewrite_wqe(env.a, qa, rec, rkey=rec.rkey)
    await env.ring("A", qa, rq=False)
    await env.drain(timeout_ns=1_000_000.0)
    expect_values(env, "target of the failed WRITE", good.read(0, 64), bytes(64))
    await finish(env)


def _rewrite_wqe(driver, qp, rec, **changes):
    """Change fields of a posted send WQE in host memory before its doorbell."""
    from model.endpoint import S_SWQE

    slot = rec.idx & ((1 << qp.sq_log) - 1)
    addr = qp.sq_base + 128 * slot
    fields = S_SWQE.unpack(S_SWQE.from_bytes(driver.mem.read(addr, 64)))
    fields.update(changes)
    driver.mem.write(addr, S_SWQE.to_bytes(S_SWQE.pack(**fields)))
    driver.rewrite_entry(qp, rec.idx, **changes)


async def rd_errors(env, build):
    """One error per QP, each with its completion status: a READ with a bad R_Key (remote access,
    10), a misaligned atomic (remote invalid request, 9), a READ into a buffer whose L_Key fails
    (local protection, 4), a READ answered with more data than it asked for (bad response, 7,
    the response put on the link by the test) and an atomic whose 8-byte result would cross a 4 KB
    page of the local buffer (local protection, 4, after the responder executed it)."""
    await env.setup()
    target = atomic_region(env.b, 64)
    cases = []
    for i in range(5):
        qa, _ = await env.connect(SVC_RC, 70 + i, 80 + i, mtu=MTU_CODES[1024])
        cases.append(qa)
    bad_key = (target.key & 0xFF) | (4001 << 8)
    recs = [post_read(env, "A", cases[0], 100, rkey=bad_key),
            post_atomic(env, "A", cases[1], W_FETCH_ADD, target, 4, swap_add=1),
            post_read(env, "A", cases[2], 100),
            post_read(env, "A", cases[3], 100)]
    _rewrite_wqe(env.a, cases[2], recs[2], lkey=(recs[2].sink.key & 0xFF) | (4002 << 8))
    near_end = env.a.reg_mr(3 * 4096)
    offset = (0xFFC - near_end.va) % 4096
    cross = env.a.post_send(cases[4], W_FETCH_ADD, bytes([FILL]) * 8, mr=near_end, offset=offset,
                            raddr=target.va + 16, rkey=target.key, swap_add=1)
    cross.qpn = cases[4].qpn
    env.intent.posted(env.a, cases[4], cross)
    recs.append(cross)
    for rec, status in zip(recs, (ST_REM_ACCESS, ST_REM_INV_REQ, ST_LOC_PROT, ST_BAD_RESP, ST_LOC_PROT)):
        rec.expect_status = status
    for qa in cases[:3] + cases[4:]:
        await env.a.ring_sq(qa)
    await env.a.ring_sq(cases[3])
    long_psn = cases[3].start_psn
    if not await wait_until(env, lambda: request_packet(env, cases[3], long_psn) is not None, 50_000.0, 30.0):
        env.problems.add("the READ request of the local length case never left")
    else:
        env.inject("BA", pk.Packet(opcode=pk.RC | pk.READ_RESP_ONLY, psn=long_psn, dest_qp=cases[3].qpn,
                                   aeth=(0x1F, 1), payload=bytes(104), dlid=LID_A, slid=LID_B, pkey=0xFFFF))
    await env.drain()
    expect_values(env, "words 0 and 1 after the failed atomics", target.read(0, 16), bytes(16))
    expect_values(env, "word 2 after the atomic that failed at the requester", word(target, 16), 1)
    await finish(env)


async def rd_service_matrix(env, build):
    """READ and atomics exist only on RC. A READ WQE on a UC QP completes with a local QP operation
    error. READ and atomic requests that reach a UC or a UD QP are dropped and counted as opcodes
    not allowed for the service, and the RC QP beside them keeps working."""
    await env.setup()
    qu, qub = await env.connect(SVC_UC, 90, 91, mtu=MTU_CODES[1024])
    qd, qdb = await env.connect(SVC_UD, 92, 93, mtu=MTU_CODES[1024])
    qa, _ = await env.connect(SVC_RC, 94, 95, mtu=MTU_CODES[1024])
    rec = post_read(env, "A", qu, 64)
    rec.expect_status = ST_LOC_QP_OP
    await env.a.ring_sq(qu)
    target = atomic_region(env.b, 8)
    path = dict(dlid=LID_B, slid=LID_A, pkey=0xFFFF)
    env.inject("AB", pk.Packet(opcode=pk.UC | pk.READ_REQUEST, psn=qub.start_psn, dest_qp=91, reth=(target.va, target.key, 8), **path))
    env.inject("AB", pk.Packet(opcode=pk.UC | pk.FETCH_ADD, psn=0, dest_qp=91,
                               atomic_eth=(target.va, target.key, 1, 0), **path))
    env.inject("AB", pk.Packet(opcode=pk.UD | pk.CMP_SWAP, psn=0, dest_qp=93, deth=(qd.qkey, 92),
                               atomic_eth=(target.va, target.key, 1, 0), **path))
    post_read(env, "A", qa, 3000)
    await env.ring("A", qa, rq=False)
    await env.drain()
    expect_values(env, "target", word(target), 0)
    await expect_counters(env, "B", CntDropOpcode=3)
    await finish(env)


async def reads_outstanding(env, build, qps=3, per_qp=16, length=64 << 10):
    """Three QPs post sixteen 64 KB READs each at once, more than the responder's window holds.
    All complete without a timeout, a rewind or a dropped request."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    pairs = []
    for i in range(qps):
        qa, _ = await env.connect(SVC_RC, 120 + i, 130 + i, mtu=MTU_CODES[4096], max_rd_atomic=per_qp,
                                  timeout=12)
        pairs.append(qa)
    for qa in pairs:
        for _ in range(per_qp):
            post_read(env, "A", qa, length)
    for qa in pairs:
        await env.a.ring_sq(qa)
    await env.drain(timeout_ns=3_000_000.0)
    await expect_counters(env, "A", CntTimeouts=0, CntRewinds=0)
    await expect_counters(env, "B", CntAckQueueFull=0, CntDropUnsupported=0, CntDupRequests=0)
    await finish(env)


async def reads_outstanding_short(env, build):
    await reads_outstanding(env, build, length=4 << 10)


async def rd_one_resource(env, build):
    """With one responder resource per QP, READs and atomics of an initiator depth of one run one
    at a time on each of two QPs, mixed with WRITEs and SENDs."""
    await env.setup()
    target = atomic_region(env.b, 16)
    pairs = []
    for i in range(2):
        qa, _ = await env.connect(SVC_RC, 10 + i, 20 + i, mtu=MTU_CODES[512], max_rd_atomic=1)
        pairs.append(qa)
    adds = []
    for k in range(6):
        for i, qa in enumerate(pairs):
            post_read(env, "A", qa, 700 + 300 * k)
            adds.append(post_atomic(env, "A", qa, W_FETCH_ADD, target, 8 * i, swap_add=k + 1))
            env.post_message("A", qa, (SEND, WRITE)[k % 2], 200 + k)
    for qa in pairs:
        await env.ring("A", qa)
    await env.drain()
    for i in range(2):
        expect_values(env, f"counter {i}", word(target, 8 * i), 21)
        expect_values(env, f"values returned to QP {pairs[i].qpn}", [returned(r) for r in adds[i::2]],
                      [k * (k + 1) // 2 for k in range(6)])
    await finish(env)


async def rd_fence_and_depth(env, build, depth=2):
    """With an initiator depth of two, five READs and atomics never have more than two requests
    without their last response on the link. A fenced WRITE behind them leaves only after the last
    response has arrived, and an unfenced SEND behind that does not wait for a READ before it."""
    await env.setup()
    mtu = 1024
    qa, _ = await env.connect(SVC_RC, 156, 157, mtu=MTU_CODES[mtu], max_rd_atomic=depth)
    target = atomic_region(env.b, 8)
    for k in range(5):
        if k == 2:
            post_atomic(env, "A", qa, W_FETCH_ADD, target, 0, swap_add=5)
        else:
            post_read(env, "A", qa, 3 * mtu + k)
    sink = env.b.reg_mr(2000)
    fenced = env.a.post_send(qa, WRITE, env.payload(2000), mr=env.a.reg_mr(2000), raddr=sink.va, rkey=sink.key,
                             fence=True)
    fenced.dst_mr, fenced.dst_offset = sink, 0
    env.intent.posted(env.a, qa, fenced)
    post_read(env, "A", qa, 5 * mtu)
    env.post_message("A", qa, SEND, 100)
    await env.ring("A", qa)
    await env.drain()
    expect_values(env, "counter", word(target), 5)
    # walk the link in time order: requests leaving A, responses reaching A
    timeline = []
    for e in env.events:
        p = e.packet
        if p is None or e.action == "drop":
            continue
        if e.direction == "AB" and p.dest_qp == qa.peer and p.op in (pk.READ_REQUEST, pk.FETCH_ADD):
            span = -(-p.reth[2] // mtu) or 1 if p.op == pk.READ_REQUEST else 1
            timeline.append((e.left_ns, "request", pk.psn_add(p.psn, span - 1)))
        elif e.direction == "AB" and p.dest_qp == qa.peer and p.op in pk.WRITE_OPS:
            timeline.append((e.left_ns, "fenced", p.psn))
        elif e.direction == "BA" and p.dest_qp == qa.qpn and p.op in (pk.READ_RESP_LAST, pk.READ_RESP_ONLY,
                                                                      pk.ATOMIC_ACK):
            timeline.append((env.arrival_ns(e), "answer", p.psn))
    open_requests = set()
    deepest = 0
    # An engine cannot act on an answer in the cycle it arrives, so a request in that cycle counts
    # as sent before it. The model acts at once.
    answer_last = env.mode == "rtl"
    for t, kind, psn in sorted(timeline, key=lambda x: (x[0], (x[1] == "answer") == answer_last)):
        if kind == "request":
            open_requests.add(psn)
            deepest = max(deepest, len(open_requests))
        elif kind == "answer":
            open_requests.discard(psn)
        elif kind == "fenced" and open_requests:
            env.problems.add(f"fenced WRITE left at {t:.0f} ns with READs or atomics unanswered "
                             f"{sorted(hex(n) for n in open_requests)}")
    if deepest > depth:
        env.problems.add(f"{deepest} READs and atomics outstanding at once, initiator depth {depth}")
    await finish(env)


# --------------------------------------------------------------------------- go-back-N counterexamples
async def owed_ack_after_duplicate(env, build):
    """RULE_OWED_ACK: SEND then a 2-packet READ. A copy of the SEND reaches the responder after the
    READ request, while the READ response waits for its host read. The ACK of the duplicate is
    owed behind the READ response, so the requester sees no ACK beyond the READ first and never
    asks for the READ again."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    mtu = 256
    qa, _ = await env.connect(SVC_RC, 150, 151, mtu=MTU_CODES[mtu])
    send_psn = qa.start_psn
    read_psn = pk.psn_add(send_psn, 1)
    env.post_message("A", qa, SEND, 100)
    read = post_read(env, "A", qa, 2 * mtu)
    watch_order(env, "A", [read], qa.cq)
    await env.ring("A", qa)
    if not await wait_until(env, lambda: request_packet(env, qa, read_psn) is not None, 50_000.0, 30.0):
        env.problems.add("the READ request never left")
    else:
        env.inject("AB", request_packet(env, qa, send_psn).copy(raw=None))
    await env.drain()
    order = [(e.packet.op, e.packet.psn) for e in responses(env, qa)]
    last = pk.psn_add(read_psn, 1)
    ends = [i for i, (op, psn) in enumerate(order) if op == pk.READ_RESP_LAST and psn == last]
    early = [psn for op, psn in order[:ends[0] if ends else len(order)]
             if op == pk.ACKNOWLEDGE and pk.psn_diff(psn, read_psn) >= 0]
    if not ends or early:
        env.problems.add(f"responses {[(hex(op), hex(psn)) for op, psn in order]}: ACK beyond the READ before its "
                         "last response packet")
    if resends(env, qa):
        env.problems.add(f"requests sent again: {[hex(e.packet.psn) for _, e in resends(env, qa)]}")
    check_data_before_cqe(env, "A", [read], qa.cq)
    await expect_counters(env, "A", CntRewinds=0, CntTimeouts=0)
    await expect_counters(env, "B", CntDupRequests=1)
    await finish(env)


async def rnr_flag_before_read(env, build):
    """RULE_RNR_SETS_FLAG: a SEND to an empty receive queue draws an RNR NAK, and the READ right
    behind it on the link draws nothing, because the RNR NAK opened the gap. After several RNR
    NAKs a receive is posted, and both complete in order with no transport retry."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    qa, _ = await env.connect(SVC_RC, 152, 153, mtu=MTU_CODES[512], min_rnr_timer=1, rnr_retry=7, timeout=12)
    send = env.post_message("A", qa, SEND, 300, post_recv=False)
    post_read(env, "A", qa, 1000)
    await env.a.ring_sq(qa)
    if not await wait_until(env, lambda: sum(1 for e in responses(env, qa) if e.packet.aeth is not None
                                             and e.packet.aeth[0] >> 5 == pk.AETH_RNR) >= 3, 300_000.0):
        env.problems.add("fewer than three RNR NAKs came")
    peer = env.b.qps[qa.peer]
    env.b.post_recv(peer, env.b.reg_mr(send.length), 0, send.length)
    await env.b.ring_rq(peer)
    await env.drain(timeout_ns=300_000.0)
    naks = [e.packet.psn for e in responses(env, qa) if e.packet.aeth is not None
            and e.packet.aeth[0] == pk.AETH_NAK << 5]
    if naks:
        env.problems.add(f"sequence-error NAKs at {[hex(n) for n in naks]}")
    await expect_counters(env, "A", CntTimeouts=0)
    await expect_counters(env, "B", CntSeqNaks=0)
    await finish(env)


async def one_retry_per_lost_read_response(env, build):
    """RULE_IMPLICIT_NAK_ONCE: a SEND, a 2-packet READ and a WRITE. A copy of the SEND reaches the
    responder behind the READ request, so its ACK is owed behind the READ response, and the link
    drops the READ's first response packet. The READ's last packet is an implicit NAK and the READ
    is asked for again from its first PSN. The owed ACK and the WRITE's ACK, which also lie beyond
    the READ, are not taken as second ones."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    mtu = 1024
    qa, _ = await env.connect(SVC_RC, 154, 155, mtu=MTU_CODES[mtu], timeout=12)
    send_psn = qa.start_psn
    read_psn = pk.psn_add(send_psn, 1)
    env.dirs["BA"].rules.append([lambda i, p: p.dest_qp == 154 and p.op == pk.READ_RESP_FIRST, "drop", 1])
    env.post_message("A", qa, SEND, 64)
    post_read(env, "A", qa, 2 * mtu)
    env.post_message("A", qa, WRITE, 500)
    await env.ring("A", qa)
    if not await wait_until(env, lambda: request_packet(env, qa, read_psn) is not None, 50_000.0, 30.0):
        env.problems.add("the READ request never left")
    else:
        env.inject("AB", request_packet(env, qa, send_psn).copy(raw=None))
    await env.drain()
    again = [e for _, e in resends(env, qa) if e.packet.op == pk.READ_REQUEST]
    if [(e.packet.psn, e.packet.reth[2]) for e in again] != [(read_psn, 2 * mtu)]:
        env.problems.add(f"READ requests sent again {[(hex(e.packet.psn), e.packet.reth) for e in again]}, "
                         f"expected one at {read_psn:#x}")
    if again:
        # the READ asked for again is a duplicate at the responder, and its responses, like any
        # other, leave ahead of the ACKs of the requests behind it
        after = [(e.packet.op, e.packet.psn) for e in responses(env, qa) if e.left_ns > again[0].left_ns]
        last = next((i for i, (op, psn) in enumerate(after) if op == pk.READ_RESP_LAST), len(after))
        early = [hex(psn) for op, psn in after[:last] if op == pk.ACKNOWLEDGE and pk.psn_diff(psn, read_psn) > 0]
        if early:
            env.problems.add(f"ACKs at {early} left before the last response of the READ asked for again: "
                             f"{[(hex(op), hex(psn)) for op, psn in after]}")
    await expect_counters(env, "A", CntRewinds=1, CntTimeouts=0)
    await finish(env)


async def lost_read_retry(env, build):
    """A 2-packet READ, a WRITE and a fetch-and-add. The link drops the READ's Last response, so the
    WRITE's ACK is an implicit NAK, and then drops the request that asks for the last packet again.
    The later ACKs are the same gap and change nothing, and the transport timer sends the request
    once more. Everything completes after one timeout. The ACK that the resent WRITE draws carries
    the expected PSN minus one, which reaches the resent fetch-and-add before its answer, so the
    rewinds are compared with the model's count rather than a fixed number."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    mtu = 2048
    qa, _ = await env.connect(SVC_RC, 158, 159, mtu=MTU_CODES[mtu], timeout=3)
    read_psn = qa.start_psn
    again = pk.psn_add(read_psn, 1)
    env.dirs["BA"].rules.append([lambda i, p: p.dest_qp == 158 and p.op == pk.READ_RESP_LAST, "drop", 1])
    env.dirs["AB"].rules.append([lambda i, p: p.dest_qp == 159 and p.op == pk.READ_REQUEST and p.psn == again,
                                 "drop", 1])
    target = atomic_region(env.b, 8)
    post_read(env, "A", qa, mtu + 1)
    env.post_message("A", qa, WRITE, 1455)
    add = post_atomic(env, "A", qa, W_FETCH_ADD, target, 0, swap_add=3)
    await env.ring("A", qa, rq=False)
    await env.drain()
    expect_values(env, "fetch-and-add returned", returned(add), 0)
    expect_values(env, "counter", word(target), 3)
    await expect_counters(env, "A", CntTimeouts=1)
    await finish(env)


async def ack_beyond_rewound_read(env, build):
    """Two QPs each send a READ of 9,618 B (three PSNs at a 4 KB MTU), a SEND of 3,085 B and two
    fetch-and-adds, and the link drops each READ's First response. B's answers are held back
    until A's link is held too, with a third QP's WRITEs queued in the scheduler, so the READs
    asked for again after the implicit NAKs cannot all be cut at once. The peer's ACK of the SEND
    behind a READ that waits is the same gap. una_psn stays at the READ, so every request sent
    again is a READ from its first PSN or a WQE at its own PSN, and everything completes."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    mtu = 4096
    hold = getattr(env, "hold_link", None)
    target = atomic_region(env.b, 32)
    cases = []
    for k, (qpn, psn) in enumerate(((107, 0xA0F082), (108, 0x3F0))):
        qa, _ = await env.connect(SVC_RC, qpn, qpn + 100, mtu=MTU_CODES[mtu], psn_a=psn, timeout=6)
        env.dirs["BA"].rules.append([lambda i, p, q=qpn: p.dest_qp == q and p.op == pk.READ_RESP_FIRST, "drop", 1])
        read = post_read(env, "A", qa, 9618)
        env.post_message("A", qa, SEND, 3085)
        adds = [post_atomic(env, "A", qa, W_FETCH_ADD, target, 16 * k + 8 * i, swap_add=5 + i) for i in range(2)]
        cases.append((qa, read, adds))
    loader, _ = await env.connect(SVC_RC, 109, 209, mtu=MTU_CODES[mtu], timeout=6)
    if hold is not None:
        env.sim.start(hold("BA", 12_000.0))
    for qa, _, _ in cases:
        await env.ring("A", qa)
    if hold is not None:
        await wait_until(env, lambda: all(len(requests_of(env, qa)) >= 4 for qa, _, _ in cases), 10_000.0, 100.0)
        env.sim.start(hold("AB", 20_000.0))
        for _ in range(16):
            env.post_message("A", loader, WRITE, 4 * mtu)
        await env.ring("A", loader)
    await env.drain()
    for k, (qa, read, adds) in enumerate(cases):
        first = {}
        for e in requests_of(env, qa):
            first.setdefault(e.packet.psn, e.packet)
        for _, e in resends(env, qa):
            p = e.packet
            if p.op == pk.READ_REQUEST:
                skip = pk.psn_diff(p.psn, qa.start_psn)
                if not 0 <= skip < 3 or p.reth[2] != read.length - skip * mtu:
                    env.problems.add(f"QP {qa.qpn}: READ request sent again at {p.psn:#x} with DMA length "
                                     f"{p.reth[2]}")
            elif p.op != first[p.psn].op:
                env.problems.add(f"QP {qa.qpn}: request {p.op:#x} sent again at {p.psn:#x}, first sent as "
                                 f"{first[p.psn].op:#x}")
        for i, add in enumerate(adds):
            expect_values(env, f"QP {qa.qpn} fetch-and-add {i} returned", returned(add), 0)
            expect_values(env, f"QP {qa.qpn} counter {i}", word(target, 16 * k + 8 * i), 5 + i)
    await finish(env)


async def duplicate_atomic_pending(env, build):
    """RULE_REPLAY_PENDING_DROP: the responder's host reads take 2 us, and the link duplicates a
    fetch-and-add, so the copy arrives while the original waits. It runs once."""
    await atomic_duplicate(env, build)


async def read_write_errors(env, build):
    """Writes that the host fails at the requester. The second response of a 3-packet READ and the
    original value of a fetch-and-add land on ranges whose writes fail. Each WQE completes with a
    local protection error (4) once its last response is placed, its QP goes to ERR with QP_FATAL
    cause 8, and the SEND posted behind it is flushed. A READ on a third QP completes beside them,
    and the responder has still executed the fetch-and-add."""
    from env.scen_qp import fail_host
    from env.scenarios import _events_match, _events_setup
    from model.events import EV_QP_FATAL

    await env.setup()
    # the ACK of a SEND behind a failed WQE finds its QP in RTS or in ERR, as the write answers fall
    env.counter_groups.append(("CntRxPackets", "CntDropQpState"))
    queues, _ = await _events_setup(env, "A")
    mtu = 1024
    target = atomic_region(env.b, 8)
    qr, _ = await env.connect(SVC_RC, 300, 301, mtu=MTU_CODES[mtu])
    qx, _ = await env.connect(SVC_RC, 302, 303, mtu=MTU_CODES[mtu])
    qk, _ = await env.connect(SVC_RC, 304, 305, mtu=MTU_CODES[mtu])
    read = post_read(env, "A", qr, 3 * mtu)
    add = post_atomic(env, "A", qx, W_FETCH_ADD, target, 0, swap_add=5)
    # one placement write per physical piece, and each failed write counts once
    failing = read.sink.pieces(mtu, mtu) + add.sink.pieces(0, 8)
    fail_host(env, "A", writes=[(address, address + n) for address, n in failing])
    read.expect_status = add.expect_status = ST_LOC_PROT
    for qp in (qr, qx):
        behind = env.post_message("A", qp, SEND, 64, post_recv=False)
        behind.expect_status = ST_FLUSH
        env.intent.lost.add(("A", qp.qpn, behind.idx))
    post_read(env, "A", qk, 2 * mtu + 100)
    for qp in (qr, qx, qk):
        await env.a.ring_sq(qp)
    await env.drain()
    expect_values(env, "counter", word(target), 5)
    _events_match(env, queues["A"], [(EV_QP_FATAL, 300, 8), (EV_QP_FATAL, 302, 8)], "failed response writes",
                  ordered=False)
    if env.mode == "rtl":
        await env.expect_counter("A", "CntHostErrors", len(failing))
# --------------------------------------------------------------------------- intake never waits
HOLD_NS = 60_000.0
PROBE_SENDS = 8
PROBE_LIMIT_NS = 15_000.0


async def _arrived(env, qp, count, limit_ns=60_000.0):
    """Wait until count requests of qp have reached the responder."""
    if not await wait_until(env, lambda: sum(1 for e in requests_of(env, qp) if e.action != "drop") >= count,
                            limit_ns, 100.0):
        env.problems.add(f"only {len(requests_of(env, qp))} of {count} requests of QP {qp.qpn} left")
        return False
    await env.sim.sleep(500.0)
    return True


async def _hold_responses(env):
    """Hold B's transmit link, so no response leaves and the read-response window stays as it is.
    Returns when the hold started, or None on the models, which have no link to hold."""
    hold = getattr(env, "hold_link", None)
    if hold is None:
        return None
    env.sim.start(hold("BA", HOLD_NS))
    return env.sim.now()


async def _fill_window(env, first_qpn, qps=5, per_qp=8, mtu=1024):
    """READs of eight packets on five QPs, more than the window holds once B's link is held. A
    requester keeps at most eight WQEs of a QP sent and not yet retired."""
    pairs = []
    for i in range(qps):
        qa, _ = await env.connect(SVC_RC, first_qpn + i, first_qpn + 100 + i, mtu=MTU_CODES[mtu], max_rd_atomic=15,
                                  timeout=14)
        pairs.append(qa)
    return pairs, [[post_read(env, "A", qa, 8 * mtu) for _ in range(per_qp)] for qa in pairs]


async def _ring_all(env, pairs, count):
    for qa in pairs:
        await env.a.ring_sq(qa)
    for qa in pairs:
        await _arrived(env, qa, count)


async def _probe_stream(env, probe, started):
    """SENDs on another QP while the responder holds the case's request. Each one's ACK job queues
    behind that request, so if intake waits, the responder's lock stage stops after a few and the
    rest are not received until B's link is released. All must be received within the limit."""
    recs = [env.post_message("A", probe, SEND, 64, inline=True, dst_mr=probe.sink, dst_offset=64 * k,
                             recv_size=64) for k in range(PROBE_SENDS)]
    await env.ring("A", probe)
    if started is None:
        return recs
    now = env.sim.now()
    if now - started > HOLD_NS - PROBE_LIMIT_NS - 5000.0:
        env.problems.add(f"the case took {(now - started) / 1000:.1f} us to set up, too long for the link hold")
        return recs
    peer = env.b.qps[probe.peer]
    got = await env.b.poll_cq(peer.rcq, PROBE_SENDS, timeout_ns=PROBE_LIMIT_NS)
    received = sum(1 for c in got if c["qpn"] == peer.qpn and c["is_recv"])
    if received < PROBE_SENDS:
        arrived = sum(1 for e in requests_of(env, probe) if e.action != "drop")
        env.problems.add(f"{received} of {PROBE_SENDS} SENDs of QP {probe.qpn} received within "
                         f"{PROBE_LIMIT_NS / 1000:.0f} us ({arrived} arrived) while the responder held a "
                         "READ-side request")
    late = [e for e in env.events if e.direction == "BA" and e.packet is not None and e.action != "inject"
            and e.packet.op in pk.RESPONSE_OPS and e.packet.op != pk.ACKNOWLEDGE and e.left_ns < now]
    if late:
        env.problems.add(f"{len(late)} READ responses left B before the probe, so the window was not held full")
    return recs


async def _followers(env, qpn, reads=3):
    """A QP whose READs follow the case's request to the read responder. Its request port takes
    three before it refuses, so with these the responder's ACK stage waits on the port if the
    case's request is not taken, and its lock stage then stops too."""
    qz, _ = await env.connect(SVC_RC, qpn, qpn + 1, mtu=MTU_CODES[1024], max_rd_atomic=reads)
    for _ in range(reads):
        post_read(env, "A", qz, 4096)
    return qz


async def _probe_qp(env, qpn):
    """The probe's QP, with its contexts and the key of its receive buffers already cached."""
    probe, _ = await env.connect(SVC_RC, qpn, qpn + 1, mtu=MTU_CODES[1024])
    probe.sink = env.b.reg_mr(64 * (PROBE_SENDS + 1))
    env.post_message("A", probe, SEND, 64, inline=True, dst_mr=probe.sink, dst_offset=64 * PROBE_SENDS,
                     recv_size=64)
    await env.ring("A", probe)
    await env.drain()
    return probe


async def rd_intake_ninth_qp(env, build):
    """Eight QPs hold the eight QP header entries of the read responder with a 32 KB READ each,
    whose responses wait behind B's held link. READs of a ninth QP must not hold the receive
    stream: SENDs of another QP are all received while the link is still held."""
    await env.setup()
    probe = await _probe_qp(env, 250)
    pairs = []
    for i in range(8):
        qa, _ = await env.connect(SVC_RC, 200 + i, 220 + i, mtu=MTU_CODES[1024])
        pairs.append(qa)
        post_read(env, "A", qa, 32 << 10)
    ninth = await _followers(env, 208, reads=4)
    started = await _hold_responses(env)
    await _ring_all(env, pairs, 1)
    await _ring_all(env, [ninth], 4)
    await _probe_stream(env, probe, started)
    await env.drain(timeout_ns=1_000_000.0)
    await finish(env)


async def _full_window_case(env, kind):
    """QP Y has a READ in the window, then five QPs fill the window while B's link is held, and
    then Y sends the case's request: a WRITE whose ACK is owed behind Y's READ, an atomic, or a
    duplicate of Y's READ. READs of QP Z follow it."""
    await env.setup()
    probe = await _probe_qp(env, 252)
    target = atomic_region(env.b, 8)
    qy, _ = await env.connect(SVC_RC, 240, 241, mtu=MTU_CODES[1024], max_rd_atomic=4)
    post_read(env, "A", qy, 8 * 1024)
    pairs, _ = await _fill_window(env, 230)
    qz = await _followers(env, 244)
    started = await _hold_responses(env)
    await _ring_all(env, [qy], 1)
    await _ring_all(env, pairs, 8)
    if kind == "ack":
        env.post_message("A", qy, WRITE, 64)
        await _ring_all(env, [qy], 2)
    elif kind == "atomic":
        add = post_atomic(env, "A", qy, W_FETCH_ADD, target, 0, swap_add=7)
        await _ring_all(env, [qy], 2)
    else:
        first = request_packet(env, qy, qy.start_psn)
        if first is None:
            env.problems.add("the READ of QP Y never left")
        else:
            env.inject("AB", first.copy(raw=None))
            await env.sim.sleep(500.0)
    await _ring_all(env, [qz], 3)
    await _probe_stream(env, probe, started)
    await env.drain(timeout_ns=1_000_000.0)
    if kind == "atomic":
        expect_values(env, "fetch-and-add returned", returned(add), 0)
        expect_values(env, "counter", word(target), 7)
    await finish(env)


async def rd_intake_full_ack(env, build):
    """An ACK owed behind a QP's READ that finds the read-response window full does not hold the
    receive stream."""
    await _full_window_case(env, "ack")


async def rd_intake_full_atomic(env, build):
    """An atomic that finds the read-response window full does not hold the receive stream."""
    await _full_window_case(env, "atomic")


async def rd_intake_full_dup_read(env, build):
    """A duplicate READ that finds the read-response window full does not hold the receive stream."""
    await _full_window_case(env, "dup_read")


async def rd_intake_deferred_atomic(env, build, reads=7, length=64 << 10):
    """Five QPs fill the window while B's link is held, and QP C then posts 64 KB READs, which are
    all deferred, and an atomic behind them, followed by READs of QP Z. The atomic must not hold
    the receive stream of other QPs. C has seven READs, because the requester keeps at most eight WQEs of a QP sent and not yet
    retired, and the atomic takes the eighth."""
    await env.setup()
    probe = await _probe_qp(env, 254)
    target = atomic_region(env.b, 8)
    pairs, _ = await _fill_window(env, 260)
    qc, _ = await env.connect(SVC_RC, 266, 267, mtu=MTU_CODES[4096], max_rd_atomic=15, timeout=14)
    for _ in range(reads):
        post_read(env, "A", qc, length)
    add = post_atomic(env, "A", qc, W_FETCH_ADD, target, 0, swap_add=5)
    qz = await _followers(env, 268)
    started = await _hold_responses(env)
    await _ring_all(env, pairs, 8)
    await _ring_all(env, [qc], reads + 1)
    await _ring_all(env, [qz], 3)
    await _probe_stream(env, probe, started)
    await env.drain(timeout_ns=2_000_000.0)
    expect_values(env, "fetch-and-add returned", returned(add), 0)
    expect_values(env, "counter", word(target), 5)
    await finish(env)


async def rd_intake_second_ack(env, build):
    """QP Y's READs are deferred behind a full window, with a WRITE after the first and another
    after the second, so two ACKs are owed behind its deferred READs, and READs of QP Z follow. The
    second ACK must not hold the receive stream, and every READ and WRITE completes."""
    await env.setup()
    probe = await _probe_qp(env, 256)
    pairs, _ = await _fill_window(env, 270)
    qy, _ = await env.connect(SVC_RC, 276, 277, mtu=MTU_CODES[1024], max_rd_atomic=4)
    post_read(env, "A", qy, 4096)
    env.post_message("A", qy, WRITE, 64)
    post_read(env, "A", qy, 4096)
    env.post_message("A", qy, WRITE, 64)
    qz = await _followers(env, 278)
    started = await _hold_responses(env)
    await _ring_all(env, pairs, 8)
    await _ring_all(env, [qy], 4)
    await _ring_all(env, [qz], 3)
    await _probe_stream(env, probe, started)
    await env.drain(timeout_ns=1_000_000.0)
    await finish(env)


# --------------------------------------------------------------------------- lossy
async def lossy_random_rd(env, build, qps=2, messages=20, drop=0.02, corrupt=0.015, duplicate=0.02):
    """The lossy random test with READs and atomics mixed in: SENDs, WRITEs, READs, compare-and-swap
    and fetch-and-add of mixed sizes both ways through a link that drops, corrupts and duplicates.
    Every atomic adds to its side's counter, so the final count is known, and every READ reads a
    region that nothing writes."""
    await env.setup()
    for d in env.dirs.values():
        d.faults.drop, d.faults.corrupt, d.faults.duplicate = drop, corrupt, duplicate
    rng = env.rng
    counters = {"A": atomic_region(env.b, 8 * qps), "B": atomic_region(env.a, 8 * qps)}
    pairs = []
    for i in range(qps):
        mtu = (256, 512, 1024, 2048, 4096)[(i + env.cfg.seed) % 5]
        psn = rng.choice((None, (1 << 24) - 5))
        pair = await env.connect(SVC_RC, 200 + 2 * i, 201 + 2 * i, mtu=MTU_CODES[mtu], sq_log=7, rq_log=7,
                                 timeout=3, retry=7, rnr_retry=7, psn_a=psn, psn_b=psn)
        pairs.append((mtu, pair))
    added = {("A", i): 0 for i in range(qps)} | {("B", i): 0 for i in range(qps)}
    for _ in range(messages):
        for i, (mtu, (qa, qb)) in enumerate(pairs):
            for src, qp in (("A", qa), ("B", qb)):
                kind = rng.random()
                if kind < 0.25:
                    post_read(env, src, qp, rng.choice((0, 1, mtu, mtu + 1, rng.randrange(1, 6 * mtu))),
                              fence=rng.random() < 0.1)
                elif kind < 0.4:
                    amount = rng.randrange(1, 1 << 20)
                    post_atomic(env, src, qp, W_FETCH_ADD, counters[src], 8 * i, swap_add=amount)
                    added[(src, i)] += amount
                else:
                    length = rng.choice((0, 4, 64, rng.randrange(1, 3 * mtu + 2)))
                    env.post_message(src, qp, rng.choice((0, 1, 3, 4)), length, signaled=rng.random() < 0.8,
                                     inline=length <= 64 and rng.random() < 0.5)
    for mtu, (qa, qb) in pairs:
        await env.ring("A", qa)
        await env.ring("B", qb)
    await env.drain(timeout_ns=2_000_000.0)
    for (src, i), total in added.items():
        expect_values(env, f"{src} counter {i}", word(counters[src], 8 * i), total)
    if not any(env.dirs[d].stats["dropped"] for d in env.dirs):
        env.problems.add("the link dropped nothing; change the seed or the rates")
    await finish(env)



# --------------------------------------------------------------------------- invalidation under READ
async def _dereg_after(env, driver, mr, progress, label):
    """Deregister mr once progress() holds (on the engines) or after 3 us (on the models), and
    return the time at which software saw the command's status."""
    start = env.sim.now()
    if env.mode != "rtl":
        await env.sim.sleep(3000.0)
    while env.mode == "rtl" and not progress():
        if env.sim.now() - start > 100_000.0:
            env.problems.add(f"{label}: no progress within 100 us")
            break
        await env.sim.cycles(8)
    await driver.dereg_mr(mr)
    return env.sim.now()


def _late(log, pieces, after_ns):
    return [(t, a) for t, a, n, *_ in log if t > after_ns and any(a < lo + m and lo < a + n for lo, m in pieces)]


async def read_dereg_rkey(env, build, length=64 << 10):
    """DEREG_MR of the R_Key of a 64 KB READ while the responder answers it. The command's status
    is seen only after the last host read through the key has returned its last beat, the
    responder ends the READ with a remote access error NAK, and a READ that names the key later
    fails with status 10. A read beat is logged when the memory model hands it to the R channel,
    and the status when the polling read returns it, so the check can miss a late beat by a few
    cycles either way. The NAK lies inside the READ's PSN range, so the requester fails the READ
    with status 10 and asks for none of it again, and the CQE must be polled within
    CUT_READ_BOUND_NS of the NAK leaving the responder. The models answer a READ at once, so they
    never see it cut and are not compared."""
    await env.setup()
    mtu = 4096
    qa, _ = await env.connect(SVC_RC, 62, 63, mtu=MTU_CODES[mtu], cqn_a=22)
    source = env.b.reg_mr(length)
    pieces = source.pieces(0, length)
    rec = post_read(env, "A", qa, length, source=source)
    rec.may_be_lost = True
    _watch(env, "A", rec.sink)
    host = env.sides["B"].host if env.mode == "rtl" else None
    if host is not None:
        host.watched_reads.extend((a, a + n) for a, n in pieces)
        env.wire["BA"].loose_acks.add(qa.qpn)
    await env.a.ring_sq(qa)
    reported = await _dereg_after(env, env.b, source, lambda: len(host.read_log) >= mtu // 64, "READ source")
    if env.mode == "rtl":
        await wait_until(env, lambda: any(p.aeth and p.aeth[0] == (pk.AETH_NAK << 5 | pk.NAK_REMOTE_ACCESS)
                                          for p in (e.packet for e in responses(env, qa))), 20_000.0)
        cut = [e for e in responses(env, qa)
               if e.packet.aeth and e.packet.aeth[0] == (pk.AETH_NAK << 5 | pk.NAK_REMOTE_ACCESS)]
        if not cut:
            env.problems.add("the responder sent no remote access error NAK for the READ it was answering")
        else:
            await _judge_cut_read(env, qa, rec, cut[0], 22, mtu)
    forget_qp(env, "A", qa.qpn, 22)

    # a later READ through the key, on a new QP because the first one is in ERR at the responder
    qn, _ = await env.connect(SVC_RC, 64, 65, mtu=MTU_CODES[mtu], cqn_a=23)
    stale = post_read(env, "A", qn, 2 * mtu, source=source)
    stale.expect_status, stale.may_be_lost = ST_REM_ACCESS, True
    await env.a.ring_sq(qn)
    await env.drain()
    _key_invalidated(env, env.b, source, "READ source")
    if host is not None:
        if len(host.read_log) >= length // 64:
            env.problems.add("every beat of the READ source was read, so the deregistration did not race it")
        late = _late(host.read_log, pieces, reported)
        if late:
            env.problems.add(f"{len(late)} read beats of the source after the deregistration was reported, the "
                             f"first at {late[0][0]:.0f} ns (reported at {reported:.0f} ns)")
    await finish(env, check_model=False)


# From the cut READ's NAK leaving the responder to its CQE polled: the NAK's flight, the requester's
# two retire walks, one CQE write and the 64-cycle poll, with room for a CQ context miss
CUT_READ_BOUND_NS = 5_000.0


async def _judge_cut_read(env, qa, rec, nak, cqn, mtu):
    """The READ that the NAK cut completes with a remote access error within the bound, and the
    requester sends no READ request for it after the NAK."""
    asked = [e.packet for e in requests_of(env, qa) if e.packet.op == pk.READ_REQUEST]
    first = asked[0].psn if asked else 0
    last = pk.psn_add(first, max(1, -(-rec.length // mtu)) - 1)
    if not asked or not (pk.psn_diff(nak.packet.psn, first) > 0 and pk.psn_diff(nak.packet.psn, last) <= 0):
        env.problems.add(f"the NAK at PSN {nak.packet.psn:#x} is not inside the READ's PSNs {first:#x} to {last:#x}")
    cqe = await _await_cqe(env, env.a, env.a.cqs[cqn], qa.qpn, timeout_ns=CUT_READ_BOUND_NS)
    if cqe is not None:
        if cqe["status"] != ST_REM_ACCESS or cqe["wqe_idx"] != rec.idx:
            env.problems.add(f"the cut READ completed as WQE {cqe['wqe_idx']} with status {cqe['status']}, "
                             f"expected WQE {rec.idx} with status {ST_REM_ACCESS}")
        late = env.sim.now() - nak.left_ns
        if late > CUT_READ_BOUND_NS:
            env.problems.add(f"the cut READ's CQE was polled {late:.0f} ns after its NAK left, over "
                             f"{CUT_READ_BOUND_NS:.0f} ns")
    again = [e for e in requests_of(env, qa) if e.packet.op == pk.READ_REQUEST and e.left_ns > nak.left_ns]
    if again:
        env.problems.add(f"the requester asked for the cut READ again, from PSN {again[0].packet.psn:#x}")


async def nak_inside_read(env, build, mtu=1024):
    """A 4 KB READ whose third response is lost and whose fourth is replaced on the link by a
    remote access error NAK at its PSN, as a responder sends when it fails a READ part way. The
    READ completes with status 10 within CUT_READ_BOUND_NS of the NAK, the first two responses
    stay in the local buffer, and the requester neither rewinds nor asks for the READ again."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    qa, _ = await env.connect(SVC_RC, 70, 71, mtu=MTU_CODES[mtu], cqn_a=27, timeout=10)
    first = qa.start_psn
    cut = pk.psn_add(first, 3)
    rec = post_read(env, "A", qa, 4 * mtu)
    rec.expect_status = ST_REM_ACCESS
    env.dirs["BA"].rules.append([lambda i, p: p.dest_qp == qa.qpn and p.op in pk.RESPONSE_OPS
                                 and pk.psn_diff(p.psn, pk.psn_add(first, 2)) >= 0, "drop", 2])
    await env.a.ring_sq(qa)
    if not await wait_until(env, lambda: any(e.packet.psn == cut for e in responses(env, qa)), 50_000.0, 100.0):
        env.problems.add("the responder never reached the READ's last response")
    # a response is logged when it is queued for the link, so let the first two arrive
    await env.sim.sleep(2000.0)
    injected = env.sim.now()
    env.inject("BA", rc_ack(env, qa, cut, pk.AETH_NAK << 5 | pk.NAK_REMOTE_ACCESS))
    cqe = await _await_cqe(env, env.a, env.a.cqs[27], qa.qpn, timeout_ns=CUT_READ_BOUND_NS)
    if cqe is not None and cqe["status"] != ST_REM_ACCESS:
        env.problems.add(f"the READ cut by the NAK completed with status {cqe['status']}")
    if cqe is not None and env.sim.now() - injected > CUT_READ_BOUND_NS:
        env.problems.add(f"the cut READ's CQE was polled {env.sim.now() - injected:.0f} ns after the NAK")
    again = [e for e in requests_of(env, qa) if e.packet.op == pk.READ_REQUEST and e.left_ns > injected]
    if again:
        env.problems.add(f"the requester asked for the cut READ again, from PSN {again[0].packet.psn:#x}")
    await env.drain(timeout_ns=50_000.0)
    if rec.sink.read(0, 2 * mtu) != rec.expect[:2 * mtu]:
        env.problems.add("the READ's first two responses are not in its local buffer")
    await expect_counters(env, "A", CntRewinds=0, CntTimeouts=0)
    await finish(env)


def forget_qp(env, side, qpn, cqn):
    driver = env.sides[side].driver
    driver.qps.pop(qpn, None)
    driver.cqs.pop(cqn, None)
    env.intent.messages.pop((side, qpn), None)


async def read_dereg_lkey(env, build, length=64 << 10):
    """DEREG_MR of the L_Key of a 64 KB READ's local buffer while its responses are placed. The
    command's status is seen only after the last write through the key, the READ completes with
    a local protection error, and a READ that names the key later fails the same way."""
    await env.setup()
    mtu = 4096
    qa, _ = await env.connect(SVC_RC, 66, 67, mtu=MTU_CODES[mtu], cqn_a=24)
    rec = post_read(env, "A", qa, length)
    rec.expect_status, rec.may_be_lost = ST_LOC_PROT, True
    sink = rec.sink
    pieces = _watch(env, "A", sink)
    await env.a.ring_sq(qa)
    reported = await _dereg_after(env, env.a, sink, lambda: len(_writes_into(env, "A", pieces)) >= 8,
                                  "READ local buffer")
    cqe = await _await_cqe(env, env.a, env.a.cqs[24], qa.qpn)
    if cqe is not None and cqe["status"] != ST_LOC_PROT:
        env.problems.add(f"the READ whose local buffer was deregistered completed with status {cqe['status']}")

    # a later READ into the old buffer, on a new QP
    qn, _ = await env.connect(SVC_RC, 68, 69, mtu=MTU_CODES[mtu], cqn_a=25)
    stale = post_read(env, "A", qn, 2 * mtu)
    stale.expect_status, stale.may_be_lost = ST_LOC_PROT, True
    _rewrite_wqe(env.a, qn, stale, lkey=sink.key, laddr=sink.va)
    await env.a.ring_sq(qn)
    await env.drain()
    _key_invalidated(env, env.a, sink, "READ local buffer")
    if env.mode == "rtl":
        if sink.read(0, length) == rec.expect:
            env.problems.add("every byte of the READ landed, so the deregistration did not race it")
        late = _late(env.sides["A"].host.watch_log, pieces, reported)
        if late:
            env.problems.add(f"{len(late)} writes into the local buffer after the deregistration was reported, "
                             f"the first at {late[0][0]:.0f} ns (reported at {reported:.0f} ns)")
    # the model takes the deregistration at another packet, so only the sum of these two agrees
    env.counter_groups.append(("CntRxPackets", "CntDropQpState"))
    await finish(env)


async def atomic_dereg(env, build, qps=8, per_qp=12):
    """DEREG_MR of a region while fetch-and-adds on one of its words from eight QPs wait for the
    address lock or for their write. No write into the region comes after the command's status.
    Each QP has one atomic outstanding at a time, so its atomics complete with success up to some
    WQE, the next one with a remote access error and the rest with flush errors, and the word ends
    as the count of additions that completed with success. The models are not compared, because
    they take the deregistration at another atomic."""
    await env.setup()
    target = atomic_region(env.b, 64)
    pieces = _watch(env, "B", target)
    cqn = 26
    pairs = []
    for i in range(qps):
        qa, _ = await env.connect(SVC_RC, 130 + i, 150 + i, mtu=MTU_CODES[1024], cqn_a=cqn, max_rd_atomic=1)
        recs = [post_atomic(env, "A", qa, W_FETCH_ADD, target, 0, swap_add=1) for _ in range(per_qp)]
        for rec in recs:
            rec.may_be_lost = True
        if env.mode == "rtl":
            env.wire["BA"].loose_acks.add(qa.qpn)
        pairs.append((qa, recs))
    for qa, _ in pairs:
        await env.a.ring_sq(qa)
    reported = await _dereg_after(env, env.b, target, lambda: len(_writes_into(env, "B", pieces)) >= qps,
                                  "atomic target")
    cq = env.a.cqs[cqn]
    qpns = {qa.qpn for qa, _ in pairs}
    start = env.sim.now()
    while len([c for c in cq.polled if c["qpn"] in qpns]) < qps * per_qp:
        if env.sim.now() - start > 300_000.0:
            env.problems.add("not every atomic completed within 300 us")
            break
        await env.a.poll_cq(cq, 256, timeout_ns=0.0)
        await env.sim.cycles(64)
    succeeded = []
    for qa, recs in pairs:
        got = {c["wqe_idx"]: c["status"] for c in cq.polled if c["qpn"] == qa.qpn}
        statuses = [got.get(rec.idx) for rec in recs]
        done = 0
        while done < per_qp and statuses[done] == 0:
            done += 1
        expected = [0] * done + [ST_REM_ACCESS] * (done < per_qp) + [5] * max(per_qp - done - 1, 0)
        if statuses != expected:
            env.problems.add(f"QP {qa.qpn} atomic statuses {statuses}, expected {expected}")
        succeeded.append(done)
    expect_values(env, "the word the atomics added to", word(target), sum(succeeded))
    if env.mode == "rtl" and not 0 < sum(succeeded) < qps * per_qp:
        env.problems.add(f"the deregistration did not fall inside the atomic stream ({succeeded} succeeded)")
    if env.mode == "rtl":
        late = _late(env.sides["B"].host.watch_log, pieces, reported)
        if late:
            env.problems.add(f"{len(late)} atomic writes into the region after the deregistration was reported, "
                             f"the first at {late[0][0]:.0f} ns (reported at {reported:.0f} ns)")
    for qa, _ in pairs:
        forget_qp(env, "A", qa.qpn, cqn)
    await env.drain()
    await finish(env, check_model=False)


SCENARIOS = {
    "read_atomic_basic": (read_atomic_basic, {}),
    "read_mtu_sweep": (read_mtu_sweep, {}),
    "read_large": (read_large, dict(host_latency_ns=100.0)),
    "read_psn_wrap": (read_psn_wrap, {}),
    "read_duplicate_mid_response": (read_duplicate_mid_response, {}),
    "atomic_duplicate": (atomic_duplicate, {}),
    "atomic_then_write": (atomic_then_write, {}),
    "atomics_seventeen_qps": (atomics_seventeen_qps, {}),
    "read_then_bad_write": (read_then_bad_write, {}),
    "rd_errors": (rd_errors, {}),
    "read_dereg_rkey": (read_dereg_rkey, {}),
    "nak_inside_read": (nak_inside_read, {}),
    "read_dereg_lkey": (read_dereg_lkey, {}),
    "atomic_dereg": (atomic_dereg, {}),
    "rd_service_matrix": (rd_service_matrix, {}),
    "reads_outstanding": (reads_outstanding, {}),
    "reads_outstanding_short": (reads_outstanding_short, {}),
    "rd_one_resource": (rd_one_resource, {}),
    "rd_fence_and_depth": (rd_fence_and_depth, {}),
    "owed_ack_after_duplicate": (owed_ack_after_duplicate, {}),
    "rnr_flag_before_read": (rnr_flag_before_read, {}),
    "one_retry_per_lost_read_response": (one_retry_per_lost_read_response, {}),
    "lost_read_retry": (lost_read_retry, {}),
    "ack_beyond_rewound_read": (ack_beyond_rewound_read, {}),
    "duplicate_atomic_pending": (duplicate_atomic_pending, dict(host_latency_ns=2000.0)),
    "lossy_random_rd": (lossy_random_rd, {}),
    "read_write_errors": (read_write_errors, {}),
    "rd_intake_ninth_qp": (rd_intake_ninth_qp, {}),
    "rd_intake_full_ack": (rd_intake_full_ack, {}),
    "rd_intake_full_atomic": (rd_intake_full_atomic, {}),
    "rd_intake_full_dup_read": (rd_intake_full_dup_read, {}),
    "rd_intake_deferred_atomic": (rd_intake_deferred_atomic, {}),
    "rd_intake_second_ack": (rd_intake_second_ack, {}),
}
