"""Test programs, each run on two models or on two engines through the same environment.

Each scenario takes (env, build) where build holds the build parameters, and ends with
env.finish(), which raises on any difference from the intent or the model.
"""

from env import link as ln
from env.env import LID_B, Config
from env.driver import Mr
from env.events import check_event_writes
from model.events import EVENT_BYTES
from model import packet as pk
from model.endpoint import S_KEY, SVC_RC, SVC_UC, SVC_UD
from model.pkgdefs import PKG_DEFS as P

SEND, SEND_IMM, SEND_INV, WRITE, WRITE_IMM = 0, 1, 2, 3, 4
MTU_CODES = {256: 1, 512: 2, 1024: 3, 2048: 4, 4096: 5}


async def run_messages(env, qp, src, items, batch=None, **kw):
    """Post (op, length) items on qp from src, ringing every batch WQEs, and drain."""
    batch = batch or (1 << 5)
    for i, (op, length) in enumerate(items):
        env.post_message(src, qp, op, length, **kw)
        if (i + 1) % batch == 0:
            await env.ring(src, qp)
            await env.drain()
    await env.ring(src, qp)


def lengths_around(mtu):
    return [0, 1, mtu - 1, mtu, mtu + 1]


# --------------------------------------------------------------------------- basic
async def basic_ops(env, build):
    """SEND, SEND with immediate, WRITE, WRITE with immediate at 0, 1, MTU-1, MTU and MTU+1 B,
    both directions, RC and UC."""
    await env.setup()
    mtu = 1024
    for svc, qpn_a, qpn_b in ((SVC_RC, 2, 3), (SVC_UC, 4, 5)):
        qa, qb = await env.connect(svc, qpn_a, qpn_b, mtu=MTU_CODES[mtu], sq_log=6, rq_log=6)
        items = [(op, n) for op in (SEND, SEND_IMM, WRITE, WRITE_IMM) for n in lengths_around(mtu)]
        for i, (op, n) in enumerate(items):
            env.post_message("A", qa, op, n, solicited=bool(i % 3 == 0))
            env.post_message("B", qb, op, n)
        await env.ring("A", qa)
        await env.ring("B", qb)
        await env.drain()
    await env.finish()


async def ud_basic(env, build):
    """UD SENDs and SENDs with immediate up to one MTU, both directions, with a GRH on one pair.
    A GRH is placed in the first 40 bytes of the receive buffer with the payload behind it, also
    when a page boundary cuts the GRH or the payload, and a buffer too short for both completes
    with a local length error."""
    await env.setup(gids_a=[0xFE80_0000_0000_0000_0000_0000_0000_0011],
                    gids_b=[0xFE80_0000_0000_0000_0000_0000_0000_0022])
    for grh, qpn_a, qpn_b in ((False, 8, 9), (True, 10, 11)):
        qa, qb = await env.connect(SVC_UD, qpn_a, qpn_b, mtu=MTU_CODES[2048], grh=grh)
        for n in (0, 1, 100, 2047, 2048):
            env.post_message("A", qa, SEND, n)
            env.post_message("B", qb, SEND_IMM, n)
        await env.ring("A", qa)
        await env.ring("B", qb)
        await env.drain()
        region = env.b.reg_mr(5 * 4096)
        edge = (4096 - region.va % 4096) % 4096 + 4096
        for before, n in ((24, 300), (100, 1000)):
            env.post_message("A", qa, SEND, n, dst_mr=region, dst_offset=edge - before, recv_size=n + 40)
            edge += 2 * 4096
        short = env.post_message("A", qa, SEND, 200, recv_size=200 + 39 if grh else 199)
        short.expect_recv_status = 1
        await env.ring("A", qa)
        await env.drain()
    await env.finish()


async def mtu_sweep(env, build):
    """Every MTU from 256 to 4096 B, with lengths around one and several MTUs."""
    await env.setup()
    qpn = 16
    for mtu, code in MTU_CODES.items():
        qa, _ = await env.connect(SVC_RC, qpn, qpn + 1, mtu=code)
        qpn += 2
        items = [(SEND, n) for n in (mtu - 1, mtu, mtu + 1, 3 * mtu + 5)] + [(WRITE, 2 * mtu), (WRITE_IMM, mtu + 3)]
        for op, n in items:
            env.post_message("A", qa, op, n)
        await env.ring("A", qa)
    await env.drain()
    await env.finish()


async def large_messages(env, build):
    """Several MB in one WRITE and one SEND (run with a fast host so simulated time stays short)."""
    await env.setup()
    qa, qb = await env.connect(SVC_RC, 20, 21, mtu=MTU_CODES[4096])
    env.post_message("A", qa, WRITE, 2 << 20)
    env.post_message("A", qa, SEND, (1 << 20) + 13)
    await env.ring("A", qa)
    env.post_message("B", qb, WRITE_IMM, (1 << 20) + 1)
    await env.ring("B", qb)
    await env.drain(timeout_ns=4_000_000.0)
    await env.finish()


async def inline_sends(env, build):
    """Inline SENDs and WRITEs from 0 to 64 B, mixed with non-inline ones."""
    await env.setup()
    qa, _ = await env.connect(SVC_RC, 30, 31, mtu=MTU_CODES[256])
    for n in (0, 1, 3, 4, 17, 32, 63, 64):
        env.post_message("A", qa, SEND, n, inline=True)
        env.post_message("A", qa, WRITE, n, inline=True)
        env.post_message("A", qa, SEND_IMM, n, inline=False)
    await env.ring("A", qa)
    await env.drain()
    await env.finish()


async def unsignaled(env, build):
    """Unsignaled WQEs produce no CQE; a sig_all QP signals them anyway; receives still complete."""
    await env.setup()
    qa, _ = await env.connect(SVC_RC, 34, 35, mtu=MTU_CODES[512])
    qc, _ = await env.connect(SVC_RC, 36, 37, mtu=MTU_CODES[512], sig_all=True)
    for i in range(24):
        env.post_message("A", qa, SEND if i % 2 else WRITE, 100 + 37 * i, signaled=(i % 4 == 3))
        env.post_message("A", qc, SEND, 40 + i, signaled=False)
    await env.ring("A", qa)
    await env.ring("A", qc)
    await env.drain()
    await env.finish()


async def shared_cq_srq(env, build, nqps=16, per_qp=6):
    """Many QPs on each side share one send CQ, and on B one SRQ and one receive CQ."""
    await env.setup()
    srq = await env.b.create_srq(1, 9, pd=1)
    await env.cq_for(env.b, 1, 11)
    qps = []
    for i in range(nqps):
        qa, _ = await env.connect(SVC_RC, 20 + i, 40 + i, cqn_a=0, cqn_b=0, rcqn_b=1, srq_b=srq,
                                  mtu=MTU_CODES[1024])
        qps.append(qa)
    for round_ in range(per_qp):
        for i, qa in enumerate(qps):
            env.post_message("A", qa, SEND if (i + round_) % 3 else SEND_IMM, 64 + 97 * ((i * 7 + round_) % 23))
    for qa in qps:
        await env.ring("A", qa)
    await env.drain()
    await env.finish()


async def psn_wrap(env, build):
    """Multi-packet messages whose PSNs cross 2^24 in the middle."""
    await env.setup()
    qa, qb = await env.connect(SVC_RC, 40, 41, mtu=MTU_CODES[256], psn_a=(1 << 24) - 3, psn_b=(1 << 24) - 1)
    env.post_message("A", qa, SEND, 256 * 6 + 9)
    env.post_message("A", qa, WRITE, 256 * 5)
    env.post_message("B", qb, WRITE_IMM, 256 * 3 + 1)
    await env.ring("A", qa)
    await env.ring("B", qb)
    await env.drain()
    await env.finish()


async def rnr_recovery(env, build, use_srq=False):
    """SENDs reach an empty receive queue, get RNR NAKs, and complete once receives are posted."""
    await env.setup()
    srq = await env.b.create_srq(2, 6, pd=1) if use_srq else None
    qa, qb = await env.connect(SVC_RC, 44, 45, mtu=MTU_CODES[512], srq_b=srq, min_rnr_timer=1, rnr_retry=7)
    recs = [env.post_message("A", qa, SEND, 300 + 700 * i, post_recv=False) for i in range(4)]
    await env.a.ring_sq(qa)
    waited = 0.0
    while await env.b.counter("CntRnrNaks") == 0 and waited < 200_000.0:
        await env.sim.sleep(2000.0)
        waited += 2000.0
    if await env.b.counter("CntRnrNaks") == 0:
        env.problems.add("no RNR NAK was counted for a SEND to an empty receive queue")
    peer = env.b.qps[qa.peer]
    for rec in recs:
        env.b.post_recv(peer, env.b.reg_mr(rec.length), 0, rec.length)
    await env.b.ring_rq(peer)
    await env.drain(timeout_ns=300_000.0)
    await env.finish()


async def rnr_recovery_srq(env, build):
    await rnr_recovery(env, build, use_srq=True)


# --------------------------------------------------------------------- drops
def _ud_lost(env, qp, start_psn, direction="AB"):
    for d, action, p in env.link_log:
        if d == direction and action in ("drop", "corrupt", "link_bad") and p.dest_qp == qp.peer:
            env.intent.lost.add(("A" if direction == "AB" else "B", qp.qpn, (p.psn - start_psn) & 0xFFFFFF))


async def _ud_traffic(env, qa, count=12, op=SEND):
    start = qa.start_psn
    for i in range(count):
        env.post_message("A", qa, op, 64 + 8 * i)
    await env.ring("A", qa)
    await env.sim.sleep(30_000.0)
    return start


async def drop_checks(env, build):
    """ICRC corruption, a link-bad mark, a wrong DLID, a P_Key mismatch, two limited members and a
    wrong Q_Key: each packet is dropped and counted by its own counter, and nothing is placed."""
    pkeys_a = [0xFFFF, 0x8123, 0x0456, 0x0456, 0x8777]
    pkeys_b = [0xFFFF, 0x8124, 0x0456, 0x8456, 0x0777]
    await env.setup(pkeys_a=pkeys_a, pkeys_b=pkeys_b)
    expected_drops = {}

    def expect(counter, n):
        expected_drops[counter] = expected_drops.get(counter, 0) + n

    # ICRC and link-bad on chosen packets of one UD QP
    qa, _ = await env.connect(SVC_UD, 50, 51, psn_a=100)
    qa.start_psn = 100
    env.dirs["AB"].rules += [[lambda i, p: p.dest_qp == 51 and p.psn in (102, 105, 106), "corrupt", 3],
                             [lambda i, p: p.dest_qp == 51 and p.psn == 108, "link_bad", 1]]
    start = await _ud_traffic(env, qa)
    _ud_lost(env, qa, start)
    await env.drain(timeout_ns=300_000.0)
    expect("CntDropIcrc", 3)
    expect("CntDropLinkBad", 1)

    # DLID: A's path to this QP names a LID B does not own
    qd, _ = await env.connect(SVC_UD, 52, 53, psn_a=200)
    qd.start_psn = 200
    await env.a.create_ah(qd.ahn, LID_B + 1)
    start = await _ud_traffic(env, qd, count=3)
    for k in range(3):
        env.intent.lost.add(("A", qd.qpn, k))
    expect("CntDropDlid", 3)

    # P_Key: partition differs (index 1), both limited (index 2); full and limited pass (index 3)
    for index, qpn, passes, counter in ((1, 54, False, "CntDropPkey"), (2, 56, False, "CntDropPkey"),
                                        (3, 58, True, None), (4, 60, True, None)):
        qp, _ = await env.connect(SVC_UD, qpn, qpn + 1, psn_a=300, pkey_index_a=index, pkey_index_b=index)
        qp.start_psn = 300
        await _ud_traffic(env, qp, count=2)
        if not passes:
            for k in range(2):
                env.intent.lost.add(("A", qp.qpn, k))
            expect(counter, 2)

    # Q_Key mismatch on UD
    qq, _ = await env.connect(SVC_UD, 62, 63, psn_a=400)
    qq.qkey ^= 0x0F0F
    await _ud_traffic(env, qq, count=3)
    for k in range(3):
        env.intent.lost.add(("A", qq.qpn, k))
    expect("CntDropQkey", 3)

    # RC P_Key mismatch: the request never arrives, so nothing completes; only the counter moves
    qr, _ = await env.connect(SVC_RC, 46, 47, pkey_index_a=1, pkey_index_b=1, timeout=0)
    rec = env.post_message("A", qr, SEND, 40, signaled=False)
    env.intent.lost.add(("A", qr.qpn, rec.idx))
    await env.ring("A", qr)
    await env.sim.sleep(8000.0)
    expect("CntDropPkey", 1)

    await env.drain(timeout_ns=300_000.0)
    for counter, n in expected_drops.items():
        await env.expect_counter("B", counter, n)
    await env.finish()


async def duplicates(env, build):
    """Duplicated request packets are acknowledged again and never placed twice."""
    await env.setup()
    env.dirs["AB"].faults.duplicate = 0.15
    qa, _ = await env.connect(SVC_RC, 70, 71, mtu=MTU_CODES[512])
    for i in range(30):
        env.post_message("A", qa, (SEND, WRITE, SEND_IMM, WRITE_IMM)[i % 4], 200 + 333 * i)
    await env.ring("A", qa)
    await env.drain()
    dups = sum(1 for d, action, p in env.link_log if d == "AB" and action == "duplicate")
    if dups == 0:
        env.problems.add("the link duplicated nothing; raise the rate or change the seed")
    await env.expect_counter("B", "CntDupRequests", dups)
    await env.finish()


async def lossy_rc(env, build):
    """RC traffic both ways over a link that drops, corrupts and duplicates on fixed seeds."""
    await env.setup()
    for d in env.dirs.values():
        d.faults.drop, d.faults.corrupt, d.faults.duplicate = 0.03, 0.02, 0.03
    qa, qb = await env.connect(SVC_RC, 74, 75, mtu=MTU_CODES[1024], timeout=4, retry=7)
    for i in range(40):
        env.post_message("A", qa, (SEND, WRITE, SEND_IMM, WRITE_IMM)[i % 4], 50 + 401 * i)
        env.post_message("B", qb, (WRITE, SEND)[i % 2], 3000 - 61 * i)
    await env.ring("A", qa)
    await env.ring("B", qb)
    await env.drain(timeout_ns=6_000_000.0)
    await env.finish()


# ---------------------------------------------------------------- residency
async def busy_qps(env, build, per_qp=P.ResidencyQuantum + 4):
    """More busy QPs than the active table holds, with QPNs that alias in the context cache.

    The bound: every QP's last CQE arrives within twice the link time of the whole load plus
    200 us, which a QP left waiting in the deferred ring behind the others cannot meet."""
    await env.setup()
    active = build.get("CTX_ENTRIES", 256) // 4
    sets = active
    nqps = active + active // 2
    limit = build.get("MAX_QPS", 65536)
    qpns = sorted({(i * sets) % limit for i in range(1, nqps + 1)} | {(i * sets + 1) % limit for i in range(nqps)})
    qpns = [q for q in qpns if q][:nqps]
    ahn = None
    for qpn in qpns:
        qa, _ = await env.connect(SVC_RC, qpn, qpn, mtu=MTU_CODES[1024], sq_log=5, rq_log=5, ahn=ahn,
                                  cq_log=12 if nqps * per_qp > 1024 else 10)
        ahn = qa.ahn
    qps = [env.a.qps[q] for q in qpns]
    total_bytes = 0
    for qa in qps:
        for k in range(per_qp):
            env.post_message("A", qa, SEND if k % 2 else WRITE, 128)
            total_bytes += 128 + 48
    start = env.sim.now()
    for qa in qps:
        await env.ring("A", qa)
    bound = 2 * total_bytes / ln.LINK_BYTES_PER_NS + 200_000.0
    await env.drain(timeout_ns=bound)
    elapsed = env.sim.now() - start
    env.result = dict(qps=len(qps), per_qp=per_qp, elapsed_us=elapsed / 1000, bound_us=bound / 1000)
    await env.finish()


async def cq_overflow(env, build):
    """A CQ shared by four QPs overflows; QPs on another CQ finish normally."""
    await env.setup()
    small = await env.a.create_cq(5, 4)
    victims = []
    for i in range(4):
        qa, _ = await env.connect(SVC_RC, 80 + i, 90 + i, cqn_a=5, cqn_b=6, mtu=MTU_CODES[256])
        victims.append(qa)
    keepers = []
    for i in range(3):
        qa, _ = await env.connect(SVC_RC, 84 + i, 94 + i, cqn_a=7, cqn_b=7, mtu=MTU_CODES[256])
        keepers.append(qa)
    per_qp = 8
    for qa in victims:
        for k in range(per_qp):
            env.post_message("A", qa, WRITE, 64 + k)
    for qa in keepers:
        for k in range(per_qp):
            env.post_message("A", qa, SEND, 100 + k)
    for qa in victims + keepers:
        await env.ring("A", qa)
    # software never polls CQ 5, and its QPs' completions are checked here rather than by the intent
    kept = env.a.cqs.pop(5)
    for qa in victims:
        env.intent.messages[("A", qa.qpn)] = []
        env.a.qps.pop(qa.qpn)
    await env.drain(timeout_ns=400_000.0)
    await env.sim.sleep(20_000.0)
    env.a.cqs[5] = kept
    valid = 0
    while True:
        cqe = env.a.peek_cqe(kept)
        if cqe is None:
            break
        valid += 1
        kept.ci = (kept.ci + 1) & 0xFFFF
        if valid > kept.size:
            break
    if valid != kept.size:
        env.problems.add(f"overflowed CQ holds {valid} CQEs, expected exactly {kept.size}")
    # every victim WQE completes once: its CQE is in the ring, or it is discarded and counted, the
    # flush-error CQEs of the QP that went to ERR among them
    discards = await env.a.counter("CntCqDiscards")
    if discards != len(victims) * per_qp - kept.size:
        env.problems.add(f"CntCqDiscards = {discards}, expected {len(victims) * per_qp - kept.size}")
    env.a.cqs.pop(5)
    await env.finish(check_model=False)


# ---------------------------------------------------------------------- perf
async def perf_write_throughput(env, build, qps=8, message=1 << 20, messages=1):
    """RDMA WRITE both directions at once: 1 MiB messages on 8 RC QPs, 4 KB MTU."""
    await env.setup()
    pairs = []
    ahn = None
    for i in range(qps):
        pair = await env.connect(SVC_RC, 300 + i, 400 + i, mtu=MTU_CODES[4096], sq_log=4, ahn=ahn)
        ahn = pair[0].ahn
        pairs.append(pair)
    src = {"A": env.a.reg_mr(message), "B": env.b.reg_mr(message)}
    dst = {"A": env.b.reg_mr(message), "B": env.a.reg_mr(message)}
    data = {"A": env.payload(message), "B": env.payload(message)}
    for k in range(messages):
        for qa, qb in pairs:
            env.post_message("A", qa, WRITE, message, src_mr=src["A"], dst_mr=dst["A"], data=data["A"])
            env.post_message("B", qb, WRITE, message, src_mr=src["B"], dst_mr=dst["B"], data=data["B"])
    for qa, qb in pairs:
        await env.a.ring_sq(qa)
        await env.b.ring_sq(qb)
    await env.drain(timeout_ns=20_000_000.0, settle_ns=0.0)
    env.result = dict(write_gbps_ab=wire_rate(env, "AB", bits=True), write_gbps_ba=wire_rate(env, "BA", bits=True))
    await env.finish(check_model=False)


async def perf_message_rate(env, build, qps=64, per_qp=48, inline=True, shared=False):
    """64 B RC SENDs over 64 QPs; transmitted packets per second."""
    await env.setup()
    srq = await env.b.create_srq(3, 12, pd=1) if shared else None
    if shared:
        await env.cq_for(env.b, 1, 13)
    pairs = []
    ahn = None
    for i in range(qps):
        pair = await env.connect(SVC_RC, 500 + i, 600 + i, mtu=MTU_CODES[4096], sq_log=6, rq_log=6, srq_b=srq,
                                 rcqn_b=1 if shared else None, cq_log=13, ahn=ahn)
        ahn = pair[0].ahn
        pairs.append(pair)
    src = env.a.reg_mr(64 * qps * per_qp)
    rmr = env.b.reg_mr(64 * qps * per_qp)
    for k in range(per_qp):
        for i, (qa, qb) in enumerate(pairs):
            slot = 64 * (k * qps + i)
            env.post_message("A", qa, SEND, 64, inline=inline, src_mr=None if inline else src, src_offset=slot,
                             dst_mr=rmr, dst_offset=slot, signaled=(k % 8 == 7), recv_size=64)
    for qa, qb in pairs:
        await env.b.ring_rq(env.b.qps[qa.peer])
    for qa, _ in pairs:
        await env.a.ring_sq(qa)
    await env.drain(timeout_ns=20_000_000.0, settle_ns=0.0)
    env.result = dict(mpps=wire_rate(env, "AB", bits=False))
    await env.finish(check_model=False)


def wire_rate(env, direction, bits):
    """Payload Gb/s (bits) or request packets per microsecond (Mpps) on one direction of the link,
    from the first request packet leaving to the end of the last one."""
    times, payload = [], 0
    for rec in env.capture.records:
        if rec.direction != direction:
            continue
        p = pk.decode(rec.data)
        if p.op in pk.RESPONSE_OPS:
            continue
        times.append(rec.time_ns + ln.serialize_ns(len(rec.data)))
        if not times[1:]:
            times[0] = rec.time_ns
        payload += len(p.payload)
    if len(times) < 2:
        return 0.0
    span = times[-1] - times[0]
    return payload * 8 / span if bits else (len(times) - 1) / span * 1000.0


SCENARIOS = {
    "basic_ops": (basic_ops, {}),
    "ud_basic": (ud_basic, {}),
    "mtu_sweep": (mtu_sweep, {}),
    "large_messages": (large_messages, dict(host_latency_ns=100.0)),
    "inline_sends": (inline_sends, {}),
    "unsignaled": (unsignaled, {}),
    "shared_cq_srq": (shared_cq_srq, {}),
    "psn_wrap": (psn_wrap, {}),
    "rnr_recovery": (rnr_recovery, {}),
    "rnr_recovery_srq": (rnr_recovery_srq, {}),
    "drop_checks": (drop_checks, {}),
    "duplicates": (duplicates, {}),
    "lossy_rc": (lossy_rc, {}),
    "busy_qps": (busy_qps, dict(host_latency_ns=200.0)),
    "cq_overflow": (cq_overflow, {}),
}

async def perf_message_rate_dma(env, build):
    await perf_message_rate(env, build, inline=False)


async def perf_message_rate_shared(env, build):
    await perf_message_rate(env, build, shared=True)


PERF = {
    "perf_write_throughput": (perf_write_throughput, dict(backpressure=0.0, jitter_ns=0.0)),
    "perf_message_rate_inline": (perf_message_rate, dict(backpressure=0.0, jitter_ns=0.0)),
    "perf_message_rate_dma": (perf_message_rate_dma, dict(backpressure=0.0, jitter_ns=0.0)),
    "perf_message_rate_shared": (perf_message_rate_shared, dict(backpressure=0.0, jitter_ns=0.0)),
}


def config_for(name, seed=1, **overrides):
    fn, extra = {**SCENARIOS, **PERF}[name]
    cfg = Config(seed=seed)
    for key, value in {**extra, **overrides}.items():
        setattr(cfg, key, value)
    return fn, cfg



# ------------------------------------------- UC, UD, partitions, invalidation, events and host errors
def _psn_plan(start, mtu, lengths):
    """PSNs of each message's packets, in order, for a connected QP starting at start."""
    plan, psn = [], start
    for n in lengths:
        count = max(1, -(-n // mtu))
        plan.append([pk.psn_add(psn, k) for k in range(count)])
        psn = pk.psn_add(psn, count)
    return plan


async def uc_drops(env, build):
    """UC messages lose a First, a Middle, a Last or an Only on the link. The responder discards
    the rest of that message, sends no ACK or NAK, and takes up again at the next First or Only.
    A SEND that finds the receive queue empty is dropped as well."""
    await env.setup()
    mtu = 256
    qa, qb = await env.connect(SVC_UC, 110, 111, mtu=MTU_CODES[mtu], psn_a=(1 << 24) - 9)
    four = 3 * mtu + 17
    # op, length and which packet of the message the link loses (None: none, -1: the last)
    plan = [(SEND, four, None), (SEND, four, 1), (SEND, four, None), (WRITE, four, 0), (SEND_IMM, four, -1),
            (SEND, 100, None), (WRITE_IMM, four, 2), (SEND, 100, 0), (SEND, four, None), (WRITE, four, -1),
            (SEND_IMM, 2 * mtu, 0), (SEND, 40, None), (WRITE_IMM, 40, None), (SEND, four, 3), (SEND, mtu, None)]
    psns = _psn_plan(qa.start_psn, mtu, [n for _, n, _ in plan])
    dropped = set()
    for (op, n, lose), message in zip(plan, psns):
        if lose is not None:
            dropped.add(message[lose])
    corrupt = {psns[8][2]}
    env.dirs["AB"].rules += [[lambda i, p: p.dest_qp == 111 and p.psn in dropped, "drop", len(dropped)],
                             [lambda i, p: p.dest_qp == 111 and p.psn in corrupt, "corrupt", 1]]
    # Equal receive buffers, because a message that never completes leaves its receive WQE for
    # the next SEND
    peer = env.b.qps[qa.peer]
    for op, n, lose in plan:
        if op in (SEND, SEND_IMM, WRITE_IMM):
            env.b.post_recv(peer, env.b.reg_mr(4096), 0, 4096)
    for k, ((op, n, lose), message) in enumerate(zip(plan, psns)):
        rec = env.post_message("A", qa, op, n, post_recv=False, solicited=(k % 5 == 2))
        if set(message) & (dropped | corrupt):
            env.intent.lost.add(("A", qa.qpn, rec.idx))
    await env.ring("A", qa)
    await env.drain()

    # SENDs that find no receive WQE are dropped without a NAK, and the next one with a WQE lands
    qe, _ = await env.connect(SVC_UC, 112, 113, mtu=MTU_CODES[mtu])
    for n in (300, 2 * mtu + 1):
        rec = env.post_message("A", qe, SEND, n, post_recv=False)
        env.intent.lost.add(("A", qe.qpn, rec.idx))
    await env.ring("A", qe, rq=False)
    await env.drain()
    env.post_message("A", qe, SEND, 500)
    await env.ring("A", qe)
    await env.drain()
    responses = [r for r in env.capture.records if r.direction == "BA"]
    if responses:
        env.problems.add(f"B sent {len(responses)} packets on a UC-only link, expected none")
    await env.expect_counter("B", "CntDropIcrc", 1)
    await env.expect_counter("B", "CntSeqNaks", 0)
    await env.finish()


async def ud_paths(env, build):
    """UD receive completions carry the source QP, SLID, SL and P_Key index, with and without a GRH
    and through an SRQ. A SEND over one MTU fails locally, and a receive buffer too short for its
    datagram completes with a local length error."""
    gid_a, gid_b = 0xFE80_0000_0000_0000_0000_0000_0000_00A1, 0xFE80_0000_0000_0000_0000_0000_0000_00B2
    await env.setup(pkeys_a=[0xFFFF, 0x8031, 0x8032], pkeys_b=[0xFFFF, 0x8032, 0x8031],
                    gids_a=[gid_a], gids_b=[gid_b])
    srq = await env.b.create_srq(4, 6, pd=1)
    pairs = []
    for k, (grh, sl, index_a, index_b, srq_b) in enumerate(((False, 3, 1, 2, None), (True, 5, 2, 1, None),
                                                            (True, 0, 0, 0, srq), (False, 7, 0, 0, srq))):
        ahn = 20 + k
        await env.a.create_ah(ahn, LID_B, sl=sl, grh=dict(dgid=gid_b, hop_limit=9, tclass=0x40) if grh else None)
        await env.b.create_ah(ahn, env.a.lid, sl=sl, grh=dict(dgid=gid_a, flow_label=0x1234) if grh else None)
        pair = await env.connect(SVC_UD, 120 + k, 130 + k, mtu=MTU_CODES[1024], ahn=ahn, pkey_index_a=index_a,
                                 pkey_index_b=index_b, srq_b=srq_b, qkey=0x5A5A0000 + k)
        pairs.append(pair)
    for k, (qa, qb) in enumerate(pairs):
        for n in (0, 3, 255, 1023, 1024):
            env.post_message("A", qa, SEND if n % 2 else SEND_IMM, n, solicited=(n == 3))
            env.post_message("B", qb, SEND, n)
    qa, _ = pairs[0]
    short = env.post_message("A", qa, SEND, 200, recv_size=64)
    short.expect_recv_status = 1
    for qa, qb in pairs:
        await env.ring("A", qa)
        await env.ring("B", qb)
    await env.drain()
    # the oversized SEND goes last, because it moves its QP to SQE
    qa = pairs[1][0]
    big = env.post_message("A", qa, SEND, 1025, post_recv=False)
    big.expect_status = 1
    env.intent.lost.add(("A", qa.qpn, big.idx))
    await env.a.ring_sq(qa)
    await env.drain()
    await env.finish()


async def pkey_members(env, build):
    """Limited members of one partition never talk, on RC, UC and UD, and each packet is dropped
    and counted in DROP_PKEY. A full member talks to a limited one in either direction, a
    partition number that differs is dropped on UC as well, and an entry whose low 15 bits are
    zero never matches."""
    pkeys_a = [0xFFFF, 0x0A01, 0x8A02, 0x0A03, 0x8B04, 0x8000]
    pkeys_b = [0xFFFF, 0x0A01, 0x0A02, 0x8A03, 0x8B05, 0x8000]
    await env.setup(pkeys_a=pkeys_a, pkeys_b=pkeys_b)
    drops = {"A": 0, "B": 0}
    qpn = 140
    for svc in (SVC_RC, SVC_UC, SVC_UD):
        for index in (1, 2, 3, 4, 5):
            if (svc != SVC_UC and index == 4) or (svc != SVC_UD and index == 5):
                continue
            passes = index in (2, 3)
            qa, qb = await env.connect(svc, qpn, qpn + 1, mtu=MTU_CODES[256], pkey_index_a=index,
                                       pkey_index_b=index, timeout=0)
            qpn += 2
            if svc == SVC_RC:
                sends = [("A", qa, 600)]
            else:
                sends = [("A", qa, 600 if svc == SVC_UC else 200), ("B", qb, 60)]
            for side, qp, n in sends:
                rec = env.post_message(side, qp, SEND, n, signaled=passes or svc != SVC_RC)
                if not passes:
                    env.intent.lost.add((side, qp.qpn, rec.idx))
                    drops["B" if side == "A" else "A"] += -(-n // 256)
            await env.ring("A", qa)
            if svc != SVC_RC:
                await env.ring("B", qb)
    await env.drain()
    for side, n in drops.items():
        await env.expect_counter(side, "CntDropPkey", n)
    await env.finish()


def _watch(env, side, mr):
    """Log every engine write into mr's pages, and leave mr out of the model's memory image."""
    pieces = mr.pieces(0, mr.length)
    env.memory_exempt.setdefault(side, []).extend(pieces)
    if env.mode == "rtl":
        env.sides[side].host.watched.extend((a, a + n) for a, n in pieces)
    return pieces


def _writes_into(env, side, pieces):
    if env.mode != "rtl":
        return []
    return [(t, a, n) for t, a, n, _ in env.sides[side].host.watch_log
            if any(a < lo + length and lo < a + n for lo, length in pieces)]


def _check_cut(env, label, mr, data, mtu, side, after_ns=None):
    """A WRITE cut short by an invalidation: its packets that landed are a prefix of the message,
    each whole, and none landed after after_ns. Returns the number of packets placed."""
    packets = [(k, min(mtu, len(data) - k)) for k in range(0, len(data), mtu)]
    placed, gap = 0, False
    for offset, n in packets:
        got = mr.read(offset, n)
        if got == data[offset:offset + n]:
            if gap:
                env.problems.add(f"{label}: packet at offset {offset} landed after an earlier one did not")
            placed += 1
        elif any(got):
            env.problems.add(f"{label}: packet at offset {offset} landed in part")
        else:
            gap = True
    if after_ns is not None:
        late = [(t, a) for t, a, _ in _writes_into(env, side, mr.pieces(0, mr.length)) if t > after_ns]
        if late:
            env.problems.add(f"{label}: {len(late)} writes landed after the invalidation was reported, "
                             f"the first at {late[0][0]:.0f} ns (reported at {after_ns:.0f} ns)")
    return placed


async def _await_cqe(env, driver, cq, qpn, timeout_ns=300_000.0):
    start = env.sim.now()
    while env.sim.now() - start < timeout_ns:
        got = [c for c in cq.polled if c["qpn"] == qpn]
        if got:
            return got[0]
        await driver.poll_cq(cq, 1, timeout_ns=0.0)
        await env.sim.cycles(64)
    env.problems.add(f"{driver.name} QP {qpn}: no completion within {timeout_ns / 1000:.0f} us")
    return None


def _key_invalidated(env, driver, mr, label):
    entry = S_KEY.unpack(S_KEY.from_bytes(driver.mem.read(driver.key_base + 64 * (mr.key >> 8), 64)))
    if entry["state"] != 2 or entry["generation"] != 1:
        env.problems.add(f"{label}: key table entry has state {entry['state']} generation {entry['generation']}, "
                         "expected 2 (invalid) and 1")


def _reregister(driver, mr):
    """A valid entry at mr's key index with the next generation and another key byte, for the same
    virtual range over newly allocated pages."""
    page = 1 << mr.page_shift
    pages = [driver.data.take(page, page) for _ in mr.pages]
    pt = driver.rings.take(8 * len(pages) + 128, 64)
    driver.mem.write(pt, b"".join(a.to_bytes(8, "little") for a in pages))
    index = mr.key >> 8
    old = S_KEY.unpack(S_KEY.from_bytes(driver.mem.read(driver.key_base + 64 * index, 64)))
    key_byte = (mr.key & 0xFF) % 255 + 1
    entry = S_KEY.pack(key_byte=key_byte, pd=mr.pd, state=1, rights=mr.rights, page_2m=int(mr.page_shift == 21),
                       base_va=mr.va, length=mr.length, pt_addr=pt, generation=(old["generation"] + 1) & 0xFF)
    driver.mem.write(driver.key_base + 64 * index, S_KEY.to_bytes(entry))
    return Mr(index << 8 | key_byte, mr.va, mr.length, mr.pd, mr.rights, mr.page_shift, pages, driver)


async def send_inv_race(env, build):
    """A SEND with Invalidate on one QP names the R_Key that a WRITE of another QP is streaming
    into. No write lands after the invalidation's receive CQE, the packets that did land are a
    prefix of the WRITE, and a WRITE cut short completes with a remote access error. A later
    WRITE with the old key fails and places nothing."""
    await env.setup()
    mtu = 1024
    cut = 0
    # rounds: the delay between ringing the WRITE's QP and the invalidating QP (negative: the SEND
    # with Invalidate goes first)
    for k, delay_ns in enumerate((-2000.0, 0.0, 2500.0)):
        base = 150 + 8 * k
        qw, _ = await env.connect(SVC_RC, base, base + 1, mtu=MTU_CODES[mtu], cqn_a=10 + k)
        qi, _ = await env.connect(SVC_RC, base + 2, base + 3, mtu=MTU_CODES[mtu], rcqn_b=20 + k)
        length = 40 * mtu
        region = env.b.reg_mr(length)
        pieces = _watch(env, "B", region)
        data = env.payload(length)
        write = env.post_message("A", qw, WRITE, length, dst_mr=region, data=data)
        write.may_be_lost = True
        env.post_message("A", qi, SEND_INV, 64, imm=region.key)
        rcq = env.b.cqs[20 + k]
        if env.mode == "rtl":
            env.sides["B"].host.watched.append((rcq.base, rcq.base + 32 * rcq.size))
        first, second = (qi, qw) if delay_ns < 0 else (qw, qi)
        await env.ring("A", first)
        await env.sim.sleep(abs(delay_ns))
        await env.ring("A", second)
        cqe = await _await_cqe(env, env.a, env.a.cqs[10 + k], qw.qpn)
        await env.drain()
        landed = _writes_into(env, "B", [(rcq.base, 32)])
        reported = landed[0][0] if landed else None
        if env.mode == "rtl" and reported is None:
            env.problems.add(f"round {k}: the invalidation's receive CQE was never written")
        placed = _check_cut(env, f"round {k}", region, data, mtu, "B", reported)
        if cqe is not None:
            whole = placed == length // mtu
            if cqe["status"] not in (0, 10) or (cqe["status"] == 0) != whole:
                env.problems.add(f"round {k}: WRITE completed with status {cqe['status']} after {placed} of "
                                 f"{length // mtu} packets landed")
            cut += cqe["status"] == 10
            # judged above against what landed, so the intent takes the status as it came
            write.expect_status = cqe["status"]
        _key_invalidated(env, env.b, region, f"round {k}")

        # the old key no longer opens the region
        qs, _ = await env.connect(SVC_RC, base + 4, base + 5, mtu=MTU_CODES[mtu])
        before = region.read(0, 2048)
        stale = env.post_message("A", qs, WRITE, 2048, dst_mr=region)
        stale.expect_status = 10
        stale.may_be_lost = True
        await env.ring("A", qs)
        await env.drain()
        if region.read(0, 2048) != before:
            env.problems.add(f"round {k}: a WRITE with the invalidated key changed the region")
    if cut == 0:
        env.problems.add("no round cut a WRITE short; the race was never met")

    # a WRITE behind the SEND with Invalidate on the same QP always finds the key invalid
    qo, _ = await env.connect(SVC_RC, 176, 177, mtu=MTU_CODES[mtu])
    behind = env.b.reg_mr(4 * mtu)
    _watch(env, "B", behind)
    env.post_message("A", qo, SEND_INV, 32, imm=behind.key)
    late = env.post_message("A", qo, WRITE, 4 * mtu, dst_mr=behind)
    late.expect_status, late.may_be_lost = 10, True
    await env.ring("A", qo)
    await env.drain()
    if any(behind.read(0, 4 * mtu)):
        env.problems.add("a WRITE behind a SEND with Invalidate of its key on the same QP placed data")

    # checks that fail: the key already invalid, another PD, no remote rights. Each SEND is still
    # placed and acknowledged, its receive completes as a remote invalid request, and its QP goes
    # to ERR.
    other_pd = env.b.reg_mr(256, pd=2)
    local_only = env.b.reg_mr(256, rights=0x1)
    for k, key in enumerate((region.key, other_pd.key, local_only.key)):
        qf, _ = await env.connect(SVC_RC, 180 + 2 * k, 181 + 2 * k, mtu=MTU_CODES[mtu])
        rec = env.post_message("A", qf, SEND_INV, 100, imm=key)
        rec.expect_recv_status = 9
        await env.ring("A", qf)
        await env.drain()
    for mr in (other_pd, local_only):
        entry = S_KEY.unpack(S_KEY.from_bytes(env.b.mem.read(env.b.key_base + 64 * (mr.key >> 8), 64)))
        if entry["state"] != 1 or entry["generation"] != 0:
            env.problems.add(f"a failed SEND with Invalidate wrote the key entry of {mr.key:#x}")
    env.counter_groups.append(("CntRxPackets", "CntDropQpState"))
    await env.finish()


async def dereg_stream(env, build):
    """DEREG_MR while WRITE packets into the region are still arriving and their beats are queued
    in the DMA. No write lands after the command reports success, the packets that landed are a
    prefix of the message, and the WRITE completes with a remote access error."""
    await env.setup()
    mtu = 4096
    qw, _ = await env.connect(SVC_RC, 180, 181, mtu=MTU_CODES[mtu], cqn_a=12)
    length = 64 * mtu
    region = env.b.reg_mr(length)
    _watch(env, "B", region)
    data = env.payload(length)
    write = env.post_message("A", qw, WRITE, length, dst_mr=region, data=data)
    write.may_be_lost = True
    await env.ring("A", qw)
    # deregister once a few packets have been placed
    start = env.sim.now()
    if env.mode != "rtl":
        await env.sim.sleep(3000.0)
    while env.mode == "rtl" and len(_writes_into(env, "B", region.pieces(0, length))) < 200:
        if env.sim.now() - start > 100_000.0:
            env.problems.add("the WRITE placed nothing within 100 us")
            break
        await env.sim.cycles(16)
    await env.b.dereg_mr(region)
    reported = env.sim.now()
    cqe = await _await_cqe(env, env.a, env.a.cqs[12], qw.qpn)
    await env.drain()
    placed = _check_cut(env, "dereg", region, data, mtu, "B", reported if env.mode == "rtl" else None)
    if cqe is not None and (cqe["status"] != 10 or placed == length // mtu):
        env.problems.add(f"WRITE completed with status {cqe['status']} after {placed} of {length // mtu} packets")
    write.expect_status = 10
    _key_invalidated(env, env.b, region, "dereg")
    await env.b.command(P.CmdDeregMr, region.key, expect=P.CmdStBadObject)

    # software registers the same key index and virtual range again, over other pages
    fresh = _reregister(env.b, region)
    qn, _ = await env.connect(SVC_RC, 186, 187, mtu=MTU_CODES[mtu])
    rec = env.post_message("A", qn, WRITE, 3 * mtu, dst_mr=fresh)
    stale = env.post_message("A", qn, WRITE, 256, dst_mr=region)
    stale.expect_status, stale.may_be_lost = 10, True
    await env.ring("A", qn)
    await env.drain()
    if fresh.read(0, rec.length) != rec.data:
        env.problems.add("a WRITE through the registered-again key did not land in the new pages")

    # a receive buffer whose region was deregistered
    qr, _ = await env.connect(SVC_RC, 188, 189, mtu=MTU_CODES[mtu])
    buffer = env.b.reg_mr(1024)
    _watch(env, "B", buffer)
    await env.b.dereg_mr(buffer)
    send = env.post_message("A", qr, SEND, 600, dst_mr=buffer)
    send.expect_status, send.expect_recv_status = 11, 4
    await env.ring("A", qr)
    await env.drain()
    if any(buffer.read(0, 1024)):
        env.problems.add("a SEND placed data in a deregistered receive buffer")
    env.counter_groups.append(("CntRxPackets", "CntDropQpState"))
    await env.finish()


async def _events_setup(env, sides, log_size=4, msi=True):
    from env.events import EventQueue, WriteMonitor

    queues, monitors = {}, {}
    for side in sides:
        queue = EventQueue(env, side, log_size, msi)
        await queue.start()
        queues[side] = queue
        if env.mode == "rtl":
            monitors[side] = WriteMonitor(env, side)
            base = queue.driver.eq_base
            env.sides[side].host.watched += [(queue.msi_addr, queue.msi_addr + 4),
                                             (base, base + (EVENT_BYTES << 10))]
    return queues, monitors


def _events_match(env, queue, expected, label, ordered=True):
    """Entries software finds against the model's, and the model's against the test's intent."""
    from env.events import event_keys

    model = event_keys(queue.model.events[queue.model_cursor:])
    queue.model_cursor = len(queue.model.events)
    got = event_keys(queue.poll())
    norm = (lambda x: x) if ordered else sorted
    if norm(model) != norm(expected):
        env.problems.add(f"{label}: {queue.side} model raised {model}, the test expects {expected}")
    if norm(got) != norm(model):
        env.problems.add(f"{label}: {queue.side} event entries {got}, model {model}")


def _cq_ranges(driver):
    return {cq.cqn: (cq.base, cq.base + 32 * cq.size) for cq in driver.cqs.values()}


async def cq_events(env, build):
    """CQ arming for the next and for the next solicited completion, one COMPLETION event per arm,
    an arm that never weakens, disarming, error completions and QP_FATAL events on both sides, and
    MSI writes that follow their entries."""
    from model.events import ARM_ANY, ARM_NONE, ARM_SOLICITED, EV_COMPLETION, EV_QP_FATAL

    from model.events import REG_EQ_CI, REG_EQ_CTRL, REG_MSI_ADDR_HI, REG_MSI_ADDR_LO, REG_MSI_DATA

    await env.setup()
    registers = (REG_EQ_CTRL, REG_EQ_CI, REG_MSI_ADDR_LO, REG_MSI_ADDR_HI, REG_MSI_DATA)
    for addr in registers:
        value = await env.b.dev.reg_read(addr)
        if value:
            env.problems.add(f"register {addr:#x} reads {value:#x} after reset, expected 0")
    queues, monitors = await _events_setup(env, "AB")
    eq_b = queues["B"]
    written = (eq_b.log_size | 0x300, 0, eq_b.msi_addr & 0xFFFFFFFF, eq_b.msi_addr >> 32, eq_b.msi_data)
    for addr, value in zip(registers, written):
        got = await env.b.dev.reg_read(addr)
        if got != value:
            env.problems.add(f"register {addr:#x} reads {got:#x}, written {value:#x}")
    qa, qb = await env.connect(SVC_RC, 190, 191, cqn_a=40, cqn_b=41, mtu=MTU_CODES[1024])
    eq_a = queues["A"]

    async def traffic(kinds, op=SEND):
        for solicited in kinds:
            env.post_message("A", qa, op, 300, solicited=solicited)
        await env.ring("A", qa)
        await env.drain()

    await eq_b.arm(41, ARM_ANY)
    await traffic([False, False, False])
    _events_match(env, eq_b, [(EV_COMPLETION, 41, 0)], "arm for the next CQE")

    await eq_b.arm(41, ARM_SOLICITED)
    await traffic([False, False])
    await traffic([True, False])
    _events_match(env, eq_b, [(EV_COMPLETION, 41, 0)], "arm for the next solicited CQE")

    await eq_b.arm(41, ARM_ANY)
    await eq_b.arm(41, ARM_SOLICITED)
    await traffic([False])
    await eq_b.arm(41, ARM_ANY)
    await eq_b.arm(41, ARM_NONE)
    await traffic([False, True])
    await eq_b.arm(41, 3)
    await traffic([True])
    _events_match(env, eq_b, [(EV_COMPLETION, 41, 0)], "an arm never weakens, type 0 disarms, type 3 is ignored")

    # a send CQ armed for solicited completions wakes on an error CQE only
    await eq_a.arm(40, ARM_SOLICITED)
    await traffic([True])
    bad = env.b.reg_mr(512)
    good_key, bad.key = bad.key, bad.key ^ 0x01
    rec = env.post_message("A", qa, WRITE, 512, dst_mr=bad)
    bad.key = good_key
    rec.expect_status, rec.may_be_lost = 10, True
    await env.ring("A", qa)
    await env.drain()
    _events_match(env, eq_a, [(EV_COMPLETION, 40, 0), (EV_QP_FATAL, 190, 1)], "remote access error, requester",
                  ordered=False)
    _events_match(env, eq_b, [(EV_QP_FATAL, 191, 4)], "remote access error, responder")
    for side, monitor in monitors.items():
        check_event_writes(env, monitor, queues[side], _cq_ranges(env.sides[side].driver))
    await env.finish()


async def eq_overflow(env, build):
    """A full event queue drops events and counts them in EVENT_DROPS, a dropped COMPLETION still
    disarms its CQ, entries resume once EQ_CI shows room, nothing is written or counted while
    EQ_EN is 0, no MSI is written while MSI_EN is 0, and a CQ that overflows raises CQ_ERROR and
    then QP_FATAL with cause 6, and no COMPLETION for an arm set before the discarded CQEs."""
    from model.events import ARM_ANY, EV_COMPLETION, EV_CQ_ERROR, EV_QP_FATAL

    await env.setup()
    queues, monitors = await _events_setup(env, "AB", log_size=1)
    qa, qb = await env.connect(SVC_RC, 194, 195, cqn_a=42, cqn_b=43, mtu=MTU_CODES[512])
    eq = queues["B"]

    async def one_completion(arm=True):
        if arm:
            await eq.arm(43, ARM_ANY)
        env.post_message("A", qa, SEND, 64)
        await env.ring("A", qa)
        await env.drain()

    for _ in range(4):
        await one_completion()
    await one_completion(arm=False)
    await env.expect_counter("B", "CntEventDrops", 2)
    _events_match(env, eq, [(EV_COMPLETION, 43, 0)] * 2, "two entries fit, two are dropped")
    await eq.consume()
    await one_completion()
    _events_match(env, eq, [(EV_COMPLETION, 43, 0)], "the second pass of the queue")

    start = env.sim.now()
    if "B" in monitors:
        check_event_writes(env, monitors["B"], eq, _cq_ranges(env.b), until=start)
    await eq.control(True, msi=False)
    await one_completion()
    _events_match(env, eq, [(EV_COMPLETION, 43, 0)], "MSI_EN clear")
    if "B" in monitors:
        check_event_writes(env, monitors["B"], eq, _cq_ranges(env.b), since=start, msi_expected=False)
    await eq.control(False, msi=True)
    await one_completion()
    await env.expect_counter("B", "CntEventDrops", 2)
    _events_match(env, eq, [], "EQ_EN clear")
    await eq.start(log_size=3)
    restart = env.sim.now()
    await one_completion()
    _events_match(env, eq, [(EV_COMPLETION, 43, 0)], "EQ_EN set again")
    if "B" in monitors:
        check_event_writes(env, monitors["B"], eq, _cq_ranges(env.b), since=restart)

    # a CQ of four entries that software never polls
    small = await env.a.create_cq(44, 2)
    qo, _ = await env.connect(SVC_RC, 196, 197, cqn_a=44, cqn_b=45, mtu=MTU_CODES[512])
    for k in range(4):
        env.post_message("A", qo, WRITE, 100 + k)
    await env.ring("A", qo)
    # once the ring is full, an arm must not fire on the completions that are discarded
    waited = 0.0
    while not env.a.mem.read(small.base + 32 * 3 + 31, 1)[0] & 0x80 and waited < 100_000.0:
        await env.sim.sleep(500.0)
        waited += 500.0
    await queues["A"].arm(44, ARM_ANY)
    for k in range(2):
        env.post_message("A", qo, WRITE, 200 + k)
    await env.ring("A", qo)
    kept = env.a.cqs.pop(44)
    env.intent.messages[("A", qo.qpn)] = []
    env.a.qps.pop(qo.qpn)
    await env.drain()
    await env.sim.sleep(20_000.0)
    env.a.cqs[44] = kept
    _events_match(env, queues["A"], [(EV_CQ_ERROR, 44, 0), (EV_QP_FATAL, 196, 6)], "CQ overflow")
    if "A" in monitors:
        check_event_writes(env, monitors["A"], queues["A"], _cq_ranges(env.a))
    env.a.cqs.pop(44)
    await env.finish()


async def host_errors(env, build):
    """A payload read of a SEND and a CQE write are answered SLVERR. Each failed request counts
    once in HOST_ERRORS. The SEND's packet leaves with a bad ICRC, which the peer drops, its WQE
    completes with status 2 (local QP operation error) and the QP goes to ERR with a QP_FATAL
    event of cause 7. The failed CQE write raises CQ_ERROR for its CQ with cause 10. Other QPs
    keep running. The model knows nothing of host errors, so the four QPs involved are left out
    of the model's checks and their outcomes are checked here."""
    from env.events import event_keys
    from model.events import EV_CQ_ERROR, EV_QP_FATAL

    await env.setup()
    queues, _ = await _events_setup(env, "AB")
    mtu = 1024
    qa, qb = await env.connect(SVC_RC, 200, 201, mtu=MTU_CODES[mtu], cqn_a=50, cqn_b=51)
    source = env.a.reg_mr(2 * 4096)
    start = (4096 - source.va % 4096) % 4096
    page = source.pieces(start, 1)[0][0]
    rec = env.post_message("A", qa, SEND, 512, src_mr=source, src_offset=start, recv_size=512)
    buffer = env.b.qps[201].recv_posted[rec.idx]
    env.memory_exempt.setdefault("B", []).extend(buffer.mr.pieces(0, buffer.mr.length))
    env.wire["AB"].loose_qps.add(201)
    env.wire["AB"].spoiled_qps.add(201)
    if env.mode == "rtl":
        env.sides["A"].host.read_errors.append((page, page + 4096))
    await env.ring("A", qa)
    await env.sim.sleep(20_000.0)
    if env.mode == "rtl":
        cqes = await env.a.poll_cq(env.a.cqs[50], 1, timeout_ns=20_000.0)
        got = [(c["qpn"], c["wqe_idx"], c["status"], c["is_recv"]) for c in cqes]
        if got != [(200, rec.idx, 2, 0)]:
            env.problems.add(f"failed payload read: send CQEs {got}, expected status 2 for WQE {rec.idx}")
        recv = await env.b.poll_cq(env.b.cqs[51], 1, timeout_ns=0.0)
        if recv:
            env.problems.add(f"failed payload read: the peer completed a receive {recv}")
        await env.expect_counter("B", "CntDropIcrc", 1)
        events = event_keys(queues["A"].poll())
        if events != [(EV_QP_FATAL, 200, 7)]:
            env.problems.add(f"failed payload read: A event entries {events}, expected QP_FATAL 200 cause 7")

    qc, qd = await env.connect(SVC_RC, 202, 203, mtu=MTU_CODES[mtu], cqn_a=52, cqn_b=53)
    cq = env.b.cqs[53]
    if env.mode == "rtl":
        env.sides["B"].host.write_errors.append((cq.base + 32, cq.base + 64))
    for k in range(3):
        env.post_message("A", qc, SEND, 100 + k)
    await env.ring("A", qc)
    await env.sim.sleep(20_000.0)
    if env.mode == "rtl":
        events = event_keys(queues["B"].poll())
        if events != [(EV_CQ_ERROR, 53, 10)]:
            env.problems.add(f"failed CQE write: B event entries {events}, expected CQ_ERROR 53 cause 10")
    for driver, qpns, cqns in ((env.a, (200, 202), (50, 52)), (env.b, (201, 203), (51, 53))):
        for qpn in qpns:
            driver.qps.pop(qpn)
        for cqn in cqns:
            driver.cqs.pop(cqn)

    healthy, _ = await env.connect(SVC_RC, 204, 205, mtu=MTU_CODES[mtu])
    for k in range(6):
        env.post_message("A", healthy, (SEND, WRITE)[k % 2], 700 * k + 5)
    await env.ring("A", healthy)
    await env.drain()
    if env.mode == "rtl":
        await env.expect_counter("A", "CntHostErrors", 1)
        await env.expect_counter("B", "CntHostErrors", 1)
        env.counter_groups.append(("CntRxPackets", "CntDropIcrc"))
    await env.finish()

async def local_invalidate_keys(env, build):
    """A local invalidate WQE invalidates its key in host memory once the WQEs before it have
    completed, and completes with opcode 5 and status 0. A SEND behind it that uses the key
    completes with a local protection error and its QP goes to ERR. A local invalidate whose key
    byte or protection domain does not match completes with status 4, changes nothing and moves
    its QP to ERR. The same on UC, where a failure moves the QP to SQE."""
    from model.events import EV_QP_FATAL

    await env.setup()
    queues, _ = await _events_setup(env, "A")

    def key_entry(mr):
        return S_KEY.unpack(S_KEY.from_bytes(env.a.mem.read(env.a.key_base + 64 * (mr.key >> 8), 64)))

    qa, _ = await env.connect(SVC_RC, 210, 211, mtu=MTU_CODES[1024], cqn_a=60)
    source = env.a.reg_mr(5000)
    env.post_message("A", qa, SEND, 3000, src_mr=source)
    env.post_message("A", qa, WRITE, 2000, src_mr=source, src_offset=3000)
    env.post_local_invalidate("A", qa, source.key)
    await env.ring("A", qa)
    await env.drain()
    entry = key_entry(source)
    if entry["state"] != 2 or entry["generation"] != 1:
        env.problems.add(f"RC local invalidate: key entry state {entry['state']} generation {entry['generation']}")
    late = env.post_message("A", qa, SEND, 100, src_mr=source)
    late.expect_status = 4
    env.intent.lost.add(("A", qa.qpn, late.idx))
    await env.ring("A", qa)
    await env.drain()
    _events_match(env, queues["A"], [(EV_QP_FATAL, 210, 8)], "SEND with an invalidated key")

    qc, _ = await env.connect(SVC_RC, 212, 213, mtu=MTU_CODES[1024], cqn_a=61)
    kept = env.a.reg_mr(100)
    bad = env.post_local_invalidate("A", qc, kept.key ^ 0x01)
    bad.expect_status = 4
    await env.ring("A", qc)
    await env.drain()
    qd, _ = await env.connect(SVC_RC, 214, 215, mtu=MTU_CODES[1024], cqn_a=62)
    foreign = env.a.reg_mr(100, pd=2)
    other = env.post_local_invalidate("A", qd, foreign.key)
    other.expect_status = 4
    await env.ring("A", qd)
    await env.drain()
    _events_match(env, queues["A"], [(EV_QP_FATAL, 212, 8), (EV_QP_FATAL, 214, 8)], "failed local invalidates")
    for mr, name in ((kept, "wrong key byte"), (foreign, "other protection domain")):
        entry = key_entry(mr)
        if entry["state"] != 1 or entry["generation"] != 0:
            env.problems.add(f"{name}: key entry state {entry['state']} generation {entry['generation']}")

    qu, _ = await env.connect(SVC_UC, 216, 217, mtu=MTU_CODES[1024], cqn_a=63)
    region = env.a.reg_mr(2500)
    env.post_message("A", qu, SEND, 2500, src_mr=region)
    env.post_local_invalidate("A", qu, region.key, signaled=False)
    env.post_message("A", qu, SEND, 10)
    await env.ring("A", qu)
    await env.drain()
    entry = key_entry(region)
    if entry["state"] != 2:
        env.problems.add(f"UC local invalidate: key entry state {entry['state']}")
    await env.finish()


SCENARIOS.update({
    "uc_drops": (uc_drops, {}),
    "ud_paths": (ud_paths, {}),
    "pkey_members": (pkey_members, {}),
    "send_inv_race": (send_inv_race, {}),
    "dereg_stream": (dereg_stream, {}),
    "cq_events": (cq_events, {}),
    "eq_overflow": (eq_overflow, {}),
    "host_errors": (host_errors, {}),
    "local_invalidate_keys": (local_invalidate_keys, {}),
})
# ----------------------------------------------------------------- recovery
RECOVERY_COUNTERS = ("CntAckDrops", "CntTimeouts", "CntRewinds", "CntRnrWaits")
LOSSY_OPS = (SEND, SEND_IMM, WRITE, WRITE_IMM)


def requests_of(env, qp, direction="AB"):
    """Request packets of a QP as they left its engine, in order."""
    return [e for e in env.events if e.direction == direction and e.packet is not None
            and e.packet.dest_qp == qp.peer and e.packet.op not in pk.RESPONSE_OPS and e.action != "inject"]


def responses_to(env, qp, direction="BA"):
    return [e for e in env.events if e.direction == direction and e.packet is not None
            and e.packet.dest_qp == qp.qpn and e.packet.op == pk.ACKNOWLEDGE]


def is_seq_nak(p):
    return p.aeth is not None and p.aeth[0] == pk.AETH_NAK << 5


def is_rnr_nak(p):
    return p.aeth is not None and p.aeth[0] >> 5 == pk.AETH_RNR


def resends(env, qp, direction="AB"):
    """Requests sent again, with the index of each in the QP's request list."""
    seen, out = set(), []
    for i, e in enumerate(requests_of(env, qp, direction)):
        if e.packet.psn in seen:
            out.append((i, e))
        seen.add(e.packet.psn)
    return out


def nak_to_resend_cycles(env, qp, nak):
    """Cycles from the NAK's last beat entering the requester to the first beat of the first
    request it caused to be sent again."""
    arrival = env.arrival_ns(nak)
    later = [e for _, e in resends(env, qp) if e.packet.psn == nak.packet.psn and arrival is not None
             and e.left_ns > arrival]
    return (later[0].left_ns - arrival) / 3.0 if later else None


def tick_ns(env):
    return env.sides["A"].model.tick_ns()


def ack_timeout_ns(env, code):
    """The local ACK timeout as the requirements state it, 4.096 us x 2^code."""
    return 4096.0 * (1 << code)


def rc_ack(env, qp, psn, syndrome, msn=0):
    """An ACK or NAK to qp on side A as its peer would send it."""
    return pk.Packet(opcode=pk.RC | pk.ACKNOWLEDGE, psn=psn, dest_qp=qp.qpn, aeth=(syndrome, msn), dlid=env.a.lid,
                     slid=env.b.lid, pkey=0xFFFF)


async def expect_counters(env, side, **values):
    for name, value in values.items():
        await env.expect_counter(side, name, value)


async def wait_until(env, predicate, limit_ns, step_ns=1000.0):
    start = env.sim.now()
    while not predicate():
        if env.sim.now() - start > limit_ns:
            return False
        await env.sim.sleep(step_ns)
    return True


async def lossy_random(env, build, qps=2, messages=24, drop=0.02, corrupt=0.015, duplicate=0.02):
    """Random RC SENDs and WRITEs, with and without immediate, of mixed sizes on QPs of every MTU,
    both ways through a link that drops, corrupts and duplicates packets on a fixed seed. The
    recovery counters depend on where the engine's send point stood when each response came, which
    a shadow cannot see, so they are checked by the directed tests only."""
    await env.setup()
    for d in env.dirs.values():
        d.faults.drop, d.faults.corrupt, d.faults.duplicate = drop, corrupt, duplicate
    rng = env.rng
    pairs = []
    for i in range(qps):
        mtu = (256, 512, 1024, 2048, 4096)[(i + env.cfg.seed) % 5]
        psn = rng.choice((None, (1 << 24) - 5))
        pair = await env.connect(SVC_RC, 100 + 2 * i, 101 + 2 * i, mtu=MTU_CODES[mtu], sq_log=7, rq_log=7,
                                 timeout=3, retry=7, rnr_retry=7, psn_a=psn, psn_b=psn)
        pairs.append((mtu, pair))
    for k in range(messages):
        for mtu, (qa, qb) in pairs:
            for src, qp in (("A", qa), ("B", qb)):
                kind = rng.random()
                if kind < 0.15:
                    length = rng.choice((0, 1, 4, 63, 64))
                elif kind < 0.6:
                    length = rng.randrange(1, 3 * mtu + 2)
                elif kind < 0.9:
                    length = rng.choice((mtu - 1, mtu, mtu + 1, 2 * mtu))
                else:
                    length = rng.randrange(8 * mtu, 16 * mtu)
                env.post_message(src, qp, rng.choice(LOSSY_OPS), length, signaled=rng.random() < 0.8,
                                 inline=length <= 64 and rng.random() < 0.5)
    for mtu, (qa, qb) in pairs:
        await env.ring("A", qa)
        await env.ring("B", qb)
    await env.drain(timeout_ns=1_500_000.0 if messages < 50 else 4_000_000.0)
    faults = {d: {k: v for k, v in env.dirs[d].stats.items() if v} for d in env.dirs}
    if not any(env.dirs[d].stats["dropped"] for d in env.dirs):
        env.problems.add(f"the link dropped nothing ({faults}); change the seed or the rates")
    env.result = dict(rewinds=sum(env.sides[s].model.counters[P.enums["counter_e"]["CntRewinds"]] for s in "AB"))
    await env.finish()


async def lossy_random_long(env, build):
    await lossy_random(env, build, qps=5, messages=60)


async def nak_in_wrapped_message(env, build):
    """A packet lost inside a message whose PSNs wrap: go-back-N resumes at the lost PSN, at the
    byte offset (PSN - first PSN) x MTU, not at the start of the message."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    first = (1 << 24) - 3
    qa, _ = await env.connect(SVC_RC, 110, 111, mtu=MTU_CODES[256], psn_a=first, timeout=6)
    lost = (0x000001, 0x000008)
    for psn in lost:
        env.dirs["AB"].rules.append([lambda i, p, psn=psn: p.dest_qp == 111 and p.psn == psn, "drop", 1])
    # a SEND on PSNs 0xFFFFFD to 0x000004, then a WRITE on 0x000005 to 0x00000A
    env.post_message("A", qa, SEND, 8 * 256)
    await env.ring("A", qa)
    await env.drain()
    env.post_message("A", qa, WRITE, 6 * 256 - 17)
    await env.ring("A", qa)
    await env.drain()
    again = sorted({e.packet.psn for _, e in resends(env, qa)})
    if again != [1, 2, 3, 4, 8, 9, 10]:
        env.problems.add(f"resent psns {[hex(n) for n in again]}, expected 0x1 to 0x4 and 0x8 to 0xa")
    await expect_counters(env, "A", CntRewinds=2, CntTimeouts=0)
    await expect_counters(env, "B", CntSeqNaks=2)
    await env.finish()


async def lost_ack(env, build, code=3, tick_cycles=None):
    """The only ACK of a WRITE is lost. The requester times out, resends from una_psn, and the
    retransmission leaves within one tick of the programmed timeout after the last request."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    if tick_cycles is not None:
        await env.a.dev.reg_write(P.RegTimerTick, tick_cycles)
    qa, _ = await env.connect(SVC_RC, 112, 113, mtu=MTU_CODES[1024], timeout=code)
    env.dirs["BA"].rules.append([lambda i, p: p.dest_qp == 112 and p.op == pk.ACKNOWLEDGE, "drop", 1])
    env.post_message("A", qa, WRITE, 3 * 1024)
    await env.ring("A", qa)
    await env.drain()
    sent = requests_of(env, qa)
    again = resends(env, qa)
    if len(sent) != 6 or not again or again[0][1].packet.psn != qa.start_psn:
        env.problems.add(f"expected three packets, then the three again from psn {qa.start_psn}: "
                         f"{[hex(e.packet.psn) for e in sent]}")
    else:
        gap = again[0][1].left_ns - sent[again[0][0] - 1].left_ns
        tick = tick_ns(env)
        programmed = (1 << code) * tick if tick_cycles is not None else ack_timeout_ns(env, code)
        # With a tick shorter than the lead the check comes a whole tick early, and the
        # retransmission leaves up to one lead before the programmed timeout.
        early = tick + (env.sides["A"].model.regs[P.RegRecoveryLead] * 3.0 if tick_cycles is not None else 0.0)
        env.result = dict(lost_ack_us=gap / 1000, lost_ack_limit_us=(programmed + tick) / 1000)
        if gap > programmed + tick:
            env.problems.add(f"retransmission {gap:.0f} ns after the last request, limit {programmed + tick:.0f} ns")
        if gap < programmed - early:
            env.problems.add(f"retransmission {gap:.0f} ns after the last request, before the {programmed:.0f} ns "
                             "timeout")
    await expect_counters(env, "A", CntTimeouts=1, CntRewinds=1)
    await expect_counters(env, "B", CntDupRequests=3)
    await env.finish()


async def lost_ack_short_tick(env, build):
    """The same with TIMER_TICK at 200 cycles, below RECOVERY_LEAD, and a timeout of 32 ticks."""
    await lost_ack(env, build, code=5, tick_cycles=200)


async def lost_nak(env, build, code=3):
    """A request and the sequence-error NAK it causes are both lost, so only the timer recovers."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    qa, _ = await env.connect(SVC_RC, 114, 115, mtu=MTU_CODES[512], timeout=code)
    target = pk.psn_add(qa.start_psn, 4)
    env.dirs["AB"].rules.append([lambda i, p: p.dest_qp == 115 and p.psn == target, "drop", 1])
    env.dirs["BA"].rules.append([lambda i, p: p.dest_qp == 114 and is_seq_nak(p), "drop", 1])
    for k in range(10):
        env.post_message("A", qa, WRITE, 500)
    await env.ring("A", qa)
    await env.drain()
    again = resends(env, qa)
    if not again or again[0][1].packet.psn != target:
        env.problems.add(f"the first resent psn is not the lost {target:#x}: {[hex(e.packet.psn) for _, e in again]}")
    await expect_counters(env, "A", CntTimeouts=1, CntRewinds=1)
    await expect_counters(env, "B", CntSeqNaks=1)
    await env.finish()


async def retry_exhaustion(env, build, retry=2, code=2):
    """Every request of a QP is lost. After retry_init timeouts the next one exhausts the count:
    the WQE completes with status 12 and the QP goes to ERR."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    qa, _ = await env.connect(SVC_RC, 116, 117, mtu=MTU_CODES[1024], timeout=code, retry=retry)
    env.dirs["AB"].rules.append([lambda i, p: p.dest_qp == 117, "drop", 1000])
    rec = env.post_message("A", qa, SEND, 1500, signaled=False)
    rec.expect_status = 12
    env.intent.lost.add(("A", qa.qpn, rec.idx))
    await env.ring("A", qa)
    limit = (retry + 3) * 2 * ack_timeout_ns(env, code)
    await wait_until(env, lambda: sum(e.packet.psn == qa.start_psn for e in requests_of(env, qa)) > retry, limit)
    await env.sim.sleep(ack_timeout_ns(env, code) + 2 * tick_ns(env))
    if env.shadowed:
        # the timeout that exhausts the count sends nothing, so the shadow model hears of it here,
        # before software polls the CQE
        env.sides["A"].model.timeout(qa.qpn)
    await env.drain(timeout_ns=limit)
    firsts = [e for e in requests_of(env, qa) if e.packet.psn == qa.start_psn]
    if len(firsts) != retry + 1:
        env.problems.add(f"the first packet was sent {len(firsts)} times, expected {retry + 1}")
    sent = requests_of(env, qa)
    for earlier, later in zip(firsts, firsts[1:]):
        last = max(e.left_ns for e in sent if e.left_ns < later.left_ns)
        gap = later.left_ns - last
        if not ack_timeout_ns(env, code) - tick_ns(env) <= gap <= ack_timeout_ns(env, code) + tick_ns(env):
            env.problems.add(f"a retransmission left {gap:.0f} ns after the last request, not within one tick of "
                             f"the {ack_timeout_ns(env, code):.0f} ns timeout")
    await expect_counters(env, "A", CntTimeouts=retry, CntRewinds=retry)
    await env.finish()


async def rnr_exhaustion(env, build, rnr_retry=2):
    """A SEND meets an empty receive queue every time. The RNR NAK that finds rnr_retry_left at 0
    completes the WQE with status 13 and moves the QP to ERR."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    qa, _ = await env.connect(SVC_RC, 118, 119, mtu=MTU_CODES[1024], min_rnr_timer=2, rnr_retry=rnr_retry,
                              timeout=6)
    rec = env.post_message("A", qa, SEND, 700, post_recv=False)
    rec.expect_status = 13
    env.intent.lost.add(("A", qa.qpn, rec.idx))
    await env.a.ring_sq(qa)
    await env.drain(timeout_ns=400_000.0)
    naks = [e for e in responses_to(env, qa) if is_rnr_nak(e.packet)]
    if len(naks) != rnr_retry + 1:
        env.problems.add(f"{len(naks)} RNR NAKs, expected {rnr_retry + 1}")
    await expect_counters(env, "A", CntRnrWaits=rnr_retry, CntRewinds=0, CntTimeouts=0)
    await expect_counters(env, "B", CntRnrNaks=rnr_retry + 1)
    await env.finish()


async def rnr_srq_back_to_back(env, build, sends=6):
    """SENDs back to back meet an empty SRQ with unlimited RNR retry. The first draws RNR NAKs, the
    rest of the gap draws nothing, and the transport retry count is never spent. Once receives are
    posted everything completes in order."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    srq = await env.b.create_srq(4, 6, pd=1)
    qa, _ = await env.connect(SVC_RC, 120, 121, mtu=MTU_CODES[512], srq_b=srq, min_rnr_timer=1, rnr_retry=7,
                              retry=1, timeout=6)
    recs = [env.post_message("A", qa, (SEND, SEND_IMM)[k % 2], 100 + 400 * k, post_recv=False) for k in range(sends)]
    await env.a.ring_sq(qa)
    ok = await wait_until(env, lambda: len([e for e in responses_to(env, qa) if is_rnr_nak(e.packet)]) >= 3,
                          200_000.0)
    if not ok:
        env.problems.add("fewer than three RNR NAKs came back")
    peer = env.b.qps[qa.peer]
    for rec in recs:
        env.b.post_recv(peer, env.b.reg_mr(rec.length), 0, rec.length)
    await env.b.ring_rq(peer)
    await env.drain(timeout_ns=300_000.0)
    for e in responses_to(env, qa):
        if is_rnr_nak(e.packet) and e.packet.psn != qa.start_psn:
            env.problems.add(f"RNR NAK at psn {e.packet.psn:#x}, expected only at {qa.start_psn:#x}")
    await expect_counters(env, "B", CntSeqNaks=0)
    await expect_counters(env, "A", CntRewinds=0, CntTimeouts=0)
    await env.finish()


async def rnr_waits_free_the_store(env, build, waiting=16, per_qp=12, messages=16, free_qpns=(150, 180)):
    """QPs in unlimited RNR retry, each with a full send queue, must not keep one more QP from
    sending and completing its messages. The free QP sends the same messages alone first, and
    with the others waiting it may take at most twice as long plus 20 us."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    stuck = []
    ahn = None
    for i in range(waiting):
        qa, _ = await env.connect(SVC_RC, 130 + i, 160 + i, mtu=MTU_CODES[1024], sq_log=5, rq_log=5, min_rnr_timer=6,
                                  rnr_retry=7, timeout=8, ahn=ahn, cq_log=10)
        ahn = qa.ahn
        stuck.append(qa)
    free, _ = await env.connect(SVC_RC, *free_qpns, mtu=MTU_CODES[1024], sq_log=7, ahn=ahn, cqn_a=1, cqn_b=1)

    async def free_run():
        done = len([c for c in env.a.cqs[1].polled if c["qpn"] == free.qpn and not c["is_recv"]]) + messages
        for k in range(messages):
            env.post_message("A", free, (WRITE, SEND)[k % 2], 2048)
        start = env.sim.now()
        await env.ring("A", free)
        while env.sim.now() - start < 1_000_000.0:
            await env.a.poll_cq(env.a.cqs[1], messages, timeout_ns=0.0)
            if len([c for c in env.a.cqs[1].polled if c["qpn"] == free.qpn and not c["is_recv"]]) >= done:
                break
            await env.sim.sleep(500.0)
        return env.sim.now() - start

    alone = await free_run()
    recs = {qa.qpn: [env.post_message("A", qa, SEND, 256, post_recv=False) for _ in range(per_qp)] for qa in stuck}
    for qa in stuck:
        await env.a.ring_sq(qa)
    if not await wait_until(env, lambda: all(any(is_rnr_nak(e.packet) for e in responses_to(env, qa))
                                             for qa in stuck), 100_000.0):
        env.problems.add("not every waiting QP drew an RNR NAK before the free QP started")
    beside = await free_run()
    bound = 2 * alone + 20_000.0
    env.result = dict(free_qp_alone_us=alone / 1000, free_qp_beside_waits_us=beside / 1000)
    if beside > bound:
        env.problems.add(f"the free QP took {beside / 1000:.0f} us for {messages} messages while {waiting} QPs waited "
                         f"on RNR NAKs, {alone / 1000:.0f} us alone (bound {bound / 1000:.0f} us)")
    for qa in stuck:
        peer = env.b.qps[qa.peer]
        for rec in recs[qa.qpn]:
            env.b.post_recv(peer, env.b.reg_mr(rec.length), 0, rec.length)
        await env.b.ring_rq(peer)
    await env.drain(timeout_ns=600_000.0)
    await expect_counters(env, "A", CntTimeouts=0)
    await env.finish()


async def rnr_wake_list_full(env, build):
    """Seventeen QPs wait on RNR NAKs, one more than the wake list holds, so one of them waits in
    the deferred ring. An eighteenth QP must still get through."""
    await rnr_waits_free_the_store(env, build, waiting=17)


async def rnr_ignores_seq_nak(env, build):
    """While an RNR wait is armed, a sequence-error NAK at una_psn is ignored and counted in
    ACK_DROPS. The responder never sends one there, so the test puts one on the link."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    qa, _ = await env.connect(SVC_RC, 122, 123, mtu=MTU_CODES[512], min_rnr_timer=5, rnr_retry=7, retry=0,
                              timeout=6)
    rec = env.post_message("A", qa, SEND, 300, post_recv=False)
    await env.a.ring_sq(qa)
    if not await wait_until(env, lambda: any(is_rnr_nak(e.packet) for e in responses_to(env, qa)), 50_000.0):
        env.problems.add("no RNR NAK came back")
    await env.sim.sleep(5000.0)
    env.inject("BA", rc_ack(env, qa, qa.start_psn, pk.AETH_NAK << 5))
    await env.sim.sleep(5000.0)
    peer = env.b.qps[qa.peer]
    env.b.post_recv(peer, env.b.reg_mr(rec.length), 0, rec.length)
    await env.b.ring_rq(peer)
    await env.drain(timeout_ns=300_000.0)
    await expect_counters(env, "A", CntAckDrops=1, CntRewinds=0, CntTimeouts=0)
    await env.finish()


async def ack_range(env, build):
    """ACKs and NAKs outside the outstanding range are dropped, counted and change nothing, across
    the PSN wrap: with una_psn 0xFFFFFE and next_psn 0x000003, ACKs from 0xFFFFFD to 0x000002 are
    taken and 0x000003 and 0xFFFFFC are not."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    first = (1 << 24) - 2
    qa, _ = await env.connect(SVC_RC, 124, 125, mtu=MTU_CODES[256], psn_a=first, timeout=5)
    # hold B's ACK until the stray ones are in
    env.dirs["BA"].rules.append([lambda i, p: p.dest_qp == 124, "drop", 1])
    env.post_message("A", qa, WRITE, 5 * 256)
    await env.ring("A", qa)
    await wait_until(env, lambda: len(requests_of(env, qa)) >= 5, 50_000.0)
    await env.sim.sleep(3000.0)
    ack = pk.AETH_ACK << 5 | pk.CREDIT_INVALID
    for psn, syndrome in ((0x000003, ack), (0xFFFFFC, ack), (0xFFFFFD, pk.AETH_NAK << 5), (0x000003, pk.AETH_NAK << 5),
                          (0xFFFFFD, ack), (0x000000, 0x40), (0x000000, 0x80)):
        env.inject("BA", rc_ack(env, qa, psn, syndrome))
        await env.sim.sleep(300.0)
    await env.sim.sleep(2000.0)
    env.inject("BA", rc_ack(env, qa, 0x000002, ack))
    await env.drain(timeout_ns=100_000.0)
    await expect_counters(env, "A", CntAckDrops=6, CntRewinds=0, CntTimeouts=0)
    await env.finish()


async def nak_held_in_queue(env, build, code=6):
    """A lost WRITE draws a sequence-error NAK while B's link is held, so the NAK waits in B's ACK
    queue while the rest of the gap arrives. It must leave, unchanged, and recovery needs no
    timeout."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    qa, _ = await env.connect(SVC_RC, 126, 127, mtu=MTU_CODES[1024], timeout=code)
    target = pk.psn_add(qa.start_psn, 3)
    env.dirs["AB"].rules.append([lambda i, p: p.dest_qp == 127 and p.psn == target, "drop", 1])
    hold = getattr(env, "hold_link", None)
    for k in range(24):
        env.post_message("A", qa, WRITE, 900)
    await env.ring("A", qa)
    if hold is not None:
        # hold B's link from the loss on, so the NAK waits in B's queue behind the gap's fill
        await wait_until(env, lambda: any(e.packet.psn == target for e in requests_of(env, qa)), 50_000.0, 100.0)
        await hold("BA", 6000.0)
    await env.drain()
    naks = [e for e in responses_to(env, qa) if is_seq_nak(e.packet)]
    if len(naks) != 1 or naks[0].packet.psn != target:
        env.problems.add(f"expected one NAK at {target:#x}: {[hex(e.packet.psn) for e in naks]}")
    else:
        cycles = nak_to_resend_cycles(env, qa, naks[0])
        limit = 64 + env.cfg.host_latency_ns / 3.0
        if cycles is not None:
            env.result = dict(nak_to_resend_cycles=cycles)
        if cycles is None or cycles > limit:
            env.problems.add(f"the retransmission left {cycles} cycles after the NAK arrived, limit {limit:.0f}")
    await expect_counters(env, "A", CntTimeouts=0, CntRewinds=1)
    await env.finish()


async def acks_at_queue_head(env, build, writes=48):
    """Many small WRITEs on one QP while B's link is held now and then, so new ACKs meet the
    queue head as it leaves. ACK PSNs never go back and the last one covers the last WRITE."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    qa, _ = await env.connect(SVC_RC, 128, 129, mtu=MTU_CODES[256], timeout=6)
    for k in range(writes):
        env.post_message("A", qa, WRITE, 8 + k)
    await env.ring("A", qa)
    hold = getattr(env, "hold_link", None)
    if hold is not None:
        for _ in range(6):
            await hold("BA", 700.0)
            await env.sim.sleep(400.0)
    await env.drain()
    acks = [e.packet.psn for e in responses_to(env, qa) if e.packet.aeth[0] >> 5 == pk.AETH_ACK]
    last = pk.psn_add(qa.start_psn, writes - 1)
    if not acks or acks[-1] != last:
        env.problems.add(f"last ACK {acks[-1] if acks else None}, expected {last}")
    if any(pk.psn_diff(b, a) < 0 for a, b in zip(acks, acks[1:])):
        env.problems.add(f"ACK PSNs go back: {acks}")
    await env.finish()


async def perf_recovery(env, build, loaders=8, message=256 << 10, code=4):
    """Recovery latency under the 8-QP WRITE load: a 4,096 B packet dropped, and a lost ACK."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    ahn = None
    pairs = []
    for i in range(loaders):
        pair = await env.connect(SVC_RC, 700 + i, 800 + i, mtu=MTU_CODES[4096], sq_log=4, ahn=ahn, timeout=8)
        ahn = pair[0].ahn
        pairs.append(pair)
    nak_qp, _ = await env.connect(SVC_RC, 710, 810, mtu=MTU_CODES[4096], ahn=ahn, timeout=8)
    # the lost ACK is measured on an idle link, where a request leaves soon after its timer starts
    ack_qp, _ = await env.connect(SVC_RC, 711, 811, mtu=MTU_CODES[4096], ahn=ahn, timeout=code)
    lost = pk.psn_add(nak_qp.start_psn, 5)
    env.dirs["AB"].rules.append([lambda i, p: p.dest_qp == 810 and p.psn == lost, "drop", 1])
    env.dirs["BA"].rules.append([lambda i, p: p.dest_qp == 711 and p.op == pk.ACKNOWLEDGE, "drop", 1])
    src = env.a.reg_mr(message)
    dst = env.b.reg_mr(message)
    data = env.payload(message)
    for qa, _ in pairs:
        env.post_message("A", qa, WRITE, message, src_mr=src, dst_mr=dst, data=data)
        await env.a.ring_sq(qa)
    await env.sim.sleep(20_000.0)
    env.post_message("A", nak_qp, WRITE, 12 * 4096)
    await env.ring("A", nak_qp)
    await env.drain(timeout_ns=4_000_000.0, settle_ns=0.0)
    env.post_message("A", ack_qp, WRITE, 4096)
    await env.ring("A", ack_qp)
    await env.drain(timeout_ns=400_000.0, settle_ns=0.0)
    result = {}
    naks = [e for e in responses_to(env, nak_qp) if is_seq_nak(e.packet)]
    again = resends(env, nak_qp)
    cycles = nak_to_resend_cycles(env, nak_qp, naks[0]) if naks else None
    if cycles is not None:
        result["recovery_nak_cycles"] = cycles
        busy = [e for e in env.events if e.direction == "AB" and e.packet is not None
                and naks[0].left_ns <= e.left_ns <= again[0][1].left_ns and e.packet.dest_qp != 810]
        # the model pair's link queues without limit, so there the load ends first
        if not busy and env.mode == "rtl":
            env.problems.add("no other QP sent while the retransmission was prepared; the load had ended")
    else:
        env.problems.add(f"no NAK and retransmission to measure ({len(naks)} NAKs, {len(again)} resent)")
    sent = requests_of(env, ack_qp)
    again = resends(env, ack_qp)
    if again:
        gap = again[0][1].left_ns - sent[again[0][0] - 1].left_ns
        result["recovery_timeout_over_us"] = (gap - ack_timeout_ns(env, code)) / 1000
    else:
        env.problems.add("the lost ACK was never recovered")
    env.result = result
    await env.finish()


SCENARIOS.update({
    "lossy_random": (lossy_random, {}),
    "lossy_random_long": (lossy_random_long, dict(seed=3)),
    "nak_in_wrapped_message": (nak_in_wrapped_message, {}),
    "lost_ack": (lost_ack, {}),
    "lost_ack_short_tick": (lost_ack_short_tick, {}),
    "lost_nak": (lost_nak, {}),
    "retry_exhaustion": (retry_exhaustion, {}),
    "rnr_exhaustion": (rnr_exhaustion, {}),
    "rnr_srq_back_to_back": (rnr_srq_back_to_back, {}),
    "rnr_waits_free_the_store": (rnr_waits_free_the_store, {}),
    "rnr_wake_list_full": (rnr_wake_list_full, {}),
    "rnr_ignores_seq_nak": (rnr_ignores_seq_nak, {}),
    "ack_range": (ack_range, {}),
    "nak_held_in_queue": (nak_held_in_queue, dict(backpressure=0.0, jitter_ns=0.0)),
    "acks_at_queue_head": (acks_at_queue_head, {}),
})
PERF["perf_recovery"] = (perf_recovery, dict(backpressure=0.0, jitter_ns=0.0))


async def gaps_on_two_qps(env, build, writes=24):
    """Back-to-back WRITEs of two QPs interleaved at line rate, after enough other QPs that their
    contexts start cold. A loss on each QP opens a gap: one NAK per gap, new requests after it
    are taken again, and no timeout is needed (pipeline model rule RULE_RESPONDER_LOCKS)."""
    env.extra_counters = RECOVERY_COUNTERS
    await env.setup()
    lines = build.get("CTX_ENTRIES", 256) * 3 // 4
    ahn = None
    for i in range(min(lines + 4, 60)):
        qa, _ = await env.connect(SVC_RC, 2 + i, 2 + i, mtu=MTU_CODES[256], sq_log=2, rq_log=2, ahn=ahn, cq_log=4)
        ahn = qa.ahn
    qx, _ = await env.connect(SVC_RC, 62, 62, mtu=MTU_CODES[256], ahn=ahn, timeout=6)
    qy, _ = await env.connect(SVC_RC, 63, 63, mtu=MTU_CODES[256], ahn=ahn, timeout=6)
    lost = {62: pk.psn_add(qx.start_psn, 5), 63: pk.psn_add(qy.start_psn, 9)}
    for qpn, psn in lost.items():
        env.dirs["AB"].rules.append([lambda i, p, qpn=qpn, psn=psn: p.dest_qp == qpn and p.psn == psn, "drop", 1])
    for k in range(writes):
        env.post_message("A", qx, WRITE, 200)
        env.post_message("A", qy, WRITE, 200)
    await env.a.ring_sq(qx)
    await env.a.ring_sq(qy)
    await env.drain()
    for qp in (qx, qy):
        naks = [e.packet.psn for e in responses_to(env, qp) if is_seq_nak(e.packet)]
        if naks != [lost[qp.peer]]:
            env.problems.add(f"QP {qp.qpn}: NAKs at {naks}, expected one at {lost[qp.peer]}")
    await expect_counters(env, "A", CntTimeouts=0, CntRewinds=2)
    await expect_counters(env, "B", CntSeqNaks=2)
    await env.finish()


SCENARIOS["gaps_on_two_qps"] = (gaps_on_two_qps, {})


async def qp_flush(env, build):
    """A QP that enters ERR flushes its outstanding and posted send WQEs and its posted receive WQEs,
    in ring order, with flush-error CQEs; WQEs posted while it stays in ERR are flushed by their
    doorbell; a QP on an SRQ leaves the SRQ alone and raises LAST_WQE_REACHED."""
    from model.events import EV_LAST_WQE

    await env.setup()
    queues, _ = await _events_setup(env, "AB")
    srq = await env.b.create_srq(4, 6, pd=1)
    qa, qb = await env.connect(SVC_RC, 210, 211, cqn_a=52, cqn_b=53, mtu=MTU_CODES[1024])
    _, sb = await env.connect(SVC_RC, 212, 213, cqn_a=54, cqn_b=55, srq_b=srq, mtu=MTU_CODES[1024])

    def check_flushed(cqes, qpn, first, count, is_recv, label):
        want = [dict(qpn=qpn, wqe_idx=(first + k) & 0xFFFF, status=5, is_recv=is_recv,
                     opcode=0x80 if is_recv else 0, byte_len=0) for k in range(count)]
        got = [{f: c[f] for f in want[0]} for c in cqes] if want else cqes
        if got != want:
            env.problems.add(f"{label}: CQEs {got}, expected {want}")

    # B's own receive queue: three posted receives are flushed when B enters ERR
    first = qb.rq_pi
    for _ in range(3):
        env.b.post_recv(qb, env.b.reg_mr(256), 0, 256)
    await env.b.ring_rq(qb)
    await env.b.modify_qp(qb, 6)
    check_flushed(await env.b.poll_cq(qb.rcq, 3), 211, first, 3, 1, "B receive flush")
    # software has handled these, and the receive check below counts messages of A only
    qb.rcq.polled = [c for c in qb.rcq.polled if c["status"] != 5]

    # A's requests go unanswered, because B drops them in ERR, and A then enters ERR with four
    # outstanding WRITEs
    dst = env.b.reg_mr(4096)
    first = qa.sq_pi
    for k in range(4):
        rec = env.post_message("A", qa, WRITE, 200 + k, dst_mr=dst, dst_offset=512 * k)
        rec.expect_status, rec.may_be_lost = 5, True
    await env.a.ring_sq(qa)
    await env.sim.sleep(15_000.0)
    dropped = await env.b.counter("CntDropQpState")
    if dropped < 4:
        env.problems.add(f"B counted {dropped} packets dropped for the QP state, expected at least 4 "
                         f"(A counters {await env.a.counters()}, B counters {await env.b.counters()})")
    await env.a.modify_qp(qa, 6)
    check_flushed(await env.a.poll_cq(qa.cq, 4), 210, first, 4, 0, "A send flush")

    # posted while in ERR: the doorbell flushes them
    first = qa.sq_pi
    for k in range(2):
        rec = env.post_message("A", qa, WRITE, 64, dst_mr=dst, dst_offset=3000 + 64 * k,
                               signaled=bool(k))
        rec.expect_status, rec.may_be_lost = 5, True
    await env.a.ring_sq(qa)
    check_flushed(await env.a.poll_cq(qa.cq, 2), 210, first, 2, 0, "A posted in ERR")
    if env.a.peek_cqe(qa.cq) is not None:
        env.problems.add("A wrote a CQE beyond the flushed WQEs")

    # a QP on an SRQ: no receive flush, the last-WQE-reached event instead
    srq_pi = srq.pi
    env.b.post_recv(sb, env.b.reg_mr(256), 0, 256)
    await env.b.ring_rq(sb)
    await env.b.modify_qp(sb, 6)
    await env.sim.sleep(2_000.0)
    if env.b.peek_cqe(sb.rcq) is not None:
        env.problems.add("B flushed a receive WQE of the SRQ")
    if srq.pi != (srq_pi + 1) & 0xFFFF:
        env.problems.add("the SRQ's producer index moved")
    _events_match(env, queues["B"], [(EV_LAST_WQE, 213, 0)], "SRQ QP to ERR")
    _events_match(env, queues["A"], [], "ModifyQp to ERR raises no QP-fatal event")
    for qp in (qa, qb, sb):
        qp.sq_ci = qp.sq_pi
    await env.finish(check_model=False)


SCENARIOS["qp_flush"] = (qp_flush, {})


async def sqd_drain(env, build):
    """MODIFY_QP to SQD in the middle of a stream of WRITEs: the send queue stops at a message
    boundary, SQ_DRAINED is raised once what was sent is acknowledged, and nothing more is sent
    until the QP is back in RTS, when the rest completes. Attributes can change in SQD."""
    from model.events import EV_SQ_DRAINED

    await env.setup()
    queues, _ = await _events_setup(env, "A")
    qa, qb = await env.connect(SVC_RC, 220, 221, cqn_a=56, cqn_b=57, mtu=MTU_CODES[256])
    size = 8192
    recs = [env.post_message("A", qa, WRITE, size, dst_mr=env.b.reg_mr(size)) for _ in range(6)]
    await env.a.ring_sq(qa)
    await env.sim.sleep(2_500.0)
    await env.a.modify_qp(qa, 4)
    events = []
    start = env.sim.now()
    while not events and env.sim.now() - start < 200_000.0:
        await env.sim.sleep(1_000.0)
        events = queues["A"].poll()
    if [(e.event_type, e.number) for e in events] != [(EV_SQ_DRAINED, 220)]:
        env.problems.add(f"events after SQD: {[(e.event_type, e.number) for e in events]}")

    # Whole messages only, every one of them acknowledged, and then silence
    done = await env.a.poll_cq(qa.cq, 6, timeout_ns=2_000.0)
    sent = await env.a.counter("CntTxPackets")
    await env.sim.sleep(20_000.0)
    if await env.a.counter("CntTxPackets") != sent:
        env.problems.add("A sent packets while drained in SQD")
    # a model starts every WQE at the doorbell, so only an engine leaves some for after SQD
    if len(done) >= 6 and env.mode == "rtl":
        env.problems.add("the drain did not stop the stream; the test needs an earlier SQD")
    for k, rec in enumerate(recs):
        placed = rec.dst_mr.read(0, size)
        if k < len(done) and placed != rec.data:
            env.problems.add(f"WRITE {k} completed before SQD_DRAINED but not placed")
        if k >= len(done) and placed != bytes(size):
            env.problems.add(f"WRITE {k} placed in part or whole after the drain boundary")
    if await env.a.modify_qp(qa, 4, min_rnr_timer=9) != P.CmdStOk:
        env.problems.add("an attribute change in SQD was refused")

    # Back to RTS: the rest goes out
    await env.a.modify_qp(qa, 3)
    await env.drain()
    if queues["A"].poll():
        env.problems.add("an event after the QP went back to RTS")
    env.result = dict(completed_before_drain=len(done))
    await env.finish(check_model=False)


SCENARIOS["sqd_drain"] = (sqd_drain, {})


async def sqe_flush(env, build):
    """A local protection error on a UC QP moves it to SQE: the failing WQE completes with its
    error, the WQEs behind it are flushed in order, no event is raised, a WQE posted in SQE is
    flushed by its doorbell, and after MODIFY_QP back to RTS new WQEs complete. The model checks
    every CQE."""
    await env.setup()
    queues, _ = await _events_setup(env, "A")
    qa, _ = await env.connect(SVC_UC, 230, 231, cqn_a=58, cqn_b=59, mtu=MTU_CODES[512])
    src = env.a.reg_mr(2048)
    good_key, src.key = src.key, src.key ^ 0x01
    bad = env.post_message("A", qa, WRITE, 700, src_mr=src)
    src.key = good_key
    bad.expect_status, bad.may_be_lost = 4, True
    behind = [env.post_message("A", qa, WRITE, 300 + 100 * k) for k in range(3)]
    for rec in behind:
        rec.expect_status, rec.may_be_lost = 5, True
    await env.ring("A", qa)
    await env.drain()
    posted = env.post_message("A", qa, WRITE, 64, signaled=False)
    posted.expect_status, posted.may_be_lost = 5, True
    await env.ring("A", qa)
    await env.drain()
    if queues["A"].poll():
        env.problems.add("an event for a move to SQE")
    await env.a.modify_qp(qa, 3)
    for k in range(2):
        env.post_message("A", qa, WRITE, 128 + k)
    await env.ring("A", qa)
    await env.drain()
    # UC completes a WQE once its payload is read, so give the last packet time to land
    await env.sim.sleep(5_000.0)
    await env.finish()


SCENARIOS["sqe_flush"] = (sqe_flush, {})


# READ and atomics live in their own file, which imports the helpers above
from env.scen_read import SCENARIOS as READ_SCENARIOS  # noqa: E402

SCENARIOS.update(READ_SCENARIOS)


from env.scen_qp import SCENARIOS_QP  # noqa: E402

SCENARIOS.update(SCENARIOS_QP)


from env.scen_atomics import SCENARIOS_ATOMICS  # noqa: E402

SCENARIOS.update(SCENARIOS_ATOMICS)
from env.scen_park import SCENARIOS_PARK  # noqa: E402

SCENARIOS.update(SCENARIOS_PARK)

from env.scen_events import SCENARIOS_EVENTS  # noqa: E402

SCENARIOS.update(SCENARIOS_EVENTS)
