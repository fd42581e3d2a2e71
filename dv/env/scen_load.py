"""Top-level tests of one QP's long or slow work beside the traffic of other QPs."""

import dataclasses

from env import link as ln
from env.events import EventQueue, WriteMonitor, event_keys
from env.scenarios import (SEND, SEND_INV, WRITE, MTU_CODES, _check_cut, _key_invalidated, _watch, requests_of,
                           wait_until)
from env.scen_qp import fail_host
from env.scen_read import (FILL, HOLD_NS, PROBE_LIMIT_NS, PROBE_SENDS, _arrived, _fill_window, _followers,
                           _hold_responses, _probe_qp, _ring_all, atomic_region, expect_values, finish, post_atomic,
                           post_read, request_packet, responses, returned, set_word, word)
from model import packet as pk
from model.endpoint import SVC_RC
from model.events import ARM_ANY, EQ_ERR, EV_COMPLETION, MSI_ERR, REG_EQ_CTRL, REG_MSI_DATA
from model.read_atomic import W_FETCH_ADD, W_READ

# Figures of the specification that the bounds below are built from: the host model's read latency
# with its jitter, a 4 KB packet on the 100 Gb/s link, and the responder's lock stage at about 20
# cycles a SEND (see Budgets in design.rst)
PACKET_4K_NS = ln.serialize_ns(4096 + 28)
LOCK_STAGE_NS = 20 * 3.0
LANDING_PACKETS = 6


def host_read_ns(env):
    return env.cfg.host_latency_ns + env.cfg.jitter_ns


# --------------------------------------------------------------------------- regions
def view(mr, offset, length):
    """Bytes offset to offset + length of a registered region, as a region of their own under the
    same key, so that many WQEs share one key that the caches already hold."""
    va = mr.va + offset
    first = (va >> mr.page_shift) - (mr.va >> mr.page_shift)
    return dataclasses.replace(mr, va=va, length=length, pages=mr.pages[first:])


class Shared:
    """One region at the sender and one at the receiver for a QP's SENDs, WRITEs, READs and atomic
    results, each WQE at its own offset, so every key check after the first hits the caches."""

    def __init__(self, env, src, qp, slots, size):
        sender, receiver = env.pair_of(src)
        self.env, self.src, self.qp, self.size = env, src, qp, size
        self.local = sender.reg_mr(slots * size)
        self.remote = receiver.reg_mr(slots * size)
        self.next = 0

    def _slot(self):
        slot, self.next = self.next, self.next + 1
        return slot * self.size

    def send(self, length, **kw):
        at = self._slot()
        return self.env.post_message(self.src, self.qp, SEND, length, src_mr=self.local, src_offset=at,
                                     dst_mr=self.remote, dst_offset=at, recv_size=length, **kw)

    def write(self, length):
        at = self._slot()
        return self.env.post_message(self.src, self.qp, WRITE, length, src_mr=self.local, src_offset=at,
                                     dst_mr=self.remote, dst_offset=at)

    def read(self, length):
        at = self._slot()
        sender, _ = self.env.pair_of(self.src)
        data = self.env.payload(length)
        self.remote.write(at, data)
        sink = view(self.local, at, length)
        rec = sender.post_send(self.qp, W_READ, bytes([FILL]) * length, mr=sink, raddr=self.remote.va + at,
                               rkey=self.remote.key)
        rec.expect, rec.sink, rec.qpn = data, sink, self.qp.qpn
        self.env.intent.posted(sender, self.qp, rec)
        return rec

    def atomic(self, target, add):
        at = self._slot()
        sender, _ = self.env.pair_of(self.src)
        sink = view(self.local, at, 8)
        rec = sender.post_send(self.qp, W_FETCH_ADD, bytes([FILL]) * 8, mr=sink, raddr=target.va, rkey=target.key,
                               swap_add=add)
        rec.sink = sink
        rec.qpn = self.qp.qpn
        self.env.intent.posted(sender, self.qp, rec)
        return rec


async def warm(env, shares, target=None):
    """One SEND on each share, and a fetch-and-add of 0 on target by the first, so the keys and
    contexts of the case are cached before it starts."""
    for share in shares:
        share.send(64)
    if target is not None:
        shares[0].atomic(target, 0)
    for share in shares:
        await env.ring(share.src, share.qp)
    await env.drain()


# --------------------------------------------------------------------------- timing
def watch_ring(env, side, cq):
    if env.mode == "rtl":
        env.sides[side].host.watched.append((cq.base, cq.base + 32 * cq.size))


def cqe_written_ns(env, side, cq, position):
    """When the engine wrote the CQE that software polled at position in cq (engines only)."""
    if env.mode != "rtl" or position is None:
        return None
    slot = cq.base + 32 * (position % cq.size)
    times = [t for t, a, n, _ in env.sides[side].host.watch_log if a <= slot < a + n]
    passes = position // cq.size
    return times[passes] if len(times) > passes else None


def send_cqe_position(cq, qpn, idx):
    return next((i for i, c in enumerate(cq.polled) if c["qpn"] == qpn and c["wqe_idx"] == idx
                 and not c["is_recv"]), None)


def recv_cqe_positions(cq, qpn):
    return [i for i, c in enumerate(cq.polled) if c["qpn"] == qpn and c["is_recv"]]


def first_request(env, qp, psn):
    return next((e for e in requests_of(env, qp) if e.packet.psn == psn), None)


def check_send_latency(env, label, qp, recs, bound_ns):
    """Each WQE's send CQE is written within bound_ns of its request's first beat leaving A.
    Every WQE here is one packet, so WQE k of the QP has PSN start + k. Returns the worst."""
    worst = 0.0
    if env.mode != "rtl":
        return worst
    for rec in recs:
        sent = first_request(env, qp, pk.psn_add(qp.start_psn, rec.idx))
        done = cqe_written_ns(env, "A", qp.cq, send_cqe_position(qp.cq, qp.qpn, rec.idx))
        if sent is None or done is None:
            env.problems.add(f"{label} QP {qp.qpn} WQE {rec.idx}: request sent at {sent and sent.left_ns}, CQE "
                             f"written at {done}")
            continue
        took = done - sent.left_ns
        worst = max(worst, took)
        if took > bound_ns:
            env.problems.add(f"{label} QP {qp.qpn} WQE {rec.idx}: CQE {took / 1000:.2f} us after its request "
                             f"left, bound {bound_ns / 1000:.2f} us")
    return worst


def recv_times(env, label, qp, skip=0):
    """Arrival at B and receive CQE write of each of a QP's one-packet SENDs (engines only)."""
    if env.mode != "rtl":
        return []
    peer = env.b.qps[qp.peer]
    arrivals = []
    seen = set()
    for e in requests_of(env, qp):
        if e.packet.psn in seen or e.action == "drop":
            continue
        seen.add(e.packet.psn)
        if e.packet.op in (pk.SEND_ONLY, pk.SEND_ONLY_IMM, pk.SEND_LAST, pk.SEND_LAST_IMM):
            arrivals.append(env.arrival_ns(e))
    positions = recv_cqe_positions(peer.rcq, peer.qpn)[skip:]
    arrivals = arrivals[skip:]
    if len(positions) != len(arrivals):
        env.problems.add(f"{label} QP {peer.qpn}: {len(positions)} receive CQEs for {len(arrivals)} SENDs")
    times = []
    for k, (position, arrival) in enumerate(zip(positions, arrivals)):
        done = cqe_written_ns(env, "B", peer.rcq, position)
        if done is None or arrival is None:
            env.problems.add(f"{label} QP {peer.qpn} receive {k}: arrival {arrival}, CQE written at {done}")
            continue
        times.append((arrival, done))
    return times


def check_recv_latency(env, label, qp, bound_ns, skip=0):
    """Each receive CQE at B of a QP's one-packet SENDs is written within bound_ns of the SEND's last
    beat entering B. Returns the worst."""
    worst = 0.0
    peer_qpn = env.b.qps[qp.peer].qpn if env.mode == "rtl" else None
    for k, (arrival, done) in enumerate(recv_times(env, label, qp, skip)):
        worst = max(worst, done - arrival)
        if done - arrival > bound_ns:
            env.problems.add(f"{label} QP {peer_qpn} receive {k}: CQE {(done - arrival) / 1000:.2f} us after the "
                             f"SEND arrived, bound {bound_ns / 1000:.2f} us")
    return worst


def check_fetch_adds(env, label, adds, target, start=0):
    """Fetch-and-adds of one QP on one word run in order, so each returns the sum of those before."""
    total = start
    for k, (rec, add) in enumerate(adds):
        expect_values(env, f"{label} fetch-and-add {k} returned", returned(rec), total)
        total += add
    expect_values(env, f"{label} counter", word(target), total)


# --------------------------------------------------------------------------- long READ
OTHERS_BOUND_HOST_READS = 5


async def long_read_beside_others(env, build, length=1 << 20, rounds=4):
    """A long READ on one QP while three other QPs run 64 B READs, 64 B SENDs (each asks for an
    ACK) and fetch-and-adds in rounds as its responses stream. Their regions are registered and
    cached beforehand. Each of their WQEs completes within five host reads (QP and CQ contexts at
    both ends and its payload, receive WQE or atomic read) and the link time of the 24 KB landing
    buffer ahead of it, six 4 KB packets, of its request leaving A. A long READ must never hold
    another QP's responses."""
    await env.setup()
    bound_ns = OTHERS_BOUND_HOST_READS * host_read_ns(env) + LANDING_PACKETS * PACKET_4K_NS
    ql, _ = await env.connect(SVC_RC, 300, 301, mtu=MTU_CODES[4096], timeout=18)
    qr, _ = await env.connect(SVC_RC, 302, 303, mtu=MTU_CODES[1024], max_rd_atomic=8)
    qs, _ = await env.connect(SVC_RC, 304, 305, mtu=MTU_CODES[1024])
    qt, _ = await env.connect(SVC_RC, 306, 307, mtu=MTU_CODES[1024], max_rd_atomic=8)
    shares = [Shared(env, "A", qp, 2 * rounds + 2, 64) for qp in (qt, qr, qs)]
    target = atomic_region(env.b, 8)
    await warm(env, shares, target)
    watch_ring(env, "A", env.a.cqs[0])
    long = post_read(env, "A", ql, length)
    await env.a.ring_sq(ql)
    if not await wait_until(env, lambda: len(responses(env, ql)) >= 4, 50_000.0, 100.0):
        env.problems.add("the long READ's responses never started")
    started = env.sim.now()
    # the rounds are spread over the first half of the long READ's time on the link
    gap_ns = ln.serialize_ns(length) / (2 * rounds)
    reads, sends, adds = [], [], []
    share_t, share_r, share_s = shares
    for r in range(rounds):
        for k in range(2):
            reads.append(share_r.read(64))
            sends.append(share_s.send(64))
            add = 1 + 2 * r + k
            adds.append((share_t.atomic(target, add), add))
        await env.a.ring_sq(qr)
        await env.ring("A", qs)
        await env.a.ring_sq(qt)
        await env.sim.sleep(gap_ns)
    await env.drain(timeout_ns=3 * ln.serialize_ns(length) + 500_000.0)
    busy = [e for e in responses(env, ql) if e.packet.op in pk.RESPONSE_OPS]
    if env.mode == "rtl" and busy and busy[-1].left_ns < started:
        env.problems.add("the long READ had finished before the other QPs started, so the case was not met")
    env.result = {}
    for label, qp, recs in (("READ", qr, reads), ("SEND", qs, sends), ("atomic", qt, [a for a, _ in adds])):
        env.result[f"worst_{label.lower()}_us"] = check_send_latency(env, label, qp, recs, bound_ns) / 1000
    env.result["bound_us"] = bound_ns / 1000
    done = cqe_written_ns(env, "A", ql.cq, send_cqe_position(ql.cq, ql.qpn, long.idx))
    if done is not None:
        env.result["long_read_us"] = (done - started) / 1000
    check_fetch_adds(env, "QP 306", adds, target)
    await finish(env)


async def long_read_16m_beside_others(env, build):
    await long_read_beside_others(env, build, length=16 << 20, rounds=8)


# --------------------------------------------------------------------------- atomics
async def atomics_beside_sends(env, build, atomics=32, qps=8, per_qp=4):
    """Thirty-two fetch-and-adds on one word of one QP, which B runs one after another under its
    address lock at one host read and one write each, while eight other QPs send four SENDs each
    from and into regions registered and cached beforehand. The host model cannot delay one
    address alone, so the atomics are made slow by their number. Each SEND's receive CQE is
    written within three host reads (QP context, receive WQE and CQ context) and the lock stage
    time of all 32 SENDs of its arrival at B, and its send CQE within that and two more host reads
    of its request leaving A. Neither waits for the atomics."""
    await env.setup()
    recv_bound_ns = 3 * host_read_ns(env) + qps * per_qp * LOCK_STAGE_NS
    send_bound_ns = recv_bound_ns + 2 * host_read_ns(env)
    qt, _ = await env.connect(SVC_RC, 320, 321, mtu=MTU_CODES[1024], max_rd_atomic=16, cqn_a=1, cqn_b=1)
    senders = []
    for i in range(qps):
        qa, _ = await env.connect(SVC_RC, 322 + 2 * i, 323 + 2 * i, mtu=MTU_CODES[1024], cqn_a=2, cqn_b=2)
        senders.append(qa)
    share_t = Shared(env, "A", qt, atomics + 2, 64)
    shares = {qa.qpn: Shared(env, "A", qa, per_qp + 1, 1024) for qa in senders}
    target = atomic_region(env.b, 8)
    await warm(env, [share_t] + list(shares.values()), target)
    watch_ring(env, "A", env.a.cqs[2])
    watch_ring(env, "B", env.b.cqs[2])
    adds = []
    for k in range(atomics):
        adds.append((share_t.atomic(target, k + 1), k + 1))
    await env.a.ring_sq(qt)
    await _arrived(env, qt, 5)
    sends = {}
    for qa in senders:
        sends[qa.qpn] = [shares[qa.qpn].send(100 + 200 * k) for k in range(per_qp)]
    for qa in senders:
        await env.ring("A", qa)
    await env.drain(timeout_ns=1_000_000.0)
    last_atomic = max((e.left_ns for e in responses(env, qt) if e.packet.op == pk.ATOMIC_ACK), default=None)
    last_send = max((e.left_ns for qa in senders for e in requests_of(env, qa)), default=None)
    if env.mode == "rtl" and (last_atomic is None or last_send is None or last_atomic < last_send):
        env.problems.add(f"the atomics ended at {last_atomic} ns before the last SEND left at {last_send} ns, so "
                         "the SENDs did not meet them")
    worst_recv = worst_send = 0.0
    for qa in senders:
        worst_recv = max(worst_recv, check_recv_latency(env, "SEND", qa, recv_bound_ns, skip=1))
        worst_send = max(worst_send, check_send_latency(env, "SEND", qa, sends[qa.qpn], send_bound_ns))
    env.result = dict(worst_recv_cqe_us=worst_recv / 1000, worst_send_cqe_us=worst_send / 1000,
                      recv_bound_us=recv_bound_ns / 1000)
    check_fetch_adds(env, "QP 320", adds, target)
    await finish(env)


async def atomics_beside_held_send(env, build, atomics=32, qps=8, per_qp=4, held=8):
    """Thirty-two fetch-and-adds on one word of one QP, which B runs one after another under its
    address lock at one host read and one write each, while eight other QPs send four SENDs each
    from and into regions registered and cached beforehand. Once the first atomics have arrived, a
    tenth QP sends eight fetch-and-adds on a word of its own, which queue behind them, and a SEND
    that B must hold until the last of its atomics has written. The host model cannot delay one
    address alone, so the atomics are made slow by their number. Each SEND of the eight QPs has
    its receive CQE written within three host reads (QP context, receive WQE and CQ context) and
    the lock stage time of all 32 SENDs of its arrival at B, and its send CQE within that and two
    more host reads of its request leaving A. Neither waits for the atomics or for the held SEND,
    so a SEND of theirs that arrives after the held SEND completes before it."""
    await env.setup()
    recv_bound_ns = 3 * host_read_ns(env) + qps * per_qp * LOCK_STAGE_NS
    send_bound_ns = recv_bound_ns + 2 * host_read_ns(env)
    # Eight atomics of each QP in flight, so B's 16 replay entries always have room
    qt, _ = await env.connect(SVC_RC, 320, 321, mtu=MTU_CODES[1024], max_rd_atomic=8, cqn_a=1, cqn_b=1)
    senders = []
    for i in range(qps):
        qa, _ = await env.connect(SVC_RC, 322 + 2 * i, 323 + 2 * i, mtu=MTU_CODES[1024], cqn_a=2, cqn_b=2)
        senders.append(qa)
    qh, _ = await env.connect(SVC_RC, 340, 341, mtu=MTU_CODES[1024], max_rd_atomic=8, cqn_a=1, cqn_b=3)
    share_t = Shared(env, "A", qt, atomics + 2, 64)
    share_h = Shared(env, "A", qh, held + 2, 64)
    shares = {qa.qpn: Shared(env, "A", qa, per_qp + 1, 1024) for qa in senders}
    target = atomic_region(env.b, 8)
    target_h = atomic_region(env.b, 8)
    set_word(target_h, 0, 0)
    await warm(env, [share_t, share_h] + list(shares.values()), target)
    watch_ring(env, "A", env.a.cqs[2])
    watch_ring(env, "B", env.b.cqs[2])
    watch_ring(env, "B", env.b.cqs[3])
    if env.mode == "rtl":
        env.sides["B"].host.watched.extend((a, a + n) for a, n in target_h.pieces(0, 8))
    adds = []
    for k in range(atomics):
        adds.append((share_t.atomic(target, k + 1), k + 1))
    await env.a.ring_sq(qt)
    await _arrived(env, qt, 5)
    held_adds = [(share_h.atomic(target_h, k + 1), k + 1) for k in range(held)]
    share_h.send(64)
    await env.ring("A", qh)
    sends = {}
    for qa in senders:
        sends[qa.qpn] = [shares[qa.qpn].send(100 + 200 * k) for k in range(per_qp)]
    for qa in senders:
        await env.ring("A", qa)
    await env.drain(timeout_ns=1_000_000.0)
    last_atomic = max((e.left_ns for e in responses(env, qt) if e.packet.op == pk.ATOMIC_ACK), default=None)
    last_send = max((e.left_ns for qa in senders for e in requests_of(env, qa)), default=None)
    if env.mode == "rtl" and (last_atomic is None or last_send is None or last_atomic < last_send):
        env.problems.add(f"the atomics ended at {last_atomic} ns before the last SEND left at {last_send} ns, so "
                         "the SENDs did not meet them")
    worst_recv = worst_send = 0.0
    passed = 0
    held = recv_times(env, "held SEND", qh, skip=1)
    for qa in senders:
        worst_recv = max(worst_recv, check_recv_latency(env, "SEND", qa, recv_bound_ns, skip=1))
        worst_send = max(worst_send, check_send_latency(env, "SEND", qa, sends[qa.qpn], send_bound_ns))
        if held:
            passed += sum(arrival > held[0][0] and done < held[0][1]
                          for arrival, done in recv_times(env, "SEND", qa, skip=1))
    held_recv = held[0][1] - held[0][0] if held else 0.0
    if env.mode == "rtl":
        word_at = target_h.pieces(0, 8)[0][0]
        wrote = max((t for t, a, n, _ in env.sides["B"].host.watch_log if a <= word_at < a + n), default=None)
        if not held or wrote is None or held[0][1] < wrote:
            env.problems.add(f"the held SEND completed at {held and held[0][1]} ns, its last atomic wrote at "
                             f"{wrote} ns")
        if not passed:
            env.problems.add("no SEND of the eight QPs that arrived after the held SEND completed before it, so "
                             "their placement waited behind it or the case was not met")
    env.result = dict(worst_recv_cqe_us=worst_recv / 1000, worst_send_cqe_us=worst_send / 1000,
                      recv_bound_us=recv_bound_ns / 1000, held_recv_cqe_us=held_recv / 1000, passed_held=passed)
    check_fetch_adds(env, "QP 320", adds, target)
    check_fetch_adds(env, "QP 340", held_adds, target_h)
    await finish(env)


# --------------------------------------------------------------------------- local invalidate
async def local_invalidate_under_traffic(env, build, others=4, per_qp=4, length=32 << 10):
    """A 16 KB SEND from region K, a local invalidate of K and a SEND from another region on QP L,
    while four other QPs each stream four 32 KB WRITEs of 1 KB packets, which need no answer
    from B between packets. The invalidation starts once the first SEND is acknowledged and ends
    with its CQE. In that time the other QPs' packets keep leaving A: no gap between two of them
    is longer than one host read and two 1 KB packet times, which is what a requester that waits
    for nothing needs to have the next payload read in flight. The invalidation waits only for
    the accesses translated before it, so its CQE comes within five host reads of that ACK (the
    key entry read, the key-table write, the last read translated before it, the CQ context and
    one for the scheduler to reach the WQE)."""
    await env.setup()
    mtu = 1024
    bound_ns = host_read_ns(env) + 2 * ln.serialize_ns(mtu + 28)
    invalidate_bound_ns = 5 * host_read_ns(env)
    ql, _ = await env.connect(SVC_RC, 340, 341, mtu=MTU_CODES[mtu], cqn_a=3)
    rest = []
    for i in range(others):
        qa, _ = await env.connect(SVC_RC, 342 + 2 * i, 343 + 2 * i, mtu=MTU_CODES[mtu], cqn_a=4)
        rest.append(qa)
    shares = [Shared(env, "A", qa, per_qp + 1, length) for qa in rest]
    await warm(env, shares)
    watch_ring(env, "A", env.a.cqs[3])
    region = env.a.reg_mr(16 * mtu)
    env.post_message("A", ql, SEND, 16 * mtu, src_mr=region)
    inv = env.post_local_invalidate("A", ql, region.key)
    env.post_message("A", ql, SEND, 512)
    for share in shares:
        for k in range(per_qp):
            share.write(length)
    for qa in rest:
        await env.ring("A", qa)
    await env.ring("A", ql)
    await env.drain(timeout_ns=1_000_000.0)
    _key_invalidated(env, env.a, region, "local invalidate")
    cqe = next((c for c in ql.cq.polled if c["qpn"] == ql.qpn and c["wqe_idx"] == inv.idx), None)
    if cqe is None or (cqe["opcode"], cqe["status"], cqe["byte_len"]) != (5, 0, 0):
        env.problems.add(f"local invalidate CQE {cqe}, expected opcode 5, status 0, byte length 0")
    if env.mode == "rtl":
        last_psn = pk.psn_add(ql.start_psn, 15)
        acks = [e for e in env.events if e.direction == "BA" and e.packet is not None and e.packet.dest_qp == ql.qpn
                and e.packet.op == pk.ACKNOWLEDGE and e.packet.aeth[0] >> 5 == pk.AETH_ACK
                and pk.psn_diff(e.packet.psn, last_psn) >= 0]
        start = env.arrival_ns(acks[0]) if acks else None
        end = cqe_written_ns(env, "A", ql.cq, send_cqe_position(ql.cq, ql.qpn, inv.idx))
        if start is None or end is None:
            env.problems.add(f"local invalidate window from {start} to {end} ns")
        else:
            left = sorted(e.left_ns for qa in rest for e in requests_of(env, qa))
            if not left or left[-1] < start + bound_ns:
                env.problems.add("the other QPs' traffic ended before the invalidation started, so the case was not "
                                 "met")
            # judged up to the invalidation's end or the other QPs' last packet, whichever is first
            stop = min(end, left[-1]) if left else end
            inside = [t for t in left if start <= t <= stop]
            before = [t for t in left if t < start]
            edges = ([before[-1]] if before else []) + inside + [next((t for t in left if t > stop), stop)]
            gap = max((b - a for a, b in zip(edges, edges[1:])), default=stop - start)
            env.result = dict(invalidate_window_us=(end - start) / 1000, worst_gap_us=gap / 1000,
                              gap_bound_us=bound_ns / 1000, after_last_packet_us=(end - left[-1]) / 1000)
            if gap > bound_ns:
                env.problems.add(f"other QPs' packets paused {gap / 1000:.2f} us during the local invalidate "
                                 f"({start:.0f} to {end:.0f} ns), bound {bound_ns / 1000:.2f} us")
            if end - start > invalidate_bound_ns:
                env.problems.add(f"the local invalidate's CQE came {(end - start) / 1000:.2f} us after the ACK it "
                                 f"waited for, bound {invalidate_bound_ns / 1000:.2f} us, and "
                                 f"{(end - left[-1]) / 1000:.2f} us after the other QPs' last packet left")
    await env.finish()


# --------------------------------------------------------------------------- context sets
def context_set(qpn, bits):
    """The context cache's set of a QPN: its 16 bits XOR-folded into slices of the set-index width."""
    folded, value = 0, qpn & 0xFFFF
    while value:
        folded ^= value & ((1 << bits) - 1)
        value >>= bits
    return folded


def same_set(start, count, bits):
    home = context_set(start, bits)
    out, qpn = [start], start + 1
    while len(out) < count:
        if context_set(qpn, bits) == home:
            out.append(qpn)
        qpn += 1
    return out


async def ctx_set_collision(env, build, qps=3, messages=16):
    """Three QPs whose context lines fall in one set of the context cache on each engine (three
    ways, at most two pinned), with back-to-back SENDs and WRITEs both ways on all of them at once.
    Everything is delivered once and in order, and every completion is right."""
    await env.setup()
    bits = (build.get("CTX_ENTRIES", 256) // 4).bit_length() - 1
    mine, theirs = same_set(400, qps, bits), same_set(600, qps, bits)
    pairs = []
    for qpn_a, qpn_b in zip(mine, theirs):
        pairs.append(await env.connect(SVC_RC, qpn_a, qpn_b, mtu=MTU_CODES[1024], cqn_a=5, cqn_b=5))
    for k in range(messages):
        for qa, qb in pairs:
            env.post_message("A", qa, (SEND, WRITE)[k % 2], 100 + 350 * k)
            env.post_message("B", qb, (WRITE, SEND)[k % 2], 3000 - 150 * k)
    for qa, qb in pairs:
        await env.ring("A", qa)
        await env.ring("B", qb)
    await env.drain(timeout_ns=1_000_000.0)
    env.result = dict(set_a=context_set(mine[0], bits), set_b=context_set(theirs[0], bits))
    await env.finish()


# --------------------------------------------------------------------------- duplicate READ
async def _probe_while_held(env, probe, started, label):
    """Eight inline SENDs of the probe QP, all received within the probe limit while B's link is
    still held, and no READ response or atomic answer leaving B from the hold's start until then."""
    recs = [env.post_message("A", probe, SEND, 64, inline=True, dst_mr=probe.sink, dst_offset=64 * k,
                             recv_size=64) for k in range(PROBE_SENDS)]
    await env.ring("A", probe)
    if started is None:
        return recs
    if env.sim.now() - started > HOLD_NS - PROBE_LIMIT_NS - 5000.0:
        env.problems.add(f"the case took {(env.sim.now() - started) / 1000:.1f} us to set up, too long for the hold")
        return recs
    # The probe's receive CQ can be shared with the case's QPs, so poll until the probe's own CQEs
    # are all in or the limit is up
    peer = env.b.qps[probe.peer]
    received, begin = 0, env.sim.now()
    while received < PROBE_SENDS:
        left = begin + PROBE_LIMIT_NS - env.sim.now()
        got = await env.b.poll_cq(peer.rcq, PROBE_SENDS - received, timeout_ns=left) if left > 0 else []
        if not got:
            break
        received += sum(1 for c in got if c["qpn"] == peer.qpn and c["is_recv"])
    if received < PROBE_SENDS:
        arrived = sum(1 for e in requests_of(env, probe) if e.action != "drop")
        env.problems.add(f"{received} of {PROBE_SENDS} SENDs of QP {probe.qpn} received within "
                         f"{PROBE_LIMIT_NS / 1000:.0f} us ({arrived} arrived) while {label}")
    early = [e for e in env.events if e.direction == "BA" and e.packet is not None and e.action != "inject"
             and e.packet.op in pk.RESPONSE_OPS and e.packet.op != pk.ACKNOWLEDGE
             and started <= e.left_ns < env.sim.now()]
    if early:
        env.problems.add(f"{len(early)} READ responses or atomic answers left B while its link was held")
    return recs


async def ack_behind_dup_read(env, build):
    """An RC QP posts a 2 KB READ and a SEND behind it. The link drops the READ's responses once,
    so the SEND's ACK is an implicit NAK and the requester sends the READ and the SEND again: a
    duplicate READ at the responder, and a duplicate SEND whose ACK is owed behind its response.
    B's link is held from the resent READ for a while, so the duplicate's response waits. The ACK
    must leave after the READ's last response packet, and SENDs of another QP are all received
    while the link is held."""
    await env.setup()
    mtu = 1024
    probe = await _probe_qp(env, 358)
    qa, _ = await env.connect(SVC_RC, 360, 361, mtu=MTU_CODES[mtu], timeout=14)
    read_psn = qa.start_psn
    send_psn = pk.psn_add(read_psn, 2)
    env.dirs["BA"].rules.append([lambda i, p: p.dest_qp == 360 and p.op in pk.RESPONSE_OPS
                                 and p.op != pk.ACKNOWLEDGE, "drop", 2])
    post_read(env, "A", qa, 2 * mtu)
    env.post_message("A", qa, SEND, 64)
    await env.ring("A", qa)
    again = lambda: [e for e in requests_of(env, qa) if e.packet.op == pk.READ_REQUEST]  # noqa: E731
    if not await wait_until(env, lambda: len(again()) >= 2, 200_000.0, 30.0):
        env.problems.add("the READ was never sent again")
        await finish(env)
        return
    started = await _hold_responses(env)
    resent = again()[1]
    await _probe_while_held(env, probe, started, "the duplicate READ's response waited behind B's held link")
    await env.drain(timeout_ns=500_000.0)
    after = [(e.packet.op, e.packet.psn) for e in responses(env, qa) if e.left_ns >= resent.left_ns]
    last = pk.psn_add(read_psn, 1)
    end = next((i for i, (op, psn) in enumerate(after) if op == pk.READ_RESP_LAST and psn == last), None)
    acks = [i for i, (op, psn) in enumerate(after) if op == pk.ACKNOWLEDGE and pk.psn_diff(psn, send_psn) >= 0]
    if end is None or not acks or acks[0] < end:
        env.problems.add(f"responses after the resent READ {[(hex(op), hex(psn)) for op, psn in after]}: the SEND's "
                         "ACK must follow the READ's last response")
    await finish(env)


# --------------------------------------------------------------------------- SEND with Invalidate
async def send_inv_other_qps(env, build, others=4, per_qp=4):
    """QP W streams a 256 KB WRITE into region K of B. Once some of it has landed, QP I sends a SEND
    with Invalidate of K, so the invalidation waits for the WRITE's translated accesses, and four
    other QPs send four inline SENDs each right behind it. Their SENDs get no RNR NAK, and each
    receive CQE is written within three host reads and the lock stage time of the 16 SENDs of its
    arrival at B, without waiting for the invalidation. W's WRITE may be cut by the invalidation,
    and then completes with a remote access error. QP I is warmed like the others, so its SEND
    with Invalidate holds nothing behind it with cache misses of its own (its context, address
    handle and receive region) before it waits for the invalidation."""
    await env.setup()
    mtu = 4096
    bound_ns = 3 * host_read_ns(env) + others * per_qp * LOCK_STAGE_NS
    qw, _ = await env.connect(SVC_RC, 370, 371, mtu=MTU_CODES[mtu], cqn_a=6)
    qi, _ = await env.connect(SVC_RC, 372, 373, mtu=MTU_CODES[mtu], rcqn_b=7)
    rest = []
    for i in range(others):
        qa, _ = await env.connect(SVC_RC, 374 + 2 * i, 375 + 2 * i, mtu=MTU_CODES[mtu], cqn_b=8)
        rest.append(qa)
    shares = [Shared(env, "A", qa, per_qp + 1, 64) for qa in rest]
    inv_share = Shared(env, "A", qi, 2, 64)
    await warm(env, shares + [inv_share])
    for cqn in (7, 8):
        watch_ring(env, "B", env.b.cqs[cqn])
    length = 64 * mtu
    region = env.b.reg_mr(length)
    _watch(env, "B", region)
    data = env.payload(length)
    write = env.post_message("A", qw, WRITE, length, dst_mr=region, data=data)
    write.may_be_lost = True
    at = inv_share._slot()
    env.post_message("A", qi, SEND_INV, 64, imm=region.key, src_mr=inv_share.local, src_offset=at,
                     dst_mr=inv_share.remote, dst_offset=at, recv_size=64)
    for share in shares:
        for _ in range(per_qp):
            share.send(64, inline=True)
    await env.ring("A", qw)
    await _arrived(env, qw, 4)
    await env.ring("A", qi)
    for qa in rest:
        await env.ring("A", qa)
    await env.drain(timeout_ns=1_000_000.0)
    cqe = next((c for c in qw.cq.polled if c["qpn"] == qw.qpn and not c["is_recv"]), None)
    reported = cqe_written_ns(env, "B", env.b.cqs[7], 1)
    placed = _check_cut(env, "WRITE", region, data, mtu, "B", reported)
    if cqe is not None:
        if cqe["status"] not in (0, 10) or (cqe["status"] == 0) != (placed == length // mtu):
            env.problems.add(f"WRITE completed with status {cqe['status']} after {placed} of {length // mtu} packets "
                             "landed")
        write.expect_status = cqe["status"]
    _key_invalidated(env, env.b, region, "SEND with Invalidate")
    rnr = [e for qa in rest for e in responses(env, qa) if e.packet.op == pk.ACKNOWLEDGE
           and e.packet.aeth[0] >> 5 == pk.AETH_RNR]
    if rnr:
        env.problems.add(f"{len(rnr)} RNR NAKs to the other QPs, first to QP {rnr[0].packet.dest_qp} at psn "
                         f"{rnr[0].packet.psn:#x}")
    await env.expect_counter("B", "CntRnrNaks", 0)
    worst = 0.0
    for qa in rest:
        worst = max(worst, check_recv_latency(env, "SEND", qa, bound_ns, skip=1))
    if env.mode == "rtl":
        sent = first_request(env, qi, pk.psn_add(qi.start_psn, 1))
        arrival = env.arrival_ns(sent) if sent is not None else None
        env.result = dict(worst_recv_cqe_us=worst / 1000, recv_bound_us=bound_ns / 1000)
        if arrival is not None and reported is not None:
            env.result["invalidation_us"] = (reported - arrival) / 1000
    await env.finish(counters=False)


# --------------------------------------------------------------------------- event queue errors
async def _completion_event(env, queue, qa, cqn, label, expected):
    """Arm B's CQ, send one SEND to it, and match the queue's new entries with the model's of that
    queue and with the test's."""
    await queue.arm(cqn, ARM_ANY)
    env.post_message("A", qa, SEND, 64)
    await env.ring("A", qa)
    await env.drain(timeout_ns=200_000.0)
    await env.sim.sleep(2000.0)
    raised = queue.model_events()
    model = event_keys(raised[queue.model_cursor:])
    queue.model_cursor = len(raised)
    got = event_keys(queue.poll())
    if model != expected:
        env.problems.add(f"{label}: model raised {model} on queue {queue.eqn}, the test expects {expected}")
    if got != model:
        env.problems.add(f"{label}: queue {queue.eqn} entries {got}, model {model}")
    await queue.consume()


async def _eq_ctrl(env, queue):
    return await env.b.dev.reg_read(queue.reg(REG_EQ_CTRL))


async def _expect_bits(env, queue, label, err, msi_err):
    value = await _eq_ctrl(env, queue)
    model = env.sides["B"].model.reg_read(queue.reg(REG_EQ_CTRL))
    got = (bool(value & EQ_ERR), bool(value & MSI_ERR))
    if got != (err, msi_err) or value != model:
        env.problems.add(f"{label}: queue {queue.eqn} EQ_CTRL {value:#x} (EQ_ERR, MSI_ERR) {got}, expected "
                         f"{(err, msi_err)}, model {model:#x}")


async def _expect_counts(env, label, **expected):
    model = env.sides["B"].model
    from model.pkgdefs import PKG_DEFS as P

    for name, value in expected.items():
        got = await env.b.counter(name)
        held = model.counters[P.enums["counter_e"][name]]
        if got != value or held != value:
            env.problems.add(f"{label}: B {name} = {got}, model {held}, expected {value}")


async def eq_write_error(env, build):
    """Two event queues on B, fed by COMPLETION events of two armed CQs. The host fails one entry
    write of queue 0: EQ_ERR (bit 10 of its EQ_CTRL) is set, the queue's later events are dropped
    and counted in EVENT_DROPS while queue 1 takes its own, and clearing EQ_EN clears EQ_ERR and
    setting it again restores the queue from entry 0. Then the host fails one MSI write of queue
    1: MSI_ERR (bit 11) is set, its entries go on, the next MSI is written, and clearing EQ_EN
    clears MSI_ERR. HOST_ERRORS counts both failures."""
    await env.setup()
    q0 = EventQueue(env, "B", 4, msi=True, eqn=0)
    q1 = EventQueue(env, "B", 4, msi=True, eqn=1)
    for queue in (q0, q1):
        await queue.start()
    monitor = WriteMonitor(env, "B") if env.mode == "rtl" else None
    if env.mode == "rtl":
        env.sides["B"].host.watched += [(q.msi_addr, q.msi_addr + 4) for q in (q0, q1)]
    await env.b.create_cq(70, 6, eqn=0)
    await env.b.create_cq(71, 6, eqn=1)
    qa0, _ = await env.connect(SVC_RC, 380, 381, mtu=MTU_CODES[1024], cqn_b=70)
    qa1, _ = await env.connect(SVC_RC, 382, 383, mtu=MTU_CODES[1024], cqn_b=71)
    ok0, ok1 = [(EV_COMPLETION, 70, 0)], [(EV_COMPLETION, 71, 0)]
    await _completion_event(env, q0, qa0, 70, "queue 0 before the failure", ok0)
    await _completion_event(env, q1, qa1, 71, "queue 1 before the failure", ok1)
    await _expect_counts(env, "before the failures", CntHostErrors=0, CntEventDrops=0)

    # a failed entry write stops queue 0
    slot = q0.base + 16 * (q0.ci & ((1 << q0.log_size) - 1))
    fail_host(env, "B", writes=[(slot, slot + 16)])
    await _completion_event(env, q0, qa0, 70, "queue 0 entry write fails", [])
    await _expect_bits(env, q0, "after the failed entry", True, False)
    await _expect_counts(env, "after the failed entry", CntHostErrors=1, CntEventDrops=0)
    for k in range(2):
        await _completion_event(env, q0, qa0, 70, f"queue 0 in error, event {k}", [])
        await _completion_event(env, q1, qa1, 71, f"queue 1 beside it, event {k}", ok1)
    await _expect_counts(env, "queue 0 in error", CntHostErrors=1, CntEventDrops=2)
    await _expect_bits(env, q1, "queue 1 beside queue 0 in error", False, False)

    # clearing EQ_EN clears EQ_ERR, and setting it again restores the queue
    await q0.control(False, True)
    await _expect_bits(env, q0, "after EQ_EN = 0", False, False)
    for model in {id(m): m for m in (env.sides["B"].model, getattr(env, "engines", {}).get("B"))
                  if m is not None}.values():
        model.write_errors.remove((slot, slot + 16))
    if env.mode == "rtl":
        env.sides["B"].host.write_errors.remove((slot, slot + 16))
    await q0.start()
    await _completion_event(env, q0, qa0, 70, "queue 0 enabled again", ok0)

    # a failed MSI write of queue 1
    fail_host(env, "B", writes=[(q1.msi_addr, q1.msi_addr + 4)])
    await _completion_event(env, q1, qa1, 71, "queue 1 MSI fails", ok1)
    await _expect_bits(env, q1, "after the failed MSI", False, True)
    await _expect_counts(env, "after the failed MSI", CntHostErrors=2, CntEventDrops=2)
    for model in {id(m): m for m in (env.sides["B"].model, getattr(env, "engines", {}).get("B"))
                  if m is not None}.values():
        model.write_errors.remove((q1.msi_addr, q1.msi_addr + 4))
    if env.mode == "rtl":
        env.sides["B"].host.write_errors.remove((q1.msi_addr, q1.msi_addr + 4))
    q1.msi_data ^= 0x5500
    await env.b.dev.reg_write(q1.reg(REG_MSI_DATA), q1.msi_data)
    msis_before = len(monitor.within([(q1.msi_addr & ~0x3F, (q1.msi_addr & ~0x3F) + 64)])) if monitor else 0
    await _completion_event(env, q1, qa1, 71, "queue 1 after the failed MSI", ok1)
    got = int.from_bytes(env.b.mem.read(q1.msi_addr, 4), "little")
    if got != q1.msi_data:
        env.problems.add(f"the MSI after the failed one wrote {got:#x}, expected {q1.msi_data:#x}")
    if monitor is not None:
        msis = len(monitor.within([(q1.msi_addr & ~0x3F, (q1.msi_addr & ~0x3F) + 64)]))
        if msis <= msis_before:
            env.problems.add("no MSI of queue 1 was issued after the failed one")
    await _expect_bits(env, q1, "MSI_ERR is sticky", False, True)
    await q1.control(False, True)
    await _expect_bits(env, q1, "after EQ_EN = 0 on queue 1", False, False)
    await _expect_counts(env, "at the end", CntHostErrors=2, CntEventDrops=2)
    await env.finish()


# --------------------------------------------------------------------------- deferred READs
async def rd_dup_atomic_behind_deferred(env, build, reads=7, length=64 << 10):
    """QP D runs a fetch-and-add to its end. Then five QPs fill the read-response window while B's
    link is held, QP C posts seven 64 KB READs, which are all deferred, and a fetch-and-add behind
    them, and D posts three 64 KB READs, deferred too. The test puts a copy of each QP's atomic
    request on the link, C's while its atomic is still pending and D's long after its atomic was
    answered, so B meets duplicate atomics of QPs with deferred READs, and D's must be answered
    from the replay cache. READs of QP Z follow. SENDs of another QP are all received while the
    link is held, each atomic runs once, and every READ completes with its data."""
    await env.setup()
    probe = await _probe_qp(env, 390)
    target_c, target_d = atomic_region(env.b, 8), atomic_region(env.b, 8)
    qd, _ = await env.connect(SVC_RC, 386, 387, mtu=MTU_CODES[4096], max_rd_atomic=15, timeout=14)
    add_d = post_atomic(env, "A", qd, W_FETCH_ADD, target_d, 0, swap_add=6)
    await env.a.ring_sq(qd)
    await env.drain()
    pairs, _ = await _fill_window(env, 392)
    qc, _ = await env.connect(SVC_RC, 398, 399, mtu=MTU_CODES[4096], max_rd_atomic=15, timeout=14)
    for _ in range(reads):
        post_read(env, "A", qc, length)
    add_c = post_atomic(env, "A", qc, W_FETCH_ADD, target_c, 0, swap_add=9)
    for _ in range(3):
        post_read(env, "A", qd, length)
    qz = await _followers(env, 388)
    started = await _hold_responses(env)
    await _ring_all(env, pairs, 8)
    await _ring_all(env, [qc], reads + 1)
    await _ring_all(env, [qd], 4)
    atomic_c = request_packet(env, qc, pk.psn_add(qc.start_psn, 16 * reads))
    atomic_d = request_packet(env, qd, qd.start_psn)
    if any(p is None or p.op != pk.FETCH_ADD for p in (atomic_c, atomic_d)):
        env.problems.add(f"the atomics of QPs C and D never left ({atomic_c}, {atomic_d})")
    else:
        env.inject("AB", atomic_c.copy(raw=None))
        env.inject("AB", atomic_d.copy(raw=None))
        await env.sim.sleep(500.0)
    await _ring_all(env, [qz], 3)
    await _probe_while_held(env, probe, started, "duplicate atomics met deferred READs")
    await env.drain(timeout_ns=2_000_000.0)
    for label, add, target, value in (("C", add_c, target_c, 9), ("D", add_d, target_d, 6)):
        expect_values(env, f"QP {label} fetch-and-add returned", returned(add), 0)
        expect_values(env, f"QP {label} counter", word(target), value)
    replies = [e for e in responses(env, qd) if e.packet.op == pk.ATOMIC_ACK]
    if env.mode == "rtl" and len(replies) != 2:
        env.problems.add(f"QP D's atomic was answered {len(replies)} times, expected twice (the duplicate from "
                         "the replay cache)")
    env.result = dict(dup_drops=await env.b.counter("CntDupDrops"), dup_requests=await env.b.counter("CntDupRequests"))
    await finish(env)


SCENARIOS_LOAD = {
    "long_read_beside_others": (long_read_beside_others, {}),
    "long_read_16m_beside_others": (long_read_16m_beside_others, {}),
    "atomics_beside_sends": (atomics_beside_sends, {}),
    "atomics_beside_held_send": (atomics_beside_held_send, {}),
    "local_invalidate_under_traffic": (local_invalidate_under_traffic, {}),
    "ctx_set_collision": (ctx_set_collision, {}),
    "ack_behind_dup_read": (ack_behind_dup_read, {}),
    "send_inv_other_qps": (send_inv_other_qps, {}),
    "eq_write_error": (eq_write_error, {}),
    "rd_dup_atomic_behind_deferred": (rd_dup_atomic_behind_deferred, {}),
}
