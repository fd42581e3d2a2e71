"""Send scheduler: segmentation, lookups, WQE prefetch, retirement, residency and errors."""

import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))

from sch_env import (  # noqa: E402
    ACK_KIND, CMP_SWAP, FETCH_ADD, NAK_KIND, PSN_MASK, READ, RC, RNR_KIND, SEND, SEND_IMM,
    SEND_INV, ST_LOC_LEN, ST_LOC_PROT, ST_LOC_QP_OP, STOP, TIMEOUT_KIND, UC, UD, WRITE, WRITE_IMM,
    Env, Qp, mtu_bytes, psn_before, EPOCH, QPS_RTS, QPS_SQD, LOCAL_INV, OP_LOCK, TXB_REQ_DEPTH,
)

CLK_NS = 3
INPUTS = [
    "dbc_sch_note_valid_i", "sch_dbc_defer_ready_i", "dbc_sch_defer_pending_i",
    "dbc_epoch_note_valid_i", "rqc_epoch_note_valid_i", "sch_ctx_req_ready_i",
    "ctx_sch_rsp_valid_i", "sch_ctx_ah_req_ready_i", "ctx_sch_ah_rsp_valid_i",
    "sch_mtt_req_ready_i", "mtt_sch_rsp_valid_i", "sch_dma_rd_req_ready_i", "dma_rd_rsp_valid_i",
    "sch_dma_pay_req_ready_i", "sch_dma_free_ready_i", "sch_txb_req_ready_i",
    "sch_txb_retx_ready_i", "rqc_sch_retire_valid_i", "sch_rqc_rec_ready_i",
    "sch_rqc_cpl_ready_i", "rqc_sch_tick_i", "sch_cqe_drained_ready_i", "txb_sch_cpl_valid_i",
    "txb_sch_cpl_drop_i", "mtt_sch_inv_rsp_valid_i", "rqc_sch_wake_valid_i", "sch_mtt_retx_req_ready_i",
    "mtt_sch_retx_rsp_valid_i",
    "dma_sch_pay_taken_i",
]
# Leave reports of the builder's queues, which the model's builder drives when the design has them
TXB_REPORTS = ["txb_sch_req_pop_i", "txb_sch_retx_pop_i", "txb_sch_drop_i", "txb_sch_sent_i"]
OUTPUT_VALIDS = [
    "sch_dbc_defer_valid_o", "sch_ctx_req_valid_o", "sch_ctx_ah_req_valid_o",
    "sch_mtt_req_valid_o", "sch_dma_rd_req_valid_o", "sch_dma_pay_req_valid_o",
    "sch_dma_free_valid_o", "sch_txb_req_valid_o", "sch_txb_retx_valid_o", "sch_rqc_rec_valid_o",
    "sch_rqc_cpl_valid_o", "dbc_sch_note_ready_o", "rqc_sch_retire_ready_o",
    "sch_rqc_sent_valid_o", "sch_cqe_drained_valid_o", "txb_sch_cpl_ready_o", "sch_mtt_inv_req_valid_o",
    "sch_rqc_park_valid_o",
    "sch_mtt_retx_req_valid_o", "sch_mtt_cancel_o", "sch_mtt_retx_cancel_o",
]


async def start(dut, **kwargs):
    """Clock, reset with every valid and ready output checked low, and the model loop."""
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
    for name in INPUTS + [n for n in TXB_REPORTS if hasattr(dut, n)]:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    for name in OUTPUT_VALIDS:
        assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    dut.rst_n.value = 1
    env = Env(dut, **kwargs)
    cocotb.start_soon(env.run())
    return env


async def settle(env, cycles, until=None, limit=60000):
    """Run until `until()` holds (then `cycles` more), failing past `limit` cycles."""
    start_cycle = env.cycle
    while until is not None and not until():
        await RisingEdge(env.dut.clk)
        assert env.cycle - start_cycle < limit, f"watchdog: no progress in {limit} cycles"
        assert not env.errors, "\n".join(env.errors[:20])
    for _ in range(cycles):
        await RisingEdge(env.dut.clk)
    assert not env.errors, "\n".join(env.errors[:20])


def drained(env, qps):
    return all(not qp.exp_pkts for qp in qps) and all(
        qp.retire_ptr == sum(1 for w in qp.posted if w.get("error") is None)
        for qp in qps if qp.svc == RC and not any(
            w["opcode"] in (READ, CMP_SWAP, FETCH_ADD) for w in qp.posted)
    ) and all(not qp.exp_cpls for qp in qps)


def idle_exit_done(env, qps):
    return all(qp.req["active"] == 0 and not qp.pinned for qp in qps)


def check_tickets(env):
    inline_left = {t: o for t, o in env.ticket_owner.items()}
    assert not inline_left, f"tickets never returned: {inline_left}"
    assert sorted(env.tickets_free) == list(range(128)), "ticket pool corrupt"


@cocotb.test()
async def send_segmentation(dut):
    """RC, UC and UD sends and writes over every MTU and the awkward lengths."""
    env = await start(dut, seed=3, wqe_lat=60, txb_ready=0.7, pay_ready=0.8)
    qps = []
    for code in range(1, 6):
        mtu = mtu_bytes(code)
        psn = 0xFFFFF0 if code == 2 else 0x1000 * code
        qp = env.add_qp(Qp(10 + code, RC, mtu=code, psn=psn))
        qps.append(qp)
        lengths = [0, 1, mtu - 1, mtu, mtu + 1, 3 * mtu + 7]
        ops = [SEND, SEND_IMM, WRITE, WRITE_IMM, SEND_INV, WRITE]
        for i, length in enumerate(lengths):
            env.post(qp, ops[i % len(ops)], length, signaled=i % 2, solicited=(i >> 1) % 2)
        for length in (0, 1, 33, 64):
            env.post(qp, SEND_IMM if length % 2 else WRITE, length, inline=1, solicited=1)
        env.post(qp, WRITE, 4096 + 100, laddr=0x7000_0F00)
    # A long message for the AckReq every 64 packets, across the PSN wrap
    long_qp = env.add_qp(Qp(30, RC, mtu=1, psn=0xFFFFC0, log_size=4))
    qps.append(long_qp)
    env.post(long_qp, WRITE, 140 * 256 + 5)
    for i in range(9):
        env.post(long_qp, SEND, 20 + i, inline=i % 2)
    # UC and UD
    uc = env.add_qp(Qp(40, UC, mtu=1, psn=0x500))
    qps.append(uc)
    for length, op in ((0, SEND), (700, WRITE_IMM), (256, SEND_IMM), (12, WRITE)):
        env.post(uc, op, length, signaled=length % 2)
    env.post(uc, SEND, 40, inline=1)
    ud = env.add_qp(Qp(41, UD, mtu=2, psn=0x7))
    qps.append(ud)
    for length, op in ((0, SEND), (512, SEND_IMM), (100, SEND), (64, SEND_IMM)):
        env.post(ud, op, length, signaled=1, inline=int(length == 64))
    for qp in qps:
        env.ring_doorbell(qp)
    await settle(env, 50, until=lambda: drained(env, qps), limit=40000)
    sent = len(env.jobs)
    assert sent > 250, f"only {sent} jobs"
    # The live next PSN port, for the QPs that still hold their entries. A QP that has left
    # keeps something else in act_idx, and its next_psn is checked in the context below.
    checked = 0
    for qp in qps:
        if not qp.req["active"]:
            continue
        env.psn_idx = qp.req["act_idx"]
        await settle(env, 3)
        if qp.req["active"]:
            assert int(dut.sch_rqc_next_psn_o.value) == qp.exp_psn, f"QP {qp.qpn} live PSN"
            checked += 1
    assert checked, "every QP left before the live PSN check"
    # Idle QPs leave after the idle ticks and write their send state back
    await settle(env, 10, until=lambda: idle_exit_done(env, qps), limit=5000)
    for qp in qps:
        assert qp.req["next_psn"] == qp.exp_psn, f"QP {qp.qpn}: next_psn written back"
        assert qp.req["send_idx"] == qp.req["sq_pi"], f"QP {qp.qpn}: send_idx written back"
        assert qp.req["send_offset"] == 0
    check_tickets(env)
    assert len(env.cpls) == 9, "UC and UD completions"
    dut._log.info("%d jobs, %d acknowledgements", sent, len(env.rec_log))


@cocotb.test()
async def local_invalidate(dut):
    """A local invalidate on RC asks for its invalidation only once the WQEs before it are
    acknowledged, sends no packet, and completes with opcode 8 in SQ order before the WQEs behind
    it are sent. On UC it completes after the UC send before it."""
    env = await start(dut, seed=13)
    rc = env.add_qp(Qp(50, RC, mtu=1, psn=0x100))
    env.post(rc, SEND, 700)
    li = env.post(rc, LOCAL_INV, 0, imm=0x1234_56A5)
    env.post(rc, WRITE, 300)
    uc = env.add_qp(Qp(51, UC, mtu=1, psn=0x200))
    env.post(uc, SEND, 600)
    env.post(uc, LOCAL_INV, 0, imm=0x0000_33C3, signaled=0)
    env.post(uc, SEND, 10)
    for qp in (rc, uc):
        env.ring_doorbell(qp)
    await settle(env, 50, until=lambda: drained(env, [rc, uc]) and all(not q.exp_cpls for q in (rc, uc)),
                 limit=20000)
    assert len(env.inv_reqs) == 2, f"{len(env.inv_reqs)} invalidation requests"
    keys = {req["key"]: (req, recs, jobs) for _, req, recs, jobs in env.inv_reqs}
    req, recs, jobs = keys[li["imm_inv"]]
    assert req["pd"] == rc.pd and req["check_pd"] == 1
    assert any(q == rc.qpn and n > 0 for q, _, n in env.rec_log[:recs]), \
        "the RC local invalidate ran before its SEND was acknowledged"
    before = [j for _, j in env.jobs[:jobs] if j["qpn"] == rc.qpn]
    assert len(before) == 3, f"{len(before)} RC packets sent before the local invalidate, expected the SEND's 3"
    rc_psns = [j["psn"] for _, j in env.jobs if j["qpn"] == rc.qpn]
    assert rc_psns == list(range(0x100, 0x100 + len(rc_psns))) and len(rc_psns) == 5, \
        f"PSNs {rc_psns}: the local invalidate took a PSN"
    li_cpls = [c for c in env.cpls if c["opcode"] == LOCAL_INV]
    assert sorted(c["qpn"] for c in li_cpls) == [rc.qpn, uc.qpn]
    check_tickets(env)


@cocotb.test()
async def local_invalidate_in_own_qp(dut):
    """A local invalidate whose invalidation takes 600 cycles waits in its own QP: RC and UC
    packets of other QPs are sent meanwhile, the WQE behind it on its QP is sent only after its
    completion, and a second QP's local invalidate waits for the first to finish."""
    env = await start(dut, seed=47, inv_lat=(600, 601))
    rc = env.add_qp(Qp(52, RC, mtu=1, psn=0x100))
    env.post(rc, SEND, 300)
    li = env.post(rc, LOCAL_INV, 0, imm=0x0BAD_C0A5)
    env.post(rc, WRITE, 300)
    env.ring_doorbell(rc)
    await settle(env, 0, until=lambda: bool(env.inv_reqs), limit=4000)
    others = [env.add_qp(Qp(53, RC, mtu=1, psn=0x400)), env.add_qp(Qp(54, UC, mtu=1, psn=0x700))]
    for length in (1000, 20, 700, 1500):
        env.post(others[0], WRITE, length)
    for length in range(100, 1700, 100):
        env.post(others[1], SEND, length % 300)
    for qp in others:
        env.ring_doorbell(qp)
    late = env.add_qp(Qp(55, UC, mtu=1, psn=0x900))
    env.post(late, LOCAL_INV, 0, imm=0x0000_77C3)
    env.post(late, SEND, 40)
    env.ring_doorbell(late)
    await settle(env, 50, until=lambda: drained(env, [rc, late] + others), limit=20000)
    assert len(env.inv_reqs) == 2 and len(env.inv_answers) == 2, \
        f"{len(env.inv_reqs)} invalidation requests, {len(env.inv_answers)} answers"
    asked, req = env.inv_reqs[0][0], env.inv_reqs[0][1]
    answered = env.inv_answers[0]
    assert req["key"] == li["imm_inv"], f"first invalidation for key {req['key']:#x}"
    assert env.inv_reqs[1][0] > answered, "the second local invalidate did not wait for the first"
    during = [j for c, j in env.jobs if asked < c < answered and j["qpn"] in (53, 54)]
    assert len(during) >= 10, f"only {len(during)} packets of other QPs sent during the invalidation"
    li_cpl = [c for c, x in env.cpl_at if x["qpn"] == rc.qpn and x["opcode"] == LOCAL_INV]
    assert li_cpl and li_cpl[0] > answered, "the local invalidate completed before its answer"
    behind = [c for c, j in env.jobs if j["qpn"] == rc.qpn and j["psn"] >= 0x102]
    assert behind and min(behind) > li_cpl[0], "the WRITE behind the local invalidate left first"
    check_tickets(env)


@cocotb.test()
async def payload_kept_through_hold(dut):
    """The DMA answers payload requests four cycles after taking them, and the invalidations of a
    QP's local invalidates are answered so that a local invalidate reports to the table in about
    the cycle of such an answer, when no packet may leave. The packet keeps its ticket and leaves
    in a later cycle with it."""
    env = await start(dut, seed=53, pay_lead=4, inv_lat=(2000, 2001))
    kept = {"cycles": 0}

    async def watch_kept_tickets():
        while True:
            await RisingEdge(dut.clk)
            kept["cycles"] += int(dut.u_issue.pay_got_q.value)

    cocotb.start_soon(watch_kept_tickets())
    lis = env.add_qp(Qp(56, RC, mtu=1, psn=0x100))
    for _ in range(6):
        env.post(lis, LOCAL_INV, 0, imm=0x0000_11A5)
    busy = env.add_qp(Qp(57, RC, mtu=1, psn=0x300))
    for _ in range(24):
        env.post(busy, WRITE, 1000)
    offsets = [2, 1, 3, 0, 2, 1]

    def answer_near_ready(refused):
        # The report follows the answer by two cycles when the completion is taken at once
        if env.inv_due is not None and env.inv_due > env.cycle + 8 and not refused and offsets:
            env.inv_due = env.cycle + env.pay_lead - offsets.pop(0)

    env.on_pay_take = answer_near_ready
    env.ring_doorbell(busy)
    env.ring_doorbell(lis)
    await settle(env, 50, until=lambda: drained(env, [busy]) and not lis.exp_cpls, limit=40000)
    assert len(env.inv_answers) == 6, f"{len(env.inv_answers)} invalidations answered"
    assert kept["cycles"] > 0, "no answer came while a hold kept its packet back"
    check_tickets(env)


@cocotb.test()
async def read_and_atomics(dut):
    """READ requests with RETH and atomics with AtomicETH; they wait for their responses."""
    env = await start(dut, seed=5)
    qp = env.add_qp(Qp(50, RC, mtu=3, psn=0xFFFFFE))
    env.post(qp, SEND, 10)
    env.post(qp, READ, 5000)
    env.post(qp, READ, 0)
    env.post(qp, CMP_SWAP, 8)
    env.post(qp, FETCH_ADD, 8)
    env.ring_doorbell(qp)
    await settle(env, 100, until=lambda: not qp.exp_pkts, limit=5000)
    assert qp.retire_ptr == 1, "only the SEND ahead of the READ retires"
    assert qp.req["active"] == 1, "a QP with unanswered READs stays active"


@cocotb.test()
async def local_errors(dut):
    """Checks before sending, a failed translation after an earlier WQE, and an epoch change."""
    env = await start(dut, seed=7)
    uc = env.add_qp(Qp(60, UC, mtu=1))
    env.post(uc, SEND, 300)
    env.post(uc, READ, 10)          # not on UC
    env.post(uc, SEND, 5)           # behind the failure, never sent
    ud = env.add_qp(Qp(61, UD, mtu=1))
    env.post(ud, SEND, 257)         # over the MTU
    rc = env.add_qp(Qp(62, RC, mtu=1))
    env.post(rc, SEND, 65, inline=1)  # inline too long
    prot = env.add_qp(Qp(63, RC, mtu=1))
    env.post(prot, SEND, 600)
    prot.bad_key = True
    w_bad = env.post(prot, WRITE, 10)
    prot.bad_key = False
    env.post(prot, SEND, 20)
    # The reference sends nothing of the failed WRITE or after it
    prot.exp_pkts = type(prot.exp_pkts)(p for p in prot.exp_pkts if p["uid"] < w_bad["uid"])
    prot.exp_cpls.append((1, WRITE, 1, 10, ST_LOC_PROT))
    w_bad["error"] = ST_LOC_PROT
    prot.posted[2]["error"] = ST_LOC_PROT
    for qp in (uc, ud, rc, prot):
        env.ring_doorbell(qp)
    qps = [uc, ud, rc, prot]
    await settle(env, 20, until=lambda: all(not q.exp_cpls and not q.exp_pkts for q in qps),
                 limit=6000)
    statuses = [(c["qpn"], c["status"]) for c in env.cpls]
    assert (60, ST_LOC_QP_OP) in statuses and (61, ST_LOC_LEN) in statuses
    assert (62, ST_LOC_LEN) in statuses and (63, ST_LOC_PROT) in statuses
    # Every failed QP stops and leaves the table at once
    await settle(env, 10, until=lambda: idle_exit_done(env, qps), limit=3000)

    # An epoch change in the middle of a long message
    ep = env.add_qp(Qp(64, RC, mtu=1))
    env.post(ep, WRITE, 60 * 256)
    env.ring_doorbell(ep)
    await settle(env, 0, until=lambda: len(ep.seen) >= 5, limit=3000)
    ep.ignore_jobs = True
    env.auto_ack = False
    env.epoch_notes.append(EPOCH.pack(qpn=ep.qpn, epoch=(ep.epoch + 1) & 0xFF))
    seen = len(ep.seen)
    await settle(env, 10, until=lambda: ep.req["active"] == 0 and not ep.pinned, limit=2000)
    late = [j for _, j in env.jobs if j["qpn"] == ep.qpn][seen:]
    assert len(late) <= 8, f"{len(late)} jobs after the epoch change"
    await settle(env, 50)
    check_tickets(env)


@cocotb.test()
async def local_error_behind_acks(dut):
    """An RC WQE whose translation fails while the WQEs before it wait for their ACK sends nothing
    from itself on, and completes with its error only once an ACK has retired them."""
    env = await start(dut, seed=11)
    qp = env.add_qp(Qp(70, RC, mtu=1))
    qp.no_ack = True
    env.post(qp, SEND, 600)
    env.post(qp, WRITE, 300, signaled=0)
    qp.bad_key = True
    w_bad = env.post(qp, WRITE, 10, signaled=0)
    qp.bad_key = False
    env.post(qp, SEND, 20)
    qp.exp_pkts = type(qp.exp_pkts)(p for p in qp.exp_pkts if p["uid"] < w_bad["uid"])
    qp.exp_cpls.append((2, WRITE, 0, 10, ST_LOC_PROT))
    w_bad["error"] = ST_LOC_PROT
    qp.posted[3]["error"] = ST_LOC_PROT
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: not qp.exp_pkts, limit=6000)

    # The failed WRITE waits for the ACK of the two WQEs before it
    await settle(env, 3000)
    assert not [c for c in env.cpls if c["qpn"] == qp.qpn], "completed ahead of earlier WQEs"
    assert qp.req["active"] == 1
    env.retire_req(qp, qp.posted[1]["last_psn"], ACK_KIND)
    await settle(env, 0, until=lambda: not qp.exp_cpls, limit=3000)
    assert qp.retire_ptr == 2 and env.rec_log[-1] == (qp.qpn, qp.posted[1]["last_psn"], 2)
    await settle(env, 10, until=lambda: idle_exit_done(env, [qp]), limit=3000)
    assert len(qp.seen) == 5, f"{len(qp.seen)} packets, expected the five of WQEs 0 and 1"
    await settle(env, 50)
    check_tickets(env)


@cocotb.test()
async def residency(dut):
    """Quantum with a waiting deferred ring, a set with no pinnable way, and ring order."""
    env = await start(dut, seed=11)
    qp = env.add_qp(Qp(70, RC, mtu=1, psn=0x20))
    for i in range(20):
        env.post(qp, SEND, 8, inline=1)
    env.defer_pending = 1
    env.ring_doorbell(qp, from_ring=1)
    await settle(env, 10, until=lambda: qp.req["active"] == 0 and qp.req["send_idx"] == 16,
                 limit=8000)
    assert env.deferred == [qp.qpn], f"deferred {env.deferred}"
    assert len(qp.exp_pkts) == 4 and qp.req["next_psn"] == 0x30
    # Back from the ring with the ring empty
    env.defer_pending = 0
    env.ring_doorbell(qp, from_ring=1)
    await settle(env, 10, until=lambda: not qp.exp_pkts and qp.retire_ptr == 20, limit=8000)
    # No pinnable way: back to the ring; a fresh doorbell queues behind a waiting ring
    blocked = env.add_qp(Qp(71, RC))
    env.post(blocked, SEND, 1)
    env.nopin.add(blocked.qpn)
    env.ring_doorbell(blocked, from_ring=1)
    fresh = env.add_qp(Qp(72, RC))
    env.post(fresh, SEND, 1)
    await settle(env, 20, until=lambda: len(env.deferred) == 2, limit=500)
    env.defer_pending = 1
    env.ring_doorbell(fresh)
    await settle(env, 20, until=lambda: len(env.deferred) == 3, limit=500)
    assert env.deferred[1:] == [71, 72]
    assert not blocked.pinned and blocked.req["active"] == 0 and fresh.req["active"] == 0
    env.defer_pending = 0
    env.ring_doorbell(fresh, from_ring=1)
    await settle(env, 10, until=lambda: not fresh.exp_pkts and fresh.retire_ptr == 1, limit=3000)
    check_tickets(env)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in the middle of traffic: outputs drop at once and fresh work runs after it."""
    env = await start(dut, seed=17)
    qps = [env.add_qp(Qp(80 + i, RC, mtu=1)) for i in range(4)]
    for qp in qps:
        for _ in range(6):
            env.post(qp, WRITE, 700)
        env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: len(env.jobs) >= 10, limit=3000)
    env.stopped = True
    await FallingEdge(dut.clk)
    for name in INPUTS + [n for n in TXB_REPORTS if hasattr(dut, n)]:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
        for name in OUTPUT_VALIDS:
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    dut.rst_n.value = 1
    env = Env(dut, seed=18)
    cocotb.start_soon(env.run())
    fresh = [env.add_qp(Qp(90 + i, RC, mtu=2, psn=0x300)) for i in range(3)]
    for qp in fresh:
        env.post(qp, SEND, 1000)
        env.post(qp, WRITE_IMM, 40, inline=1)
        env.ring_doorbell(qp)
    await settle(env, 10, until=lambda: drained(env, fresh), limit=4000)
    await settle(env, 10, until=lambda: idle_exit_done(env, fresh), limit=5000)
    check_tickets(env)


@cocotb.test()
async def write_stream(dut):
    """4 KB WRITE packets on eight QPs leave far faster than the link takes them."""
    env = await start(dut, seed=19, mtt_lat=8)
    qps = [env.add_qp(Qp(100 + i, RC, mtu=5, psn=i << 12)) for i in range(8)]
    for qp in qps:
        env.post(qp, WRITE, 16 * 4096, laddr=0x7100_0000 + qp.qpn * 0x20000 + 0x40)
        env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: drained(env, qps), limit=6000)
    cycles = [c for c, _ in env.jobs]
    rate = (cycles[-1] - cycles[0]) / (len(cycles) - 1)
    dut._log.info("%d WRITE packets of 4 KB, %.2f cycles apart", len(cycles), rate)
    # The link carries a 4 KB packet in about 110 cycles
    assert len(cycles) == 128 and rate <= 20.0, f"{rate:.2f} cycles per packet"
    check_tickets(env)


@cocotb.test()
async def small_send_rate(dut):
    """64 QPs of inline 64 B SENDs: the issue rate must reach one packet per 13 cycles."""
    env = await start(dut, seed=13, ah_lat=4, ctx_lat=4, wqe_lat=333, mtt_lat=6)
    env.ack_delay = 40
    qps = [env.add_qp(Qp(200 + i, RC, mtu=5, psn=i * 1000, log_size=5)) for i in range(64)]
    per_qp = 12
    for qp in qps:
        for _ in range(per_qp):
            env.post(qp, SEND, 64, inline=1, signaled=0)
        env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: drained(env, qps), limit=30000)
    cycles = [c for c, _ in env.jobs]
    total = len(cycles)
    # Steady state: skip the first fetch round trip
    window = cycles[total // 4:]
    rate = (window[-1] - window[0]) / (len(window) - 1)
    dut._log.info("%d packets, %.2f cycles per packet in steady state", total, rate)
    assert total == 64 * per_qp
    assert rate <= 13.0, f"{rate:.2f} cycles per packet"
    check_tickets(env)


# ---------------------------------------------------------------------------
# Go-back-N rewinds and RNR waits
# ---------------------------------------------------------------------------
async def go_back(env, qp, psn, kind=NAK_KIND, park=0, wake_tick=0, parked=None):
    """Requester completion's side of a rewind: new epoch first, then the retire request.
    Returns the PSN the QP had reached, below which packets are retransmissions."""
    env.new_epoch(qp)
    env.psn_idx = qp.req["act_idx"]
    # The entry stops cutting packets at the epoch note; read the PSN it reached
    await settle(env, 12)
    reached = int(env.dut.sch_rqc_next_psn_o.value)
    if qp.retx_end is not None and psn_before(reached, qp.retx_end):
        reached = qp.retx_end
    assert all(psn_before(p, reached) for p, _, _ in qp.seen), "live PSN behind the jobs"
    # Requester completion writes the wait into the context under the lock before it asks
    if kind == RNR_KIND:
        qp.req["rnr_wait"], qp.req["expiry_tick"] = 1, wake_tick
    env.retire_req(qp, psn, kind, rewind=1, park=park, wake_tick=wake_tick)
    env.rewind_model(qp, psn, reached, retx=not (park if parked is None else parked))
    qp.retx_end = reached
    return reached


def ack_all(env, qp):
    """Acknowledge everything the reference has sent."""
    env.retire_req(qp, (qp.exp_psn - 1) & PSN_MASK, ACK_KIND)


async def finish(env, qps, limit=20000):
    """Acknowledge from here on, let everything go out and retire, and check the tickets."""
    for qp in qps:
        qp.no_ack = False
        if qp.cur_high is not None:
            env.retire_req(qp, qp.cur_high, ACK_KIND)
    await settle(env, 20, until=lambda: all(not q.exp_pkts for q in qps), limit=limit)
    for qp in qps:
        ack_all(env, qp)
    await settle(env, 20, until=lambda: drained(env, qps), limit=limit)
    await settle(env, 10, until=lambda: idle_exit_done(env, qps), limit=limit)
    await settle(env, 50)
    check_tickets(env)


@cocotb.test()
async def rewind_mid_message(dut):
    """A sequence-error NAK inside a multi-packet WRITE, then a second NAK during the
    retransmission; later WQEs follow, and every resent payload is read with retx set."""
    env = await start(dut, seed=23, txb_ready=0.8, retx_ready=0.7)
    qp = env.add_qp(Qp(110, RC, mtu=1, psn=0x100))
    qp.no_ack = True
    env.post(qp, SEND, 200)
    env.post(qp, WRITE, 10 * 256 + 17)
    env.post(qp, SEND_IMM, 600)
    env.post(qp, WRITE, 300)
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: len(qp.seen) >= 11, limit=4000)
    # Acknowledge the first SEND, then lose PSN 0x106 (offset 5 x 256 in the WRITE)
    env.retire_req(qp, 0x100, ACK_KIND)
    await go_back(env, qp, 0x106)
    await settle(env, 0, until=lambda: qp.retx_seen >= 3, limit=4000)
    # A second NAK further back, inside the retransmission
    await go_back(env, qp, 0x104)
    await finish(env, [qp])
    assert qp.retx_seen >= 8 and env.notes_seen == len(env.jobs) + sum(
        q.stale for q in env.qps.values())
    # Retire request to the retransmission's payload read, nothing to retire, 3-cycle lookup
    dut._log.info("rewind to payload read: %s cycles", env.recovery)
    assert len(env.recovery) == 2 and max(env.recovery) <= 16, env.recovery


@cocotb.test()
async def nak_inside_message_being_cut(dut):
    """A sequence-error NAK at the second packet of a WRITE that is still being cut, once with the
    SEND before it unretired and once with it retired. The WRITE's store entry still holds the
    last PSN of the WQE that used it before, so the walk must leave the WRITE alone and rewind
    into it."""
    env = await start(dut, seed=29, txb_ready=0.3, retx_ready=0.6)
    for qpn, psn, ack_first in ((60, 0x100, False), (61, 0x300, True)):
        qp = env.add_qp(Qp(qpn, RC, mtu=1, psn=psn))
        # Earlier WQEs leave their last PSNs behind in the store entries
        for _ in range(4):
            env.post(qp, SEND, 100)
        env.ring_doorbell(qp)
        await settle(env, 0, until=lambda: drained(env, [qp]), limit=4000)
        qp.no_ack = True
        env.post(qp, SEND, 200)
        env.post(qp, WRITE, 24 * 256)
        env.ring_doorbell(qp)
        await settle(env, 0, until=lambda: len(qp.seen) >= 7, limit=4000)
        if ack_first:
            env.retire_req(qp, psn + 4, ACK_KIND)
        await go_back(env, qp, psn + 6)
        await finish(env, [qp], limit=40000)


@cocotb.test()
async def rewind_across_wrap(dut):
    """A transport timeout at the first PSN of a message that crosses the 24-bit wrap, then a
    NAK at a PSN past the wrap inside it."""
    env = await start(dut, seed=29)
    qp = env.add_qp(Qp(111, RC, mtu=2, psn=0xFFFFFA))
    qp.no_ack = True
    env.post(qp, WRITE, 12 * 512 - 3)
    env.post(qp, SEND, 60, inline=1)
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: not qp.exp_pkts, limit=4000)
    # Nothing acknowledged yet: a timeout goes back to the first PSN
    await go_back(env, qp, 0xFFFFFA, kind=TIMEOUT_KIND)
    await settle(env, 0, until=lambda: not qp.exp_pkts, limit=4000)
    await go_back(env, qp, 0x000002)
    await finish(env, [qp])


@cocotb.test()
async def rewind_inline(dut):
    """Inline SENDs sent once read their payload again from the ring slot; the ones still
    waiting to be sent keep their landed payload."""
    env = await start(dut, seed=31)
    qp = env.add_qp(Qp(112, RC, mtu=1, psn=0x40))
    qp.no_ack = True
    for i in range(11):
        env.post(qp, SEND_IMM if i % 3 else SEND, 6 * i, inline=1)
    env.ring_doorbell(qp)
    # Eight WQEs go out unacknowledged; the rest wait in the store with their payload
    await settle(env, 0, until=lambda: len(qp.seen) >= 8, limit=3000)
    await settle(env, 100)
    assert len(qp.seen) == 8, "eight WQEs sent and unretired at most"
    await go_back(env, qp, 0x42)
    await finish(env, [qp])
    assert qp.retx_seen == 6


@cocotb.test()
async def rewind_read(dut):
    """A NAK inside a READ's response PSNs asks again for the rest of the READ, with the RETH
    moved on by the offset, and the SEND behind it follows."""
    env = await start(dut, seed=47)
    qp = env.add_qp(Qp(113, RC, mtu=3, psn=0x2000))
    qp.no_ack = True
    env.post(qp, SEND, 100)
    read = env.post(qp, READ, 5000)
    env.post(qp, SEND, 200)
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: not qp.exp_pkts, limit=3000)
    # The SEND ahead retires; the READ's third response PSN was lost
    await go_back(env, qp, (read["first_psn"] + 2) & PSN_MASK)
    await settle(env, 20, until=lambda: not qp.exp_pkts, limit=3000)
    assert qp.retire_ptr == 1 and qp.retx_seen == 2
    assert qp.req["active"] == 1, "a QP with an unanswered READ stays active"


def stop_note(env):
    return STOP.unpack(int(env.dut.sch_rqc_stop_o.value))


@cocotb.test()
async def read_walks(dut):
    """Walks that peek at a READ behind a retired SEND and at a READ at the head, a walk that
    answers the READ, an ACK that stops at an unanswered atomic, and a sequence-error NAK beyond
    the atomic whose rewind goes back to it."""
    env = await start(dut, seed=53)
    qp = env.add_qp(Qp(115, RC, mtu=1, psn=0x400))
    qp.no_ack = True
    env.post(qp, SEND, 100)
    read = env.post(qp, READ, 600, laddr=0x5000_0100)
    atomic = env.post(qp, FETCH_ADD, 8, laddr=0x5000_0208)
    env.post(qp, WRITE, 10)
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: not qp.exp_pkts, limit=3000)
    assert (read["first_psn"], read["last_psn"], atomic["first_psn"]) == (0x401, 0x403, 0x404)

    async def walk(psn, kind=ACK_KIND, **kw):
        env.retire_req(qp, psn, kind, **kw)
        await settle(env, 4, until=lambda: env.retire_busy is None and not env.retire_q,
                     limit=500)
        return stop_note(env)

    # A READ response at 0x401 retires the SEND and peeks at the READ
    stop = await walk(0x400, peek=1)
    assert qp.retire_ptr == 1
    assert (stop["rdat"], stop["first_psn"], stop["last_psn"], stop["resume_psn"]) == \
        (1, 0x401, 0x403, 0x401), stop
    assert (stop["opcode"], stop["laddr"], stop["lkey"], stop["length"]) == \
        (READ, read["laddr"], read["lkey"], 600), stop
    # Peeking with nothing to retire reads the same WQE
    stop = await walk(0x401, peek=1)
    assert (stop["rdat"], stop["laddr"], stop["length"]) == (1, read["laddr"], 600), stop
    # An ACK beyond the READ retires nothing and reports it
    stop = await walk(0x405)
    assert qp.retire_ptr == 1 and (stop["rdat"], stop["first_psn"]) == (1, 0x401), stop
    # The last response answers the READ, and the walk stops at the atomic
    stop = await walk(0x403, answer=1)
    assert qp.retire_ptr == 2
    assert (stop["rdat"], stop["first_psn"], stop["last_psn"]) == (1, 0x404, 0x404), stop
    # A NAK beyond the atomic rewinds to it, not to its own PSN
    env.new_epoch(qp)
    env.psn_idx = qp.req["act_idx"]
    await settle(env, 12)
    reached = int(env.dut.sch_rqc_next_psn_o.value)
    env.retire_req(qp, 0x405, NAK_KIND, rewind=1, resume_psn=0x402)
    env.rewind_model(qp, 0x404, reached)
    qp.retx_end = reached
    await settle(env, 4, until=lambda: env.retire_busy is None and not env.retire_q, limit=500)
    stop = stop_note(env)
    assert (stop["implicit"], stop["rewind_psn"]) == (1, 0x404), stop
    await settle(env, 20, until=lambda: not qp.exp_pkts, limit=3000)
    assert qp.retx_seen == 2
    await walk(0x404, answer=1)
    assert qp.retire_ptr == 3
    await finish(env, [qp])


@cocotb.test()
async def read_parked_and_resumed(dut):
    """An RNR NAK beyond a part-answered READ parks the QP and rewinds to the READ's resume
    point. After the wake the READ is asked for again from there, and once it is answered the
    next READ, held by a READ and atomic limit of one, goes out."""
    env = await start(dut, seed=61)
    env.tick = 0x100
    qp = env.add_qp(Qp(118, RC, mtu=1, psn=0x700, max_rd=1))
    qp.no_ack = True
    first = env.post(qp, READ, 600)
    env.post(qp, SEND, 20)
    second = env.post(qp, READ, 100)
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: len(qp.seen) == 2, limit=3000)
    await settle(env, 200)
    assert len(qp.seen) == 2, "the second READ went out past the limit"
    env.new_epoch(qp)
    env.psn_idx = qp.req["act_idx"]
    await settle(env, 12)
    reached = int(env.dut.sch_rqc_next_psn_o.value)
    qp.req["rnr_wait"], qp.req["expiry_tick"] = 1, 0x104
    env.retire_req(qp, 0x703, RNR_KIND, rewind=1, park=1, wake_tick=0x104, resume_psn=0x701)
    env.rewind_model(qp, 0x701, reached, retx=False)
    qp.retx_end = reached
    await settle(env, 0, until=lambda: qp.req["active"] == 0 and not qp.pinned, limit=3000)
    env.tick = 0x105
    await settle(env, 0, until=lambda: len(qp.exp_pkts) == 1, limit=5000)
    await settle(env, 200)
    assert len(qp.exp_pkts) == 1, "the second READ went out before the first was answered"
    env.retire_req(qp, first["last_psn"], ACK_KIND, answer=1)
    env.retire_req(qp, 0x703, ACK_KIND)
    await settle(env, 0, until=lambda: not qp.exp_pkts, limit=3000)
    env.retire_req(qp, second["last_psn"], ACK_KIND, answer=1)
    await finish(env, [qp])


@cocotb.test()
async def ack_beyond_rewound_read(dut):
    """Rewinds to an unanswered READ or atomic leave it unsent until the builder takes it again.
    An ACK beyond it in that time must still stop at it and report it: after an implicit NAK
    (QP 107, the ACK of the SEND behind the READ), and after timeouts, where the ACK lies past
    the send point and its rewind must go back to the READ or atomic, whether that WQE is at the
    head (QPs 108 and 109) or behind a SEND the walk retires (QP 110)."""
    env = await start(dut, seed=67)

    async def walked():
        await settle(env, 4, until=lambda: env.retire_busy is None and not env.retire_q,
                     limit=1000)
        return stop_note(env)

    # Retransmissions of other QPs that the builder does not take fill both issue lanes
    others = [env.add_qp(Qp(qpn, RC, mtu=1, psn=0x100 * qpn)) for qpn in (100, 101)]

    async def hold_rewind(qp, psn, kind=NAK_KIND):
        sends = []
        for other in others:
            other.no_ack = True
            sends.append(env.post(other, WRITE, 8 * 256))
            env.ring_doorbell(other)
        await settle(env, 0, until=lambda: all(not o.exp_pkts for o in others), limit=3000)
        env.txb_ready = env.retx_ready = 0.0
        for other, send in zip(others, sends):
            await go_back(env, other, send["first_psn"])
        await settle(env, 30)
        reached = await go_back(env, qp, psn, kind=kind)
        await walked()
        return reached

    def release():
        env.txb_ready = env.retx_ready = 1.0

    # Implicit NAK at the READ's Middle response, then the ACK of the SEND
    qp = env.add_qp(Qp(107, RC, mtu=5, psn=0xA0F082))
    qp.no_ack = True
    read = env.post(qp, READ, 9618)
    send = env.post(qp, SEND, 3085)
    adds = [env.post(qp, FETCH_ADD, 8, laddr=0x5000_0300 + 8 * i) for i in range(2)]
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: not qp.exp_pkts, limit=3000)
    assert (read["last_psn"], send["first_psn"], adds[1]["first_psn"]) == \
        (0xA0F084, 0xA0F085, 0xA0F087)
    await hold_rewind(qp, 0xA0F082)
    env.retire_req(qp, 0xA0F085, ACK_KIND, resume_psn=0xA0F082)
    stop = await walked()
    assert qp.retire_ptr == 0
    assert (stop["rdat"], stop["gap"], stop["first_psn"], stop["resume_psn"]) == \
        (1, 1, 0xA0F082, 0xA0F082), stop
    # Requester completion drops the ACK, and the timeout resends the whole READ
    qp.req["una_psn"] = 0xA0F082
    release()
    await go_back(env, qp, 0xA0F082, kind=TIMEOUT_KIND)
    await settle(env, 20, until=lambda: not qp.exp_pkts, limit=3000)
    env.retire_req(qp, read["last_psn"], ACK_KIND, answer=1)
    env.retire_req(qp, send["last_psn"], ACK_KIND)
    for w in adds:
        env.retire_req(qp, w["last_psn"], ACK_KIND, answer=1)
    await finish(env, [qp] + others)

    # Timeout at the READ or atomic at the head, then an ACK past it
    for qpn, op, length, mtu, psn in ((108, READ, 5000, 3, 0x3F0), (109, FETCH_ADD, 8, 1, 0x8FFFFF)):
        qp = env.add_qp(Qp(qpn, RC, mtu=mtu, psn=psn))
        qp.no_ack = True
        head = env.post(qp, op, length, laddr=0x5000_0400)
        send = env.post(qp, SEND, 100)
        env.ring_doorbell(qp)
        await settle(env, 0, until=lambda: not qp.exp_pkts, limit=3000)
        await hold_rewind(qp, psn, kind=TIMEOUT_KIND)
        env.new_epoch(qp)
        await settle(env, 12)
        ahead = (send["last_psn"] + 1) & PSN_MASK
        env.retire_req(qp, ahead, NAK_KIND, rewind=1, resume_psn=psn)
        env.rewind_model(qp, psn, ahead)
        stop = await walked()
        assert qp.retire_ptr == 0
        assert (stop["rdat"], stop["implicit"], stop["rewind_psn"]) == (1, 1, psn), stop
        release()
        await settle(env, 20, until=lambda: not qp.exp_pkts, limit=3000)
        env.retire_req(qp, head["last_psn"], ACK_KIND, answer=1)
        await finish(env, [qp] + others)

    # The same with a SEND ahead of the READ, which the rewind retires
    qp = env.add_qp(Qp(110, RC, mtu=1, psn=0x7A0))
    qp.no_ack = True
    env.post(qp, SEND, 100)
    read = env.post(qp, READ, 600, laddr=0x5000_0600)
    send = env.post(qp, SEND, 200)
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: not qp.exp_pkts, limit=3000)
    await hold_rewind(qp, 0x7A0, kind=TIMEOUT_KIND)
    release()
    env.new_epoch(qp)
    await settle(env, 12)
    env.retire_req(qp, 0x7A5, NAK_KIND, rewind=1, resume_psn=0x7A0)
    env.rewind_model(qp, 0x7A1, 0x7A5)
    stop = await walked()
    assert qp.retire_ptr == 1
    assert (stop["rdat"], stop["implicit"], stop["rewind_psn"]) == (1, 1, 0x7A1), stop
    await settle(env, 20, until=lambda: not qp.exp_pkts, limit=3000)
    env.retire_req(qp, read["last_psn"], ACK_KIND, answer=1)
    await finish(env, [qp])


@cocotb.test()
async def read_resent_after_dropped_ack(dut):
    """An implicit NAK rewinds to a READ that the full issue lanes keep unsent, and the ACK of
    the SEND behind it is then dropped as the same gap. The rewind stopped the timer, so no
    timeout comes: once the lanes free up, the READ and the WQEs behind it must be sent again
    on their own."""
    env = await start(dut, seed=71)
    others = [env.add_qp(Qp(qpn, RC, mtu=1, psn=0x100 * qpn)) for qpn in (100, 101)]
    qp = env.add_qp(Qp(108, RC, mtu=5, psn=0x3F0))
    qp.no_ack = True
    read = env.post(qp, READ, 9618)
    send = env.post(qp, SEND, 3085)
    adds = [env.post(qp, FETCH_ADD, 8, laddr=0x5000_0300 + 8 * i) for i in range(2)]
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: not qp.exp_pkts, limit=3000)

    # Retransmissions of other QPs fill both issue lanes before the implicit NAK
    for other in others:
        other.no_ack = True
        env.post(other, WRITE, 8 * 256)
        env.ring_doorbell(other)
    await settle(env, 0, until=lambda: all(not o.exp_pkts for o in others), limit=3000)
    env.txb_ready = env.retx_ready = 0.0
    for other in others:
        await go_back(env, other, other.posted[0]["first_psn"])
    await settle(env, 30)
    await go_back(env, qp, read["first_psn"])
    await settle(env, 4, until=lambda: env.retire_busy is None and not env.retire_q, limit=1000)

    env.retire_req(qp, send["last_psn"], ACK_KIND, resume_psn=read["first_psn"])
    await settle(env, 4, until=lambda: env.retire_busy is None and not env.retire_q, limit=1000)
    stop = stop_note(env)
    assert qp.retire_ptr == 0
    assert (stop["rdat"], stop["gap"], stop["resume_psn"]) == (1, 1, read["first_psn"]), stop

    # Requester completion keeps una_psn at the READ and leaves the timer stopped
    env.txb_ready = env.retx_ready = 1.0
    await settle(env, 20, until=lambda: not qp.exp_pkts, limit=6000)
    assert qp.retx_seen > 0
    env.retire_req(qp, read["last_psn"], ACK_KIND, answer=1)
    env.retire_req(qp, send["last_psn"], ACK_KIND)
    for w in adds:
        env.retire_req(qp, w["last_psn"], ACK_KIND, answer=1)
    await finish(env, [qp] + others)


@cocotb.test()
async def fence(dut):
    """A fenced WQE waits for an earlier READ to be answered, but not for an earlier WRITE or
    SEND to be acknowledged."""
    env = await start(dut, seed=59)
    after_write = env.add_qp(Qp(116, RC, mtu=1, psn=0x10))
    after_read = env.add_qp(Qp(117, RC, mtu=1, psn=0x20))
    for qp in (after_write, after_read):
        qp.no_ack = True
    env.post(after_write, WRITE, 300)
    env.post(after_write, SEND, 20, fence=1)
    env.post(after_read, READ, 100)
    env.post(after_read, SEND, 20, fence=1)
    for qp in (after_write, after_read):
        env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: not after_write.exp_pkts, limit=3000)
    await settle(env, 300)
    assert len(after_read.seen) == 1, "the fenced SEND went out before the READ was answered"
    env.retire_req(after_read, 0x20, ACK_KIND, answer=1)
    await settle(env, 0, until=lambda: not after_read.exp_pkts, limit=3000)
    await finish(env, [after_write, after_read])


@cocotb.test()
async def rewind_with_queued_jobs(dut):
    """A rewind while the builder is slow and old-epoch jobs sit in the scheduler's queues,
    with other QPs sending around it."""
    env = await start(dut, seed=37, txb_ready=0.15, retx_ready=0.5, mtt_lat=12)
    qps = [env.add_qp(Qp(120 + i, RC, mtu=3, psn=0x3000 * i)) for i in range(4)]
    for qp in qps:
        for k in range(4):
            env.post(qp, WRITE if k % 2 else SEND, 3000 + 100 * k)
        env.ring_doorbell(qp)
    target = qps[1]
    target.no_ack = True
    await settle(env, 0, until=lambda: len(target.seen) >= 4, limit=6000)
    psn = target.seen[1][0]
    await go_back(env, target, psn)
    stale_before = target.stale
    await settle(env, 400)
    assert target.stale - stale_before <= 2, f"{target.stale} old-epoch jobs left the scheduler"
    await finish(env, qps, limit=40000)


@cocotb.test()
async def retransmission_passes_stalled_reads(dut):
    """Other QPs' payload reads wait for landing room when the NAK arrives. The retransmission
    takes its own lane past them, and the DMA port from the read it finds waiting there."""
    env = await start(dut, seed=41, txb_ready=0.5)
    qps = [env.add_qp(Qp(140 + i, RC, mtu=3, psn=0x200 * i)) for i in range(4)]
    for qp in qps:
        for _ in range(3):
            env.post(qp, WRITE, 3000)
        env.ring_doorbell(qp)
    target = qps[2]
    target.no_ack = True
    await settle(env, 0, until=lambda: len(target.seen) >= 2, limit=6000)
    env.pay_only_retx = True
    await settle(env, 200)
    await go_back(env, target, target.seen[0][0])
    await settle(env, 0, until=lambda: env.recovery, limit=400)
    env.pay_only_retx = False
    dut._log.info("rewind to payload read with the other reads held: %s cycles", env.recovery)
    assert env.recovery[0] <= 20, env.recovery
    await finish(env, qps, limit=40000)


@cocotb.test()
async def retransmission_ends_at_highest_sent(dut):
    """A retransmission that resends exactly up to the highest PSN sent before its rewind ends
    with that packet, so a later sequence-error NAK at una_psn is a new loss."""
    env = await start(dut, seed=31, txb_ready=0.6)
    qp = env.add_qp(Qp(62, RC, mtu=1, psn=0x400))
    qp.no_ack = True
    env.post(qp, WRITE, 10 * 256)
    env.post(qp, SEND, 3 * 256)
    env.post(qp, SEND, 3 * 256)
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: len(qp.seen) == 16 and not qp.exp_pkts, limit=4000)
    await go_back(env, qp, 0x404)
    await settle(env, 0, until=lambda: not qp.exp_pkts, limit=4000)
    await settle(env, 20)
    assert int(dut.sch_rqc_retx_o.value) == 0, "retransmission still in progress"
    await finish(env, [qp])


@cocotb.test()
async def retransmission_kept_across_park(dut):
    """An RNR wait that parks a QP in the middle of its retransmission keeps the rest of it in the
    context's act_idx. Readmitted, the entry resumes the retransmission for the NAK rule until it
    has cut the highest PSN sent before the rewind, without widening the range check."""
    env = await start(dut, seed=47, txb_ready=0.3)
    env.tick = 0x100
    qp = env.add_qp(Qp(63, RC, mtu=1, psn=0x900))
    qp.no_ack = True
    for _ in range(8):
        env.post(qp, SEND, 1024)
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: len(qp.seen) == 32 and not qp.exp_pkts, limit=8000)
    await go_back(env, qp, 0x900, kind=RNR_KIND, park=1, wake_tick=0x180)
    await settle(env, 0, until=lambda: qp.req["active"] == 0 and not qp.pinned, limit=3000)
    assert qp.req["act_idx"] == 0x20, f"act_idx {qp.req['act_idx']:#x} while parked"
    env.tick = 0x181
    await settle(env, 0, until=lambda: qp.req["active"] == 1 and len(qp.seen) >= 36, limit=4000)
    env.psn_idx = qp.req["act_idx"]
    await settle(env, 3)
    assert int(dut.sch_rqc_resume_o.value) == 1, "readmitted without the retransmission"
    assert int(dut.sch_rqc_retx_end_o.value) == 0x920
    assert int(dut.sch_rqc_retx_o.value) == 0, "range widened past what the entry has cut"
    await settle(env, 0, until=lambda: not qp.exp_pkts, limit=6000)
    await settle(env, 20)
    assert int(dut.sch_rqc_resume_o.value) == 0, "resumed retransmission did not end"
    await finish(env, [qp])


@cocotb.test()
async def no_resend_after_retire(dut):
    """A QP resends two SENDs after a rewind, and an ACK of both arrives while the
    resent packets still wait in the scheduler. Once the walk has retired the SENDs, neither
    packet may leave."""
    env = await start(dut, seed=53)
    qp = env.add_qp(Qp(64, RC, mtu=1, psn=0x600))
    qp.no_ack = True
    env.post(qp, SEND, 100)
    env.post(qp, SEND, 100)
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: len(qp.seen) == 2 and not qp.exp_pkts, limit=3000)
    env.txb_ready = 0.0
    env.retx_ready = 0.0
    await go_back(env, qp, 0x600)
    await settle(env, 40)
    # The peer had both from before the rewind, so the ACK retires both SENDs
    for w in qp.posted:
        w["sent"] = True
    env.retire_req(qp, 0x601, ACK_KIND)
    await settle(env, 0, until=lambda: env.retire_busy is None and not env.retire_q, limit=500)
    # The reference sends nothing more, so any job of the QP from here on fails the test
    qp.exp_pkts.clear()
    env.txb_ready = 1.0
    env.retx_ready = 1.0
    await settle(env, 200)
    # The builder drops at most the job offered to it, and the scheduler the other
    assert qp.retired_drops <= 1, f"{qp.retired_drops} retired jobs reached the builder"
    await finish(env, [qp])


@cocotb.test()
async def resend_past_partial_ack(dut):
    """Three resent SENDs wait in the scheduler when an ACK of the first arrives. The first
    may not leave, and the other two still do, on the retransmission queue."""
    env = await start(dut, seed=59)
    qp = env.add_qp(Qp(65, RC, mtu=1, psn=0x700))
    qp.no_ack = True
    for _ in range(3):
        env.post(qp, SEND, 100)
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: len(qp.seen) == 3 and not qp.exp_pkts, limit=3000)
    env.txb_ready = 0.0
    env.retx_ready = 0.0
    await go_back(env, qp, 0x700)
    await settle(env, 40)
    qp.posted[0]["sent"] = True
    env.retire_req(qp, 0x700, ACK_KIND)
    await settle(env, 0, until=lambda: env.retire_busy is None and not env.retire_q, limit=500)
    assert [p["psn"] for p in qp.exp_pkts] == [0x700, 0x701, 0x702]
    qp.exp_pkts.popleft()
    env.txb_ready = 1.0
    env.retx_ready = 1.0
    await settle(env, 0, until=lambda: not qp.exp_pkts, limit=2000)
    assert qp.retired_drops <= 1, f"{qp.retired_drops} retired jobs reached the builder"
    await finish(env, [qp])


@cocotb.test()
async def rnr_hold_and_park(dut):
    """An RNR NAK held in place, and one parked out of the active table and woken by the
    tick; a doorbell during the park does not bring the QP back early."""
    env = await start(dut, seed=41)
    env.tick = (1 << 33) - 0x10
    held = env.add_qp(Qp(130, RC, mtu=1, psn=0x500))
    parked = env.add_qp(Qp(131, RC, mtu=1, psn=0x900))
    for qp in (held, parked):
        qp.no_ack = True
        env.post(qp, SEND, 700)
        env.post(qp, WRITE, 256)
        env.post(qp, SEND, 40, inline=1)
        env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: not held.exp_pkts and not parked.exp_pkts, limit=3000)
    # Held in place until the wheel passes 0x0002, across the tick wrap
    await go_back(env, held, 0x501, kind=RNR_KIND, wake_tick=0x0002)
    await go_back(env, parked, 0x902, kind=RNR_KIND, park=1, wake_tick=0x0004)
    await settle(env, 0, until=lambda: parked.req["active"] == 0 and not parked.pinned,
                 limit=3000)
    assert parked.req["rnr_wait"] == 1 and parked.req["expiry_tick"] == 0x0004
    assert parked.req["next_psn"] == 0x902 and parked.req["send_idx"] == 0
    assert parked.req["send_offset"] == 2 * 256
    assert held.req["active"] == 1
    env.ring_doorbell(parked)
    seen = (len(held.seen), len(parked.seen))
    await settle(env, 300)
    assert (len(held.seen), len(parked.seen)) == seen, "sent during the RNR wait"
    assert parked.req["active"] == 0
    env.tick = 0x0002
    await settle(env, 0, until=lambda: not held.exp_pkts, limit=2000)
    assert len(parked.seen) == seen[1] and parked.req["active"] == 0
    env.tick = 0x0005
    await finish(env, [held, parked])
    assert parked.req["rnr_wait"] == 0


@cocotb.test()
async def rnr_wake_list(dut):
    """Seventeen QPs in RNR waits all leave the table: sixteen park in the wake list and the
    last, finding it full, in the deferred ring, which brings it back and takes it again while
    it waits. A busy QP keeps sending the whole time, and at the wake tick every QP resumes."""
    env = await start(dut, seed=43, wqe_lat=30, ring_lat=40)
    env.tick = 0x100
    waiting = [env.add_qp(Qp(140 + i, RC, mtu=1, psn=0x100 * i)) for i in range(17)]
    for qp in waiting:
        qp.no_ack = True
        for k in range(10):
            env.post(qp, SEND, 500 + k)
        env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: all(len(q.seen) >= 16 for q in waiting), limit=20000)
    for qp in waiting:
        await go_back(env, qp, qp.seen[3][0], kind=RNR_KIND, park=1, wake_tick=0x120,
                      parked=True)
    await settle(env, 0, until=lambda: all(q.req["active"] == 0 and not q.pinned
                                           for q in waiting), limit=20000)
    last = waiting[-1]
    await settle(env, 0, until=lambda: env.deferred.count(last.qpn) >= 2, limit=3000)
    assert set(env.deferred) == {last.qpn}, f"deferred {env.deferred}"
    busy = env.add_qp(Qp(170, RC, mtu=5, psn=0x7000))
    for k in range(30):
        env.post(busy, WRITE, 5000)
    env.ring_doorbell(busy)
    await settle(env, 0, until=lambda: drained(env, [busy]), limit=30000)
    assert all(len(q.seen) == 16 for q in waiting), "a waiting QP sent"
    assert last.req["rnr_wait"] == 1 and last.req["active"] == 0
    env.tick = 0x120
    await finish(env, waiting + [busy], limit=60000)


@cocotb.test()
async def early_wake_frees_slot(dut):
    """Sixteen QPs park with a far wake tick and are each woken early and readmitted. Their slots
    must be free again, so a seventeenth QP that parks goes to the wake list, not to the deferred
    ring."""
    env = await start(dut, seed=47, wqe_lat=30)
    env.tick = 0x100
    waiting = [env.add_qp(Qp(140 + i, RC, mtu=1, psn=0x100 * i)) for i in range(17)]
    for qp in waiting:
        qp.no_ack = True
        for k in range(4):
            env.post(qp, SEND, 500 + k)
        env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: all(not q.exp_pkts for q in waiting), limit=20000)
    for qp in waiting[:16]:
        await go_back(env, qp, qp.seen[1][0], kind=RNR_KIND, park=1, wake_tick=0x400, parked=True)
    await settle(env, 0, until=lambda: all(q.req["active"] == 0 and not q.pinned
                                           for q in waiting[:16]), limit=20000)

    # Early wakes, one at a time, as requester completion sends them
    for qp in waiting[:16]:
        qp.req["expiry_tick"] = env.tick
        env.early_wakes.append(qp.qpn)
        await settle(env, 0, until=lambda: qp.req["active"] == 1, limit=3000)
    await settle(env, 0, until=lambda: all(not q.exp_pkts for q in waiting), limit=20000)

    last = waiting[-1]
    await go_back(env, last, last.seen[1][0], kind=RNR_KIND, park=1, wake_tick=0x120, parked=True)
    await settle(env, 0, until=lambda: last.req["active"] == 0 and not last.pinned, limit=3000)
    assert last.req["rnr_wait"] == 1 and last.req["expiry_tick"] == 0x120
    assert last.qpn not in env.deferred, "the wake list had no free slot"
    env.tick = 0x120
    await finish(env, waiting, limit=60000)


@cocotb.test()
async def answer_while_leaving(dut):
    """The peer answers a QP parked on its timer while its entry is still leaving. Requester
    completion moves the wake tick in the context to the current tick and sends the wake with
    the entry, which the wake list cannot match yet. The exit must take the wake tick from the
    context, so the QP comes back at once and sends again from the rewound PSN."""
    env = await start(dut, seed=83)
    env.tick = 0x200
    qp = env.add_qp(Qp(96, RC, mtu=1, psn=0x700))
    qp.no_ack = True
    per_wqe = -(-600 // mtu_bytes(1))
    for _ in range(2):
        env.post(qp, WRITE, 600)
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: len(qp.seen) == 2 * per_wqe, limit=4000)
    await go_back(env, qp, 0x700, kind=RNR_KIND, park=1, wake_tick=0x400)
    assert qp.req["active"] == 1, "left before the answer"
    qp.req["timer_park"], qp.req["expiry_tick"] = 0, env.tick
    env.early_wakes.append((qp.qpn, qp.req["act_idx"]))
    await settle(env, 0, until=lambda: qp.req["active"] == 0, limit=3000)
    await settle(env, 0, until=lambda: not qp.exp_pkts, limit=5000)
    assert env.tick == 0x200 and qp.req["active"] == 1
    await finish(env, [qp])


@cocotb.test()
async def early_wakes_together(dut):
    """Four QPs parked with a far wake tick are woken early in four cycles in a row while
    doorbells of four other QPs compete for the note queue. Every one must come back before its
    wake tick."""
    env = await start(dut, seed=89, wqe_lat=30)
    env.tick = 0x100
    parked = [env.add_qp(Qp(150 + i, RC, mtu=1, psn=0x100 * i)) for i in range(4)]
    for qp in parked:
        qp.no_ack = True
        for k in range(3):
            env.post(qp, SEND, 500 + k)
        env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: all(not q.exp_pkts for q in parked), limit=20000)
    for qp in parked:
        await go_back(env, qp, qp.seen[1][0], kind=RNR_KIND, park=1, wake_tick=0x400, parked=True)
    await settle(env, 0, until=lambda: all(q.req["active"] == 0 and not q.pinned
                                           for q in parked), limit=20000)

    others = [env.add_qp(Qp(160 + i, RC, mtu=1, psn=0x800 + 0x100 * i)) for i in range(4)]
    for qp in others:
        env.post(qp, WRITE, 300)
    for qp in parked:
        qp.req["expiry_tick"] = env.tick
        qp.req["timer_park"] = 0
    for qp, other in zip(parked, others):
        env.early_wakes.append(qp.qpn)
        env.ring_doorbell(other)
    await settle(env, 0, until=lambda: all(q.req["active"] == 1 for q in parked), limit=5000)
    await settle(env, 0, until=lambda: all(not q.exp_pkts for q in parked + others), limit=20000)
    assert env.tick == 0x100
    await finish(env, parked + others, limit=60000)


@cocotb.test()
async def answer_while_in_ring(dut):
    """Sixteen QPs fill the wake list and a seventeenth timer park goes to the deferred ring.
    When its peer answers, requester completion ends the wait in the context, and the ring
    brings the QP back before its wake tick to send again from the rewound PSN. A doorbell of
    a parked QP that is listed leaves it in the wake list, and does not queue it twice."""
    env = await start(dut, seed=97, wqe_lat=30, ring_lat=60)
    env.tick = 0x100
    waiting = [env.add_qp(Qp(180 + i, RC, mtu=1, psn=0x100 * i)) for i in range(17)]
    for qp in waiting:
        qp.no_ack = True
        for k in range(3):
            env.post(qp, SEND, 500 + k)
        env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: all(not q.exp_pkts for q in waiting), limit=20000)
    for qp in waiting:
        await go_back(env, qp, qp.seen[1][0], kind=RNR_KIND, park=1, wake_tick=0x400,
                      parked=True)
    await settle(env, 0, until=lambda: all(q.req["active"] == 0 and not q.pinned
                                           for q in waiting), limit=20000)
    ringed = waiting[-1]
    await settle(env, 0, until=lambda: ringed.qpn in env.deferred, limit=3000)
    listed = waiting[0]
    env.ring_doorbell(listed)
    await settle(env, 400)
    assert env.deferred.count(listed.qpn) <= 1 and all(q != listed.qpn for _, q in env.ring), \
        "a listed QP goes round the ring"
    counts = [len(q.seen) for q in waiting]
    ringed.req["timer_park"], ringed.req["expiry_tick"] = 0, env.tick
    env.early_wakes.append(ringed.qpn)
    await settle(env, 0, until=lambda: not ringed.exp_pkts, limit=5000)
    assert len(ringed.seen) > counts[-1] and env.tick == 0x100
    assert [len(q.seen) for q in waiting[:16]] == counts[:16], "a listed QP sent before its tick"
    env.tick = 0x400
    await finish(env, waiting, limit=60000)


@cocotb.test()
async def uc_leaves_before_completions(dut):
    """A UC QP cuts its three WQEs and leaves the table while the builder still owes their
    completions, so sq_ci in the context lags send_idx. Admitted again on a doorbell, it goes on
    with the new WQE, and every WQE is sent and completes once, in order."""
    env = await start(dut, seed=101, cpl_lat=(1500, 1501))
    uc = env.add_qp(Qp(60, UC, mtu=1, psn=0x14D340))
    for length in (300, 400, 500):
        env.post(uc, SEND, length)
    env.ring_doorbell(uc)
    await settle(env, 0, until=lambda: not uc.exp_pkts, limit=3000)
    env.defer_pending = 1
    await settle(env, 0, until=lambda: uc.req["active"] == 0 and not uc.pinned, limit=3000)
    env.defer_pending = 0
    assert uc.req["send_idx"] == 3 and uc.req["sq_ci"] == 0, f"write-back {uc.req}"
    assert not env.cpls, "completed before the builder answered"
    env.post(uc, WRITE_IMM, 700)
    env.ring_doorbell(uc)
    await settle(env, 0, until=lambda: not uc.exp_pkts and not uc.exp_cpls, limit=6000)
    await settle(env, 200)
    assert [c["sq_idx"] for c in env.cpls] == [0, 1, 2, 3]
    assert uc.req["sq_ci"] == 4
    await settle(env, 10, until=lambda: idle_exit_done(env, [uc]), limit=5000)
    assert uc.req["send_idx"] == 4 and uc.req["next_psn"] == uc.exp_psn
    check_tickets(env)


@cocotb.test()
async def doorbell_reaches_leaving_entry(dut):
    """Two idle RC QPs leave at once. While the slow context port serves the first exit, a
    doorbell reaches the second QP, whose entry is already leaving. The exit writes back the
    send state from before the doorbell, so it must queue the QP again, and the WQE is sent."""
    env = await start(dut, seed=103, ring_lat=30)
    pair = [env.add_qp(Qp(64 + i, RC, mtu=1, psn=0x300 * (i + 1))) for i in range(2)]
    for qp in pair:
        env.post(qp, SEND, 64)
        env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: drained(env, pair), limit=800)
    assert all(qp.req["active"] for qp in pair), "a QP left before the test made it leave"
    mark = len(env.ctx_log)
    env.ctx_lat = 40
    env.defer_pending = 1
    await settle(env, 0, until=lambda: any(op == OP_LOCK for _, op, _ in env.ctx_log[mark:]),
                 limit=4000)
    first = next(num for _, op, num in env.ctx_log[mark:] if op == OP_LOCK)
    late = pair[1] if first == pair[0].qpn else pair[0]
    residency = dut.u_table.u_residency
    await settle(env, 0, until=lambda: (int(residency.leaving_q.value) >> late.req["act_idx"]) & 1,
                 limit=100)
    assert not any(num == late.qpn for _, op, num in env.ctx_log[mark:] if op == OP_LOCK), \
        "the second exit started before the doorbell"
    env.post(late, SEND, 100)
    env.ring_doorbell(late)
    await settle(env, 0, until=lambda: not env.notes, limit=200)
    env.defer_pending = 0
    await settle(env, 0, until=lambda: late.req["active"] == 0 and not late.pinned, limit=4000)
    env.ctx_lat = 3
    # The unpin is answered 40 cycles after its request, and the QP is queued after that
    await settle(env, 100)
    assert late.qpn in env.deferred, "the QP was not queued again after its exit"
    await settle(env, 0, until=lambda: not late.exp_pkts, limit=4000)
    await finish(env, pair)
    assert late.req["send_idx"] == 2


@cocotb.test()
async def sqd_drain(dut):
    """SQD: a drain note stops the send queue at the next message boundary, the QP leaves once
    every WQE it started is retired, and the exit raises one SQ drained event. A note back in RTS
    resumes the queue. A drain note for a QP without an entry is checked under the lock: the event
    is raised for a QP still in SQD with no RNR wait, and not otherwise."""
    env = await start(dut, seed=31)
    # One slot, taken slowly, so that the later checks wait for room
    env.drained_room = 1
    env.drained_take = 0.02
    qp = env.add_qp(Qp(80, RC, mtu=1, psn=0x100))
    per_wqe = -(-1500 // mtu_bytes(1))
    for _ in range(6):
        env.post(qp, WRITE, 1500)
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: len(qp.seen) >= per_wqe + 2, limit=4000)
    qp.common["state"] = QPS_SQD
    env.ring_doorbell(qp, drain=1)
    await settle(env, 0, until=lambda: not env.notes, limit=100)
    started = -(-len(qp.seen) // per_wqe)
    await settle(env, 0, until=lambda: env.drained_events, limit=8000)
    await settle(env, 400)
    sent = len(qp.seen)
    assert sent % per_wqe == 0, f"stopped inside a message after {sent} packets"
    # a pick already under way at the note may start one more message
    assert sent // per_wqe in (started, started + 1), f"{sent} packets, {started} WQEs started"
    assert qp.retire_ptr == sent // per_wqe, "drained before the sent WQEs were retired"
    assert qp.req["active"] == 0 and not qp.pinned
    assert env.drained_events == [qp.qpn]
    assert qp.req["send_idx"] == sent // per_wqe

    # Back to RTS: the rest goes out and no further drained event is raised
    qp.common["state"] = QPS_RTS
    env.ring_doorbell(qp)
    await finish(env, [qp])
    assert len(qp.seen) == 6 * per_wqe and env.drained_events == [qp.qpn]

    # Drain notes for QPs without an entry
    idle = env.add_qp(Qp(81, RC))
    idle.common["state"] = QPS_SQD
    waiting = env.add_qp(Qp(82, RC))
    waiting.common["state"] = QPS_SQD
    waiting.req["rnr_wait"] = 1
    back = env.add_qp(Qp(83, RC))
    for q in (idle, waiting, back):
        env.ring_doorbell(q, drain=1)
    await settle(env, 200, until=lambda: not env.notes, limit=2000)
    assert env.drained_events == [qp.qpn, idle.qpn], f"drained events {env.drained_events}"
    assert not any(q.pinned for q in (idle, waiting, back))
    assert all(q.req["active"] == 0 for q in (idle, waiting, back))
    check_tickets(env)


@cocotb.test()
async def timer_park(dut):
    """A QP that waits only on ACKs asks once to park while another QP waits for an entry, eight
    to nine idle periods after its wait began, and not at all while none waits. Parked with a
    far wake tick, it is brought back by an early wake and sends again from the rewound PSN.
    Parked again and moved to SQD, it comes back at its wake tick, sends only the two WQEs it had
    started, and raises one drained event once they are retired."""
    env = await start(dut, seed=71)
    env.tick = 0x200
    qp = env.add_qp(Qp(90, RC, mtu=1, psn=0x300))
    qp.no_ack = True
    per_wqe = -(-600 // mtu_bytes(1))
    for _ in range(2):
        env.post(qp, WRITE, 600)
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: len(qp.seen) == 2 * per_wqe, limit=4000)
    env.defer_pending = 1
    waited_from = env.cycle
    await settle(env, 0, until=lambda: env.park_reqs, limit=12000)
    delay = env.park_reqs[0][0] - waited_from
    assert 8 * 1024 - 50 <= delay <= 9 * 1024 + 50, f"park request {delay} cycles into the wait"
    assert env.park_reqs[0][1] == qp.req["act_idx"], f"park request {env.park_reqs}"
    await settle(env, 4000)
    assert len(env.park_reqs) == 1, "asked to park twice in one wait"

    # Requester completion parks it until tick 0x400, then wakes it early
    await go_back(env, qp, 0x300, kind=RNR_KIND, park=1, wake_tick=0x400)
    await settle(env, 0, until=lambda: qp.req["active"] == 0 and not qp.pinned, limit=3000)
    assert qp.req["rnr_wait"] == 1 and qp.req["park_started"] == 2
    env.defer_pending = 0
    qp.req["expiry_tick"] = env.tick
    env.early_wakes.append(qp.qpn)
    await settle(env, 0, until=lambda: not qp.exp_pkts, limit=5000)
    assert qp.req["active"] == 1 and qp.req["rnr_wait"] == 0 and qp.req["park_started"] == 0
    await settle(env, 4000)
    assert len(env.park_reqs) == 1, "asked to park with no other QP waiting for an entry"

    # Parked again, then SQD with a third WQE posted behind the two started ones
    await go_back(env, qp, 0x300, kind=RNR_KIND, park=1, wake_tick=0x210)
    await settle(env, 0, until=lambda: qp.req["active"] == 0 and not qp.pinned, limit=3000)
    third = env.post(qp, WRITE, 600)
    later = [p for p in qp.exp_pkts if p["uid"] == third["uid"]]
    qp.exp_pkts = type(qp.exp_pkts)(p for p in qp.exp_pkts if p["uid"] != third["uid"])
    qp.common["state"] = QPS_SQD
    env.ring_doorbell(qp, drain=1)
    await settle(env, 300, until=lambda: not env.notes, limit=2000)
    assert not env.drained_events, "drained while parked with started WQEs"
    sent = len(qp.seen)
    env.tick = 0x210
    await settle(env, 0, until=lambda: not qp.exp_pkts, limit=5000)
    await settle(env, 500)
    assert len(qp.seen) == sent + 2 * per_wqe, "sent past the drain boundary"
    assert not env.drained_events, "drained before the started WQEs were retired"
    env.retire_req(qp, (0x300 + 2 * per_wqe - 1) & PSN_MASK, ACK_KIND)
    await settle(env, 0, until=lambda: env.drained_events, limit=4000)
    assert env.drained_events == [qp.qpn] and qp.req["active"] == 0

    # Back to RTS: the third WQE goes out
    qp.common["state"] = QPS_RTS
    qp.exp_pkts.extend(later)
    env.ring_doorbell(qp)
    await finish(env, [qp])
    assert env.drained_events == [qp.qpn]


@cocotb.test()
async def woken_qp_parks_after_retire(dut):
    """A QP woken early from a park resends and waits on ACKs again, while another QP waits for an
    entry. It must not ask to park before one of its WQEs retires, and may ask once one has."""
    env = await start(dut, seed=79)
    env.tick = 0x200
    qp = env.add_qp(Qp(94, RC, mtu=1, psn=0x500))
    qp.no_ack = True
    per_wqe = -(-600 // mtu_bytes(1))
    for _ in range(2):
        env.post(qp, WRITE, 600)
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: len(qp.seen) == 2 * per_wqe, limit=4000)
    await go_back(env, qp, 0x500, kind=RNR_KIND, park=1, wake_tick=0x400, parked=True)
    await settle(env, 0, until=lambda: qp.req["active"] == 0 and not qp.pinned, limit=3000)
    qp.req["expiry_tick"] = env.tick
    env.early_wakes.append(qp.qpn)
    await settle(env, 0, until=lambda: not qp.exp_pkts, limit=5000)

    env.defer_pending = 1
    await settle(env, 10 * 1024)
    assert not env.park_reqs, f"asked to park before a WQE retired: {env.park_reqs}"

    # The first WRITE retires, and the wait for the second may end in a park
    env.retire_req(qp, (0x500 + per_wqe - 1) & PSN_MASK, ACK_KIND)
    await settle(env, 0, until=lambda: env.park_reqs, limit=12000)
    assert env.park_reqs[0][1] == qp.req["act_idx"], f"park request {env.park_reqs}"
    env.defer_pending = 0
    await finish(env, [qp])


@cocotb.test()
async def park_waits_for_builder(dut):
    """A QP whose last packets wait in the builder's header stage and beat engine and in its
    request queue, as behind a held link, does not ask to park, however long they wait, while
    another QP waits for an entry. Its wait starts when the builder has built the last of them,
    and it asks to park eight to nine idle periods after that."""
    env = await start(dut, seed=83)
    env.tick = 0x200
    qp = env.add_qp(Qp(96, RC, mtu=1, psn=0x700))
    qp.no_ack = True
    per_wqe = -(-600 // mtu_bytes(1))
    for _ in range(2):
        env.post(qp, WRITE, 600)
    assert 2 * per_wqe == 2 + TXB_REQ_DEPTH
    env.txb_hold = True
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: len(qp.seen) == 2 + TXB_REQ_DEPTH, limit=4000)
    env.defer_pending = 1
    await settle(env, 12 * 1024)
    assert len(qp.seen) == 2 + TXB_REQ_DEPTH, f"{len(qp.seen)} jobs taken by a full builder"
    assert len(env.txb_pipe) == 2, f"{len(env.txb_pipe)} jobs picked"
    assert not env.park_reqs, f"asked to park with packets still in the builder: {env.park_reqs}"

    env.txb_hold = False
    await settle(env, 0, until=lambda: not env.txb_queue[False] and not env.txb_pipe, limit=300)
    left = env.txb_left[-1]
    await settle(env, 0, until=lambda: env.park_reqs, limit=12000)
    delay = env.park_reqs[0][0] - left
    assert 8 * 1024 - 50 <= delay <= 9 * 1024 + 50, f"park request {delay} cycles after the last left"
    assert env.park_reqs[0][1] == qp.req["act_idx"], f"park request {env.park_reqs}"
    env.defer_pending = 0
    await finish(env, [qp])


@cocotb.test()
async def sqd_during_retransmission(dut):
    """A drain note that comes while a go-back-N retransmission is part way: every WQE sent
    before the rewind is sent again and retired before the drained event, and the WQEs never
    started wait for the return to RTS."""
    env = await start(dut, seed=73)
    qp = env.add_qp(Qp(92, RC, mtu=1, psn=0x600))
    qp.no_ack = True
    per_wqe = -(-700 // mtu_bytes(1))
    for _ in range(4):
        env.post(qp, WRITE, 700)
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: len(qp.seen) == 4 * per_wqe, limit=4000)
    rest = {env.post(qp, WRITE, 700)["uid"] for _ in range(2)}
    await go_back(env, qp, 0x600)
    later = [p for p in qp.exp_pkts if p["uid"] in rest]
    qp.exp_pkts = type(qp.exp_pkts)(p for p in qp.exp_pkts if p["uid"] not in rest)
    await settle(env, 0, until=lambda: qp.retx_seen >= 2, limit=3000)
    qp.common["state"] = QPS_SQD
    env.ring_doorbell(qp, drain=1)
    await settle(env, 0, until=lambda: not qp.exp_pkts, limit=6000)
    await settle(env, 500)
    assert not env.drained_events, "drained before the resent WQEs were retired"
    assert len(qp.seen) == 8 * per_wqe, f"{len(qp.seen)} packets, expected the four WRITEs twice"
    env.retire_req(qp, (0x600 + 4 * per_wqe - 1) & PSN_MASK, ACK_KIND)
    await settle(env, 0, until=lambda: env.drained_events, limit=4000)
    assert env.drained_events == [qp.qpn]

    qp.common["state"] = QPS_RTS
    qp.exp_pkts.extend(later)
    env.ring_doorbell(qp)
    await finish(env, [qp])


@cocotb.test()
async def rewind_past_send_point(dut):
    """A retransmission is two packets in when requester completion rewinds again to a PSN past
    its send point, as it does for an ACK there. The WQEs before that PSN, sent before the first
    rewind but not yet again, retire, and the retransmission goes on from the new PSN up to the
    end of the first one."""
    env = await start(dut, seed=101)
    qp = env.add_qp(Qp(95, RC, mtu=1, psn=0x600))
    qp.no_ack = True
    per_wqe = -(-700 // mtu_bytes(1))
    for _ in range(4):
        env.post(qp, WRITE, 700)
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: len(qp.seen) == 4 * per_wqe, limit=4000)
    first_end = await go_back(env, qp, 0x600)
    await settle(env, 0, until=lambda: qp.retx_seen >= 2, limit=3000)
    retired = qp.retire_ptr
    second_end = await go_back(env, qp, (0x600 + 2 * per_wqe + 2) & PSN_MASK)
    assert second_end == first_end
    assert qp.retire_ptr == retired + 2, "the WQEs before the PSN did not retire"
    await settle(env, 0, until=lambda: not qp.exp_pkts, limit=5000)
    assert len(qp.seen) == 4 * per_wqe + qp.retx_seen
    await finish(env, [qp])


@cocotb.test()
async def recreate_while_leaving(dut):
    """DESTROY_QP and CREATE_QP while the QP's entry is still leaving: the exit finds an epoch
    that no note brought and clears only the active flag, so the old send state is not written
    over the new QP's context. An exit that finds the epoch of the last note writes it back."""
    env = await start(dut, seed=37)
    qp = env.add_qp(Qp(90, RC, mtu=1, psn=0x300))
    for _ in range(4):
        env.post(qp, WRITE, 1000)
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: len(qp.seen) >= 3, limit=4000)
    env.auto_ack = False
    qp.ignore_jobs = True
    epoch = qp.common["epoch"]
    qp.old_epochs.add(epoch)
    env.epoch_notes.append(EPOCH.pack(qpn=qp.qpn, epoch=(epoch + 1) & 0xFF))
    # The destroy's epoch, then the create's one more, which no note brings
    qp.common["epoch"] = (epoch + 2) & 0xFF
    qp.req.update(active=0, next_psn=0x777, una_psn=0x777, send_idx=0, send_offset=0, sq_ci=0,
                  sq_pi=0, rnr_wait=0)
    await settle(env, 50, until=lambda: not qp.pinned, limit=6000)
    assert (qp.req["next_psn"], qp.req["send_idx"], qp.req["send_offset"], qp.req["active"]) == \
        (0x777, 0, 0, 0), f"the old entry wrote over the new context: {qp.req}"

    # The same sequence without the create: the exit writes its send state back
    other = env.add_qp(Qp(91, RC, mtu=1, psn=0x500))
    for _ in range(3):
        env.post(other, WRITE, 1000)
    env.auto_ack = True
    env.ring_doorbell(other)
    await settle(env, 0, until=lambda: len(other.seen) >= 3, limit=4000)
    env.auto_ack = False
    other.ignore_jobs = True
    epoch = other.common["epoch"]
    other.old_epochs.add(epoch)
    other.common["epoch"] = (epoch + 1) & 0xFF
    env.epoch_notes.append(EPOCH.pack(qpn=other.qpn, epoch=other.common["epoch"]))
    await settle(env, 50, until=lambda: not other.pinned, limit=6000)
    assert other.req["active"] == 0 and other.req["next_psn"] != 0x500, \
        f"the exit did not write the send state back: {other.req}"
    await settle(env, 50)
    check_tickets(env)


@cocotb.test()
async def payload_taken_then_stale(dut):
    """The DMA takes a payload request three cycles before its ready, and the QP's epoch moves in
    between. The request stays offered until its ready, and the ticket it gets comes back on the
    free port instead of in a job. Some captures end without a ready, after which the scheduler may
    withdraw the request. Another QP then runs to the end on a whole ticket pool."""
    env = await start(dut, seed=43, pay_lead=3, pay_reject=0.2)
    qp = env.add_qp(Qp(92, RC, mtu=1, psn=0x600))
    for _ in range(8):
        env.post(qp, WRITE, 1000)
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: len(qp.seen) >= 3, limit=4000)
    moved = {}

    def move_epoch(refused):
        if moved or refused:
            return
        moved["cycle"] = env.cycle
        env.auto_ack = False
        qp.ignore_jobs = True
        epoch = qp.common["epoch"]
        qp.old_epochs.add(epoch)
        qp.common["epoch"] = (epoch + 1) & 0xFF
        env.epoch_notes.append(EPOCH.pack(qpn=qp.qpn, epoch=qp.common["epoch"]))

    env.on_pay_take = move_epoch
    await settle(env, 0, until=lambda: bool(moved), limit=2000)
    env.on_pay_take = None
    await settle(env, 0, until=lambda: env.pay_check is None, limit=20)
    answered = [(c, t) for c, t in env.pay_given if c > moved["cycle"]]
    assert answered, "the request taken across the epoch note was not answered"
    cycle, ticket = answered[0]
    assert cycle == moved["cycle"] + 3, f"answer at cycle {cycle}, taken at {moved['cycle']}"
    await settle(env, 0, until=lambda: any(c >= cycle and t == ticket for c, t in env.freed_at),
                 limit=500)
    assert not any(c >= cycle and j["pay_ticket"] == ticket and j["pay_src"] == 1
                   for c, j in env.jobs), f"ticket {ticket} of a stale item reached a job"
    await settle(env, 50, until=lambda: not qp.pinned, limit=6000)

    other = env.add_qp(Qp(93, RC, mtu=2, psn=0x900))
    for length in (3000, 100, 1500):
        env.post(other, WRITE, length)
        env.post(other, SEND, length // 2)
    env.auto_ack = True
    env.ring_doorbell(other)
    await settle(env, 10, until=lambda: drained(env, [other]), limit=8000)
    await settle(env, 10, until=lambda: idle_exit_done(env, [other]), limit=6000)
    assert env.pay_takes > 5, f"only {env.pay_takes} captures"
    check_tickets(env)



# ---------------------------------------------------------------------------
# Error NAKs past the send point
# ---------------------------------------------------------------------------
def hold_nak(qp, psn, status_class):
    """Requester completion's held error NAK: its PSN in next_psn, its status class in the low
    offset bits. Nothing of the QP may be sent from here on."""
    qp.req["next_psn"], qp.req["send_offset"] = psn, status_class
    qp.exp_pkts.clear()


def take_nak(qp):
    """Requester completion clears the held NAK under the lock before it asks for the walk."""
    qp.req["next_psn"], qp.req["send_offset"] = qp.req["una_psn"], 0


async def raw_walk(env, qp, psn, code, **kw):
    count = len(env.raw_walks)
    env.retire_raw(qp, psn, code, **kw)
    await settle(env, 4, until=lambda: len(env.raw_walks) > count, limit=2000)
    return [(r["empty"], r["sq_idx"], r["opcode"], r["failed"]) for r in env.raw_walks[-1]]


def jobs_of(env, qp):
    return [j for _, j in env.jobs if j["qpn"] == qp.qpn]


@cocotb.test()
async def ahead_walk_after_rewind(dut):
    """An error NAK past the send point of a QP that an RNR NAK inside its first WRITE has
    rewound, during the RNR wait. The WQEs before the NAK were cut once and count as sent, so
    they retire, and the multi-packet WRITE that holds the NAK's PSN fails."""
    env = await start(dut, seed=79)
    env.tick = 0x100
    qp = env.add_qp(Qp(123, RC, mtu=1, psn=0x600))
    qp.no_ack = True
    env.post(qp, WRITE, 700)
    env.post(qp, SEND, 100)
    env.post(qp, WRITE, 512)
    env.post(qp, SEND, 10)
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: not qp.exp_pkts, limit=4000)
    await go_back(env, qp, 0x601, kind=RNR_KIND, wake_tick=0x300)
    await settle(env, 100)
    recs = await raw_walk(env, qp, 0x605, 1)
    assert recs == [(0, 0, WRITE, 0), (0, 1, SEND, 0), (0, 2, WRITE, 1)], recs
    assert [p for q, p in env.retire_notes if q == qp.qpn] == [0x603, 0x604]
    # Requester completion moves the QP to ERR, and the halted entry leaves
    env.new_epoch(qp)
    qp.ignore_jobs = True
    await settle(env, 20, until=lambda: qp.req["active"] == 0 and not qp.pinned, limit=4000)
    assert not qp.seen[7:], "sent again during the wait"


@cocotb.test()
async def ahead_walk_before_landing(dut):
    """An error NAK past the send point of a QP whose WQE fetch is still on its way. The two
    WQEs fetched take the store slots of two retired WQEs of other lengths. The walk waits for
    them to land, retires the first with its own length, fails the second, and nothing is
    freed, recorded or sent before the landing."""
    env = await start(dut, seed=89)
    qp = env.add_qp(Qp(125, RC, mtu=1, psn=0x300))
    env.post(qp, WRITE, 214)
    env.post(qp, WRITE, 499)
    env.ring_doorbell(qp)
    await settle(env, 10, until=lambda: drained(env, [qp]), limit=4000)

    env.auto_ack = False
    env.wqe_lat = 400
    env.post(qp, WRITE, 69)
    env.post(qp, WRITE, 1)
    env.post(qp, WRITE, 112)
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: env.wqe_reads, limit=500)
    qp.exp_pkts.clear()
    jobs = len(jobs_of(env, qp))

    count = len(env.raw_walks)
    env.retire_raw(qp, 0x304, 2)
    early = []
    while len(env.raw_walks) == count:
        await settle(env, 1, limit=2000)
        busy = env.retire_busy
        if busy is not None and busy.get("got") and (env.wqe_reads or env.wqe_beats):
            early.append(env.cycle)
    recs = [(r["empty"], r["sq_idx"], r["opcode"], r["byte_len"], r["failed"])
            for r in env.raw_walks[-1]]
    assert recs == [(0, 2, WRITE, 69, 0), (0, 3, WRITE, 1, 1)], recs
    assert not early, f"records before the WQEs landed, at cycles {early}"

    env.new_epoch(qp)
    await settle(env, 20, until=lambda: qp.req["active"] == 0 and not qp.pinned, limit=4000)
    assert len(jobs_of(env, qp)) == jobs, "sent after the NAK"
    assert env.wqe_fetched[qp.qpn] == 4, env.wqe_fetched


@cocotb.test()
async def held_nak_ahead_walk(dut):
    """Two QPs come back holding an error NAK, one in RTS and one in SQD. Neither sends, and the
    ahead walks count WQEs that were never cut as sent, with last PSNs from their lengths. On
    QP 120 two multi-packet WRITEs retire and the walk stops at the READ that holds the NAK's
    PSN, with the READ's real last PSN in the stop note, until an exhausted request fails it. On
    QP 121, whose PSNs wrap, a NAK inside a WRITE fails it, and no SQ drained event comes."""
    env = await start(dut, seed=71)
    a = env.add_qp(Qp(120, RC, mtu=1, psn=0x200))
    env.post(a, WRITE, 700)
    env.post(a, WRITE, 300)
    read = env.post(a, READ, 600)
    env.post(a, SEND, 10)
    assert (read["first_psn"], read["last_psn"]) == (0x205, 0x207)
    b = env.add_qp(Qp(121, RC, mtu=2, psn=0xFFFFFE))
    env.post(b, WRITE, 512)
    env.post(b, WRITE, 2000)
    env.post(b, SEND, 0)
    hold_nak(a, 0x206, 2)
    hold_nak(b, 0x000001, 3)
    b.common["state"] = QPS_SQD
    for qp in (a, b):
        env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: len(env.nak_pulses) == 2, limit=4000)
    assert sorted(p[1:] for p in env.nak_pulses) == sorted(
        (q.req["act_idx"], q.qpn) for q in (a, b)), env.nak_pulses
    assert env.wqe_fetched == {120: 4, 121: 3}, env.wqe_fetched

    take_nak(a)
    recs = await raw_walk(env, a, 0x206, 2)
    assert recs == [(0, 0, WRITE, 0), (0, 1, WRITE, 0), (1, 0, 0, 0)], recs
    stop = stop_note(env)
    assert (stop["rdat"], stop["gap"], stop["first_psn"], stop["last_psn"]) == \
        (1, 1, 0x205, 0x207), stop
    assert [p for q, p in env.retire_notes if q == a.qpn] == [0x203, 0x205]
    recs = await raw_walk(env, a, 0x206, 2, exhausted=1)
    assert recs == [(0, 2, READ, 1)], recs

    take_nak(b)
    recs = await raw_walk(env, b, 0x000001, 3)
    assert recs == [(0, 0, WRITE, 0), (0, 1, WRITE, 1)], recs
    assert [p for q, p in env.retire_notes if q == b.qpn] == [0xFFFFFF]
    await settle(env, 50, until=lambda: all(q.req["active"] == 0 and not q.pinned
                                            for q in (a, b)), limit=4000)
    assert not jobs_of(env, a) and not jobs_of(env, b)
    assert not env.drained_events, env.drained_events
    assert len(env.nak_pulses) == 2


@cocotb.test()
async def held_nak_pulse_after_fetch(dut):
    """A QP in an RNR wait that holds an error NAK is admitted at once, although its wake tick
    is far off. It fetches 24 of its 30 WQEs, as many as it can have sent, sends nothing, and
    names its entry to requester completion exactly once, after the last WQE has landed."""
    env = await start(dut, seed=73)
    env.tick = 0x100
    qp = env.add_qp(Qp(122, RC, mtu=1, psn=0x500))
    for _ in range(30):
        env.post(qp, SEND, 40)
    hold_nak(qp, 0x507, 1)
    qp.req["rnr_wait"], qp.req["expiry_tick"] = 1, 0x8000
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: env.nak_pulses, limit=6000)
    assert env.wqe_fetched.get(qp.qpn) == 24, env.wqe_fetched
    assert not env.wqe_reads and not env.wqe_beats, "pulse before the WQEs landed"
    assert env.nak_pulses[0][1:] == (qp.req["act_idx"], qp.qpn) and qp.req["active"] == 1
    await settle(env, 2000)
    assert len(env.nak_pulses) == 1, env.nak_pulses
    assert not jobs_of(env, qp)

    take_nak(qp)
    recs = await raw_walk(env, qp, 0x507, 1)
    assert recs == [(0, i, SEND, 0) for i in range(7)] + [(0, 7, SEND, 1)], recs
    await settle(env, 50, until=lambda: qp.req["active"] == 0 and not qp.pinned, limit=4000)
    assert not jobs_of(env, qp) and len(env.nak_pulses) == 1


@cocotb.test()
async def held_nak_kept_by_drain_exit(dut):
    """Requester completion holds an error NAK while the QP drains for SQD. The drain's exit
    keeps the NAK in the context, raises no SQ drained event and puts the QP in the deferred
    ring, from which it is admitted in SQD and pulses its entry once."""
    env = await start(dut, seed=83, ring_lat=200)
    qp = env.add_qp(Qp(124, RC, mtu=1, psn=0x700))
    qp.no_ack = True
    for _ in range(3):
        env.post(qp, SEND, 100)
    env.ring_doorbell(qp)
    await settle(env, 0, until=lambda: not qp.exp_pkts, limit=4000)
    qp.common["state"] = QPS_SQD
    env.ring_doorbell(qp, drain=1)
    await settle(env, 50)
    hold_nak(qp, 0x702, 2)
    ack_all(env, qp)
    await settle(env, 0, until=lambda: qp.req["active"] == 0 and not qp.pinned, limit=4000)
    assert (qp.req["next_psn"], qp.req["send_offset"] & 3) == (0x702, 2), qp.req
    await settle(env, 0, until=lambda: qp.qpn in env.deferred, limit=100)
    assert not env.drained_events, env.drained_events
    await settle(env, 0, until=lambda: env.nak_pulses, limit=4000)
    assert env.nak_pulses[0][1:] == (qp.req["act_idx"], qp.qpn) and qp.req["active"] == 1
    await settle(env, 1000)
    assert len(env.nak_pulses) == 1 and not env.drained_events


def test_sch():
    sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
    from runner import RTL, read_filelist, run

    # The design is wide and the run short, so an unoptimized C++ build is faster overall
    sources = read_filelist("sch/sch.f") + [RTL / "chk" / "cps_sch_chk.sv"]
    run(toplevel="cps_sch", sources=sources, test_module="test_sch",
        test_dir=Path(__file__).resolve().parent, extra_args=["-CFLAGS", "-O0"])


def test_rqc():
    sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
    from runner import RTL, read_filelist, run

    sources = read_filelist("rqc/rqc.f") + [RTL / "chk" / "cps_rqc_chk.sv"]
    run(toplevel="cps_rqc", sources=sources, test_module="rqc_tests",
        test_dir=Path(__file__).resolve().parent, extra_args=["-CFLAGS", "-O0"])
