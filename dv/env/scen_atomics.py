"""READs of every MTU, and atomics whose returned values the test works out from send-queue order."""

from env.scen_read import atomic_region, expect_values, finish, post_atomic, post_read, returned, set_word, word
from model import packet as pk
from model.endpoint import SVC_RC
from model.read_atomic import MASK64, W_CMP_SWAP, W_FETCH_ADD

MTU_CODES = {256: 1, 512: 2, 1024: 3, 2048: 4, 4096: 5}


def _apply(op, value, swap_add, compare):
    """The word after an atomic, computed by the test."""
    if op == W_FETCH_ADD:
        return (value + swap_add) & MASK64
    return swap_add if value == compare else value


async def atomics_every_mtu(env, build):
    """At every MTU and both ways, READs of 0 and 1 B, a compare-and-swap that hits, one that
    misses, a fetch-and-add that carries past 2^32 and a READ of two MTUs behind them. The
    returned values and the targets are checked against values the test computes."""
    await env.setup()
    rng = env.rng
    expected = []
    qpn = 40
    for mtu, code in MTU_CODES.items():
        qa, qb = await env.connect(SVC_RC, qpn, qpn + 1, mtu=code)
        qpn += 2
        for src, qp, peer in (("A", qa, env.b), ("B", qb, env.a)):
            target = atomic_region(peer, 16)
            first, second = rng.getrandbits(64), (1 << 32) - 3
            set_word(target, 0, first)
            set_word(target, 8, second)
            post_read(env, src, qp, 0)
            post_read(env, src, qp, 1)
            swap = rng.getrandbits(64)
            hit = post_atomic(env, src, qp, W_CMP_SWAP, target, 0, swap_add=swap, compare=first)
            miss = post_atomic(env, src, qp, W_CMP_SWAP, target, 8, swap_add=swap, compare=second ^ 1)
            add = post_atomic(env, src, qp, W_FETCH_ADD, target, 8, swap_add=7)
            post_read(env, src, qp, 2 * mtu + 3)
            label = f"{src} at MTU {mtu}"
            expected += [(f"{label}: compare-and-swap that hits returned", lambda r=hit: returned(r), first),
                         (f"{label}: compare-and-swap that misses returned", lambda r=miss: returned(r), second),
                         (f"{label}: fetch-and-add returned", lambda r=add: returned(r), second),
                         (f"{label}: word 0", lambda t=target: word(t, 0), swap),
                         (f"{label}: word 1", lambda t=target: word(t, 8), second + 7)]
        await env.ring("A", qa, rq=False)
        await env.ring("B", qb, rq=False)
    await env.drain()
    for label, read_back, value in expected:
        expect_values(env, label, read_back(), value)
    await finish(env)


async def read_large_every_mtu(env, build):
    """READs of 2 MiB and a few bytes at the MTUs that read_large leaves out, all at once (run with
    a fast host)."""
    await env.setup()
    qpn = 60
    for k, mtu in enumerate((512, 1024, 2048)):
        qa, _ = await env.connect(SVC_RC, qpn, qpn + 1, mtu=MTU_CODES[mtu])
        qpn += 2
        post_read(env, "A", qa, (2 << 20) + 2 * k + 1)
        await env.ring("A", qa, rq=False)
    await env.drain(timeout_ns=4_000_000.0)
    await finish(env)


async def lossy_random_atomics(env, build, qps=2, messages=20, drop=0.02, corrupt=0.015, duplicate=0.02):
    """Compare-and-swap and fetch-and-add mixed with READs, SENDs and WRITEs both ways through a
    link that drops, corrupts and duplicates. Each QP works on a word of its own, so the test
    knows every returned value and the final word from the QP's send-queue order."""
    await env.setup()
    for d in env.dirs.values():
        d.faults.drop, d.faults.corrupt, d.faults.duplicate = drop, corrupt, duplicate
    rng = env.rng
    targets = {"A": atomic_region(env.b, 8 * qps), "B": atomic_region(env.a, 8 * qps)}
    pairs = []
    for i in range(qps):
        mtu = (256, 512, 1024, 2048, 4096)[(i + 2 * env.cfg.seed) % 5]
        psn = rng.choice((None, (1 << 24) - 3))
        pair = await env.connect(SVC_RC, 300 + 2 * i, 301 + 2 * i, mtu=MTU_CODES[mtu], sq_log=7, rq_log=7,
                                 timeout=3, retry=7, rnr_retry=7, psn_a=psn, psn_b=psn)
        pairs.append((mtu, pair))
    values = {}
    for src in targets:
        for i in range(qps):
            values[(src, i)] = rng.getrandbits(64)
            set_word(targets[src], 8 * i, values[(src, i)])
    atomics = []
    for _ in range(messages):
        for i, (mtu, (qa, qb)) in enumerate(pairs):
            for src, qp in (("A", qa), ("B", qb)):
                kind = rng.random()
                if kind < 0.35:
                    value = values[(src, i)]
                    if kind < 0.12:
                        op, swap_add, compare = W_CMP_SWAP, rng.getrandbits(64), value
                    elif kind < 0.2:
                        op, swap_add, compare = W_CMP_SWAP, rng.getrandbits(64), value ^ (1 << rng.randrange(64))
                    else:
                        op, swap_add, compare = W_FETCH_ADD, rng.getrandbits(rng.choice((8, 40, 64))), 0
                    rec = post_atomic(env, src, qp, op, targets[src], 8 * i, swap_add=swap_add, compare=compare)
                    atomics.append((src, i, rec, value))
                    values[(src, i)] = _apply(op, value, swap_add, compare)
                elif kind < 0.5:
                    post_read(env, src, qp, rng.choice((0, 1, mtu, rng.randrange(1, 4 * mtu))))
                else:
                    length = rng.choice((0, 4, 64, rng.randrange(1, 3 * mtu + 2)))
                    env.post_message(src, qp, rng.choice((0, 1, 3, 4)), length, signaled=rng.random() < 0.8,
                                     inline=length <= 64 and rng.random() < 0.5)
    for mtu, (qa, qb) in pairs:
        await env.ring("A", qa)
        await env.ring("B", qb)
    await env.drain(timeout_ns=800_000.0)
    for src, i, rec, value in atomics:
        expect_values(env, f"{src} QP pair {i} atomic idx {rec.idx} returned", returned(rec), value)
    for (src, i), value in values.items():
        expect_values(env, f"{src} word {i}", word(targets[src], 8 * i), value)
    if not any(env.dirs[d].stats["dropped"] for d in env.dirs):
        env.problems.add("the link dropped nothing; change the seed or the rates")
    await finish(env)


async def lossy_reads_atomics_mixed(env, build, qps=4, messages=14, drop=0.03):
    """READs over several MTUs, compare-and-swap, fetch-and-add, SENDs and WRITEs both ways on four
    RC QPs, through a link that only drops, about 3% of the packets each way, responses included.
    Each QP has one READ or atomic in flight, as one responder resource allows. The returned
    values and final words come from send-queue order, and the finish compares every completion
    and the host memory with the models."""
    await env.setup()
    for d in env.dirs.values():
        d.faults.drop = drop
    rng = env.rng
    targets = {"A": atomic_region(env.b, 8 * qps), "B": atomic_region(env.a, 8 * qps)}
    mtus = (256, 1024, 2048, 4096)
    pairs = []
    for i in range(qps):
        mtu = mtus[(i + env.cfg.seed) % len(mtus)]
        psn = rng.choice((None, (1 << 24) - 4))
        pair = await env.connect(SVC_RC, 40 + 2 * i, 41 + 2 * i, mtu=MTU_CODES[mtu], sq_log=7, rq_log=7,
                                 timeout=3, retry=7, rnr_retry=7, max_rd_atomic=1, psn_a=psn, psn_b=psn)
        pairs.append((mtu, pair))
    values = {}
    for src in targets:
        for i in range(qps):
            values[(src, i)] = rng.getrandbits(64)
            set_word(targets[src], 8 * i, values[(src, i)])

    atomics = []
    for _ in range(messages):
        for i, (mtu, (qa, qb)) in enumerate(pairs):
            for src, qp in (("A", qa), ("B", qb)):
                kind = rng.random()
                if kind < 0.3:
                    post_read(env, src, qp, rng.choice((1, mtu, mtu + 1, rng.randrange(2 * mtu, 5 * mtu))))
                elif kind < 0.5:
                    value = values[(src, i)]
                    if kind < 0.36:
                        op, swap_add, compare = W_CMP_SWAP, rng.getrandbits(64), value
                    elif kind < 0.4:
                        op, swap_add, compare = W_CMP_SWAP, rng.getrandbits(64), value ^ (1 << rng.randrange(64))
                    else:
                        op, swap_add, compare = W_FETCH_ADD, rng.getrandbits(rng.choice((8, 40, 64))), 0
                    rec = post_atomic(env, src, qp, op, targets[src], 8 * i, swap_add=swap_add, compare=compare)
                    atomics.append((src, i, rec, value))
                    values[(src, i)] = _apply(op, value, swap_add, compare)
                else:
                    length = rng.choice((4, 64, rng.randrange(1, 3 * mtu + 2)))
                    env.post_message(src, qp, rng.choice((0, 1, 3, 4)), length, signaled=rng.random() < 0.8,
                                     inline=length <= 64 and rng.random() < 0.5)
    for mtu, (qa, qb) in pairs:
        await env.ring("A", qa)
        await env.ring("B", qb)
    await env.drain(timeout_ns=2_000_000.0)

    for src, i, rec, value in atomics:
        expect_values(env, f"{src} QP pair {i} atomic idx {rec.idx} returned", returned(rec), value)
    for (src, i), value in values.items():
        expect_values(env, f"{src} word {i}", word(targets[src], 8 * i), value)
    lost = {(direction, packet.op in pk.RESPONSE_OPS) for direction, action, packet in env.link_log
            if action == "drop"}
    if not any(response for _, response in lost) or not any(not response for _, response in lost):
        env.problems.add(f"the link dropped no {'response' if lost else 'packet'}; change the seed or the rate")
    await finish(env)


async def duplicate_read_behind_atomics(env, build):
    """Two QPs queue atomics at once while the responder's host reads take 2 us. Behind the
    fetch-and-add of one of them come a WRITE, a SEND and a 1 B READ whose request the link
    duplicates, so the copy arrives while the atomic waits. Every request is answered, the
    duplicate READ again, and the atomics return values the test computes."""
    await env.setup()
    qa, _ = await env.connect(SVC_RC, 302, 303, mtu=MTU_CODES[1024])
    qc, _ = await env.connect(SVC_RC, 300, 301, mtu=MTU_CODES[1024])
    target = atomic_region(env.b, 16)
    set_word(target, 0, 5)
    set_word(target, 8, 9)
    swaps = [post_atomic(env, "A", qc, W_CMP_SWAP, target, 8, swap_add=9 + k + 1, compare=9 + k) for k in range(4)]
    add = post_atomic(env, "A", qa, W_FETCH_ADD, target, 0, swap_add=3)
    env.post_message("A", qa, 3, 4)
    env.post_message("A", qa, 0, 4)
    post_read(env, "A", qa, 1)
    env.dirs["AB"].rules.append([lambda i, p: p.dest_qp == 303 and p.op == pk.READ_REQUEST, "duplicate", 1])
    await env.ring("A", qc, rq=False)
    await env.ring("A", qa)
    last = post_atomic(env, "A", qc, W_CMP_SWAP, target, 8, swap_add=77, compare=13)
    await env.ring("A", qc, rq=False)
    await env.drain(timeout_ns=200_000.0)
    expect_values(env, "values returned to the compare-and-swaps", [returned(r) for r in swaps + [last]],
                  [9, 10, 11, 12, 13])
    expect_values(env, "fetch-and-add returned", returned(add), 5)
    expect_values(env, "counter", word(target, 0), 8)
    expect_values(env, "swapped word", word(target, 8), 77)
    await finish(env)


async def send_between_atomics(env, build):
    """Fetch-and-adds of two QPs on one word run one after another while the responder's host reads
    take 2 us. Behind its two fetch-and-adds one QP sends an inline SEND and a compare-and-swap on
    another word, so the SEND is classified with atomics of its QP open and the compare-and-swap is
    counted before the SEND is placed. The SEND waits only for the atomics before it, and every
    request completes."""
    await env.setup()
    qa, _ = await env.connect(SVC_RC, 304, 305, mtu=MTU_CODES[1024])
    qc, _ = await env.connect(SVC_RC, 306, 307, mtu=MTU_CODES[1024])
    target = atomic_region(env.b, 16)
    set_word(target, 0, 5)
    set_word(target, 8, 9)
    adds = [(post_atomic(env, "A", qc, W_FETCH_ADD, target, 0, swap_add=1 << k), 1 << k) for k in range(4)]
    adds += [(post_atomic(env, "A", qa, W_FETCH_ADD, target, 0, swap_add=1 << k), 1 << k) for k in range(4, 6)]
    env.post_message("A", qa, 0, 16, inline=True)
    swap = post_atomic(env, "A", qa, W_CMP_SWAP, target, 8, swap_add=77, compare=9)
    await env.ring("A", qc, rq=False)
    await env.ring("A", qa)
    await env.drain(timeout_ns=200_000.0)
    # The two QPs' adds interleave in any order, but each one returns the counter as the one
    # before it in that order left it
    chain = sorted((returned(rec), add) for rec, add in adds)
    expect_values(env, "fetch-and-adds returned", [value for value, _ in chain],
                  [5 + sum(add for _, add in chain[:k]) for k in range(len(chain))])
    expect_values(env, "counter", word(target, 0), 5 + 63)
    expect_values(env, "compare-and-swap returned", returned(swap), 9)
    expect_values(env, "swapped word", word(target, 8), 77)
    await finish(env)


async def atomics_nine_qps_sends(env, build, qps=9):
    """Nine QPs each send a fetch-and-add on a word of their own and a SEND behind it, all at once,
    while the responder's host reads take 2 us. Every atomic returns the word's first value and
    leaves the sum, and each SEND's receive CQE is written at the responder only after its own QP's
    atomic has written its word."""
    await env.setup()
    target = atomic_region(env.b, 8 * qps)
    pairs, adds = [], []
    for i in range(qps):
        qa, qb = await env.connect(SVC_RC, 200 + 2 * i, 201 + 2 * i, mtu=MTU_CODES[1024])
        pairs.append((qa, qb))
        set_word(target, 8 * i, 1000 * i)
        adds.append(post_atomic(env, "A", qa, W_FETCH_ADD, target, 8 * i, swap_add=i + 1))
        env.post_message("A", qa, 0, 32)
    if env.mode == "rtl":
        watched = env.sides["B"].host.watched
        watched.extend((a, a + n) for a, n in target.pieces(0, 8 * qps))
        cqs = {qb.rcq.base: qb.rcq for _, qb in pairs}
        watched.extend((cq.base, cq.base + 32 * cq.size) for cq in cqs.values())
    for qa, _ in pairs:
        await env.ring("A", qa)
    await env.drain(timeout_ns=400_000.0)
    for i, rec in enumerate(adds):
        expect_values(env, f"QP {200 + 2 * i} fetch-and-add returned", returned(rec), 1000 * i)
        expect_values(env, f"QP {200 + 2 * i} word", word(target, 8 * i), 1000 * i + i + 1)
    if env.mode == "rtl":
        log = env.sides["B"].host.watch_log
        for i, (_, qb) in enumerate(pairs):
            word_at = target.pieces(8 * i, 8)[0][0]
            wrote = min((t for t, a, n, _ in log if a <= word_at < a + n), default=None)
            # the QP's receive CQE in the CQ the nine QPs share, found by its place in what was polled
            cq = qb.rcq
            position = next((k for k, c in enumerate(cq.polled) if c["qpn"] == qb.qpn and c["is_recv"]), None)
            cqe_time = None
            if position is not None:
                slot = cq.base + 32 * (position % cq.size)
                times = [t for t, a, n, _ in log if a <= slot < a + n]
                passes = position // cq.size
                cqe_time = times[passes] if len(times) > passes else None
            if wrote is None or cqe_time is None or cqe_time < wrote:
                env.problems.add(f"QP {qb.qpn}: SEND completed at {cqe_time} ns, its atomic wrote at {wrote} ns")
    await finish(env)


async def atomics_two_qps_in_flight(env, build, first=32, second=8):
    """Two QPs keep up to 16 fetch-and-adds each in flight at once, each QP on a word of its own, 32
    and 8 in all. Atomics of one QP on one word run in send-queue order, so each returns the
    running sum of the adds before it."""
    await env.setup()
    qa, _ = await env.connect(SVC_RC, 360, 361, mtu=MTU_CODES[1024], max_rd_atomic=16)
    qc, _ = await env.connect(SVC_RC, 362, 363, mtu=MTU_CODES[1024], max_rd_atomic=16)
    target = atomic_region(env.b, 16)
    set_word(target, 0, 0)
    set_word(target, 8, 0)
    adds_a = [(post_atomic(env, "A", qa, W_FETCH_ADD, target, 0, swap_add=k + 1), k + 1) for k in range(first)]
    adds_c = [(post_atomic(env, "A", qc, W_FETCH_ADD, target, 8, swap_add=k + 1), k + 1) for k in range(second)]
    await env.ring("A", qa, rq=False)
    await env.ring("A", qc, rq=False)
    await env.drain(timeout_ns=400_000.0)
    for label, adds, offset in (("QP 360", adds_a, 0), ("QP 362", adds_c, 8)):
        total = 0
        for k, (rec, add) in enumerate(adds):
            expect_values(env, f"{label} fetch-and-add {k} returned", returned(rec), total)
            total += add
        expect_values(env, f"{label} word", word(target, offset), total)
    await finish(env)


SCENARIOS_ATOMICS = {
    "atomics_every_mtu": (atomics_every_mtu, {}),
    "lossy_random_atomics": (lossy_random_atomics, {}),
    "lossy_reads_atomics_mixed": (lossy_reads_atomics_mixed, {}),
    "duplicate_read_behind_atomics": (duplicate_read_behind_atomics, dict(host_latency_ns=2000.0)),
    "send_between_atomics": (send_between_atomics, dict(host_latency_ns=2000.0)),
    "atomics_nine_qps_sends": (atomics_nine_qps_sends, dict(host_latency_ns=2000.0)),
    "atomics_two_qps_in_flight": (atomics_two_qps_in_flight, {}),
    "read_large_every_mtu": (read_large_every_mtu, dict(host_latency_ns=100.0)),
}
