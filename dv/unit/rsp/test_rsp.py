"""Responder unit test: SEND and WRITE traffic with duplicates, gaps, RNR, key faults and PSN wrap."""

import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "common"))
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE))

from memory import SparseMem  # noqa: E402
from pkgdefs import PKG_DEFS as P  # noqa: E402
from rsp_env import AH, QPC, SRQC, Bench, Keys, Knobs, bits  # noqa: E402
from rsp_ref import PLACE_IDLE, PLACE_SEND, QpState, Reference, SrqState  # noqa: E402

SEED = 11
WATCHDOG_CYCLES = 60000
CLOCK_NS = 3

RX_KEY = 0x0000_1100
WR_KEY = 0x0000_22AB
RO_KEY = 0x0000_33CD
INV_KEY = 0x0000_44EF
RD_KEY = 0x1234_5678
RD_BASE = 0x7000_0000
ABSENT_KEY = 0x0BAD_0000
PD = 7
RX_BASE = 0x2000_0000
WR_BASE = 0x3000_0000
RING_BASE = 0x0100_0000
TRANSPORT = {P.SvcRc: 0x00, P.SvcUc: 0x20, P.SvcUd: 0x60}
PSN_MOD = 1 << 24


class Sender:
    """Requester side of one QP: segments messages into request packets."""

    def __init__(self, rng, qpn, svc, mtu_code, psn, slid=0x11, src_qp=0x777):
        self.rng = rng
        self.qpn = qpn
        self.svc = svc
        self.mtu = 256 << (mtu_code - 1)
        self.psn = psn
        self.slid = slid
        self.src_qp = src_qp

    def _packet(self, op, payload, **extra):
        pkt = dict(qpn=self.qpn, opcode=TRANSPORT[self.svc] | op, psn=self.psn, ack_req=0, se=0,
                   payload=payload, slid=self.slid, src_qp=self.src_qp, imm=0)
        pkt.update(extra)
        self.psn = (self.psn + 1) % PSN_MOD
        return pkt

    def _split(self, length):
        data = self.rng.randbytes(length)
        chunks = [data[i:i + self.mtu] for i in range(0, length, self.mtu)] or [b""]
        return data, chunks

    def send(self, length, imm=None, inv=None, se=0):
        _, chunks = self._split(length)
        pkts = []
        for i, chunk in enumerate(chunks):
            first, last = i == 0, i == len(chunks) - 1
            if first and last:
                op = P.OpSendOnlyImm if imm is not None else P.OpSendOnlyInv if inv is not None else P.OpSendOnly
            elif first:
                op = P.OpSendFirst
            elif last:
                op = P.OpSendLastImm if imm is not None else P.OpSendLastInv if inv is not None else P.OpSendLast
            else:
                op = P.OpSendMiddle
            pkt = self._packet(op, chunk, ack_req=int(last or i % 4 == 3), se=se if last else 0)
            if last and (imm is not None or inv is not None):
                pkt["imm"] = imm if imm is not None else inv
            pkts.append(pkt)
        return pkts

    def write(self, va, rkey, length, imm=None):
        _, chunks = self._split(length)
        pkts = []
        for i, chunk in enumerate(chunks):
            first, last = i == 0, i == len(chunks) - 1
            if first and last:
                op = P.OpWriteOnlyImm if imm is not None else P.OpWriteOnly
            elif first:
                op = P.OpWriteFirst
            elif last:
                op = P.OpWriteLastImm if imm is not None else P.OpWriteLast
            else:
                op = P.OpWriteMiddle
            extra = dict(ack_req=int(last))
            if first:
                extra.update(va=va, rkey=rkey, dma_len=length)
            if last and imm is not None:
                extra["imm"] = imm
            pkts.append(self._packet(op, chunk, **extra))
        return pkts


class World:
    """QPs, rings and buffers, kept in step in the context model and the reference."""

    def __init__(self, dut, stress=True):
        self.rng = random.Random(SEED)
        self.mem = SparseMem()
        self.keys = Keys(self.rng)
        self.keys.add(RX_KEY, PD, RX_BASE, 8 << 20, 0x8000_0000, local_write=True)
        self.keys.add(WR_KEY, PD, WR_BASE, 8 << 20, 0x9000_0000, remote_write=True)
        self.keys.add(RO_KEY, PD, 0x4000_0000, 1 << 20, 0xA000_0000)
        self.keys.add(INV_KEY, PD, 0x5000_0000, 1 << 20, 0xB000_0000, remote_write=True)
        self.keys.add(RD_KEY, PD, RD_BASE, 32 << 20, 0xC000_0000, remote_read=True, remote_atomic=True,
                      shuffle=False)
        self.knobs = Knobs(stress)
        self.bench = Bench(dut, self.rng, self.keys, self.mem, self.knobs)
        self.ref = Reference(self.mem, self.keys.translate, self.keys.may_invalidate)
        self.senders = {}
        self.rx_next = RX_BASE
        self.wr_next = WR_BASE
        self.ring_next = RING_BASE
        self.expect = dict(acks=[], cqes=[], errs=[], writes=[])
        self.counters = {}
        self.msg_writes = {}
        self.cqe_writes = deque()
        self.bench.cqe_check = self.check_cqe_data
        self.bench.ah[1] = AH.pack(dlid=0x0042, sl=3, src_path_bits=1)

    # Setup
    def add_qp(self, qpn, svc, mtu_code, epsn, rq_log_size=4, srqn=None, epoch=None, msn=0):
        ring = self.ring_next
        self.ring_next += 0x1_0000
        st = QpState(qpn=qpn, svc=svc, mtu=mtu_code, rq_base=ring, rq_log_size=rq_log_size,
                     use_srq=int(srqn is not None), srqn=srqn or 0, recv_cqn=0x30 + qpn % 8,
                     remote_qpn=0x1000 + qpn, ahn=1, pd=PD,
                     epoch=epoch if epoch is not None else qpn % 251, pkey_index=qpn % 16,
                     min_rnr_timer=qpn % 32, epsn=epsn, msn=msn)
        self.ref.qps[qpn] = st
        self.bench.qpc[qpn] = QPC.pack(
            common=dict(state=P.QpsRts, svc=svc, mtu=mtu_code, pkey_index=st.pkey_index,
                        remote_qpn=st.remote_qpn, ahn=1, pd=PD, epoch=st.epoch,
                        rq_base=ring >> 5, rq_log_size=rq_log_size, use_srq=st.use_srq,
                        srqn=st.srqn, recv_cqn=st.recv_cqn, min_rnr_timer=st.min_rnr_timer),
            resp=dict(epsn=epsn, msn=msn))
        self.senders[qpn] = Sender(self.rng, qpn, svc, mtu_code, epsn)
        self.bench.rings.append((ring, 32 << rq_log_size))
        return self.senders[qpn]

    def add_srq(self, srqn, log_size=5):
        ring = self.ring_next
        self.ring_next += 0x1_0000
        self.ref.srqs[srqn] = SrqState(srqn=srqn, base=ring, log_size=log_size, pd=PD)
        self.bench.srqc[srqn] = SRQC.pack(base=ring >> 5, log_size=log_size, pd=PD, valid=1)
        self.bench.rings.append((ring, 32 << log_size))

    def _buffer(self, length):
        addr = self.rx_next + self.rng.randrange(0, 64)
        self.rx_next = (addr + length + 4095) & ~4095
        return addr

    def write_target(self, length):
        addr = self.wr_next + self.rng.randrange(0, 64)
        self.wr_next = (addr + length + 4095) & ~4095
        return addr

    def post_recv(self, qpn, count, length=16384, srqn=None):
        """Post receive WQEs to an RQ (or an SRQ), as the doorbell path would."""
        if srqn is not None:
            s = self.ref.srqs[srqn]
            base, log_size, pi = s.base, s.log_size, s.pi
        else:
            st = self.ref.qps[qpn]
            base, log_size, pi = st.rq_base, st.rq_log_size, st.rq_pi
        for _ in range(count):
            buf = self._buffer(length)
            wqe = buf.to_bytes(8, "little") + RX_KEY.to_bytes(4, "little") + length.to_bytes(4, "little")
            self.mem.write(base + (pi % (1 << log_size)) * 32, wqe + bytes(16))
            pi = (pi + 1) % (1 << 16)
        if srqn is not None:
            self.ref.srqs[srqn].pi = pi
            self.bench.srq_set_fields(srqn, pi=pi)
        else:
            self.ref.qps[qpn].rq_pi = pi
            self.bench.qpc_set_fields(qpn, common__rq_pi=pi)

    # Traffic
    def push(self, pkt):
        self.bench.queue_packet(pkt)
        res = self.ref.process(pkt)
        qp = self.ref.qps.get(pkt["qpn"])
        self.expect["acks"] += [dict(a, epoch=qp.epoch, dest_qp=qp.remote_qpn,
                                     pkey_index=qp.pkey_index) for a in res.acks]
        self.expect["errs"] += res.errs
        self.expect["writes"] += res.writes
        pending = self.msg_writes.setdefault(pkt["qpn"], [])
        if res.abandoned:
            pending.clear()
        pending += res.writes
        for cqe in res.cqes:
            self.expect["cqes"].append(cqe)
            self.cqe_writes.append(list(pending))
            pending.clear()
        for name, n in res.counters.items():
            self.counters[name] = self.counters.get(name, 0) + n

    def push_all(self, pkts):
        for pkt in pkts:
            self.push(pkt)

    def check_cqe_data(self, cqe):
        # The data of a message is in host memory before its CQE is requested
        if not self.cqe_writes:
            self.bench.fail("CQE with no message behind it")
            return
        for addr, data in self.cqe_writes.popleft():
            if self.mem.read(addr, len(data)) != data:
                self.bench.fail(f"CQE for QP {cqe['qpn']} before its data at {addr:#x}")

    async def idle(self, dut, limit=20000):
        start = self.bench.cycle
        while not self.bench.idle():
            await FallingEdge(dut.clk)
            b = self.bench
            assert b.cycle - start < limit, \
                f"responder did not drain: pending {len(b.pending)} outstanding {len(b.outstanding)} " \
                f"desc {b.desc_cur is not None} lock {b.ctx_lock_qp} wr {b.wr_cur is not None} {len(b.wr_reqs)} " \
                f"inv_due {b.inv_due} inv_req {bits(dut.rsp_mtt_inv_req_valid_o.value)} " \
                f"cqe {bits(dut.rsp_cqe_req_valid_o.value)}"
            assert not self.bench.errors, self.bench.errors[:5]

    def compare(self, tag):
        b = self.bench
        assert not b.errors, f"{tag}: {b.errors[:5]}"
        exp = self.expect
        assert len(b.writes) == len(exp["writes"]), \
            f"{tag}: {len(b.writes)} placement writes, expected {len(exp['writes'])}"
        for i, (got, want) in enumerate(zip(b.writes, exp["writes"])):
            assert got == want, f"{tag}: write {i} at {got[0]:#x}, expected {want[0]:#x}"
        assert len(b.acks) == len(exp["acks"]), \
            f"{tag}: {len(b.acks)} ACK jobs, expected {len(exp['acks'])}: {exp['acks'][len(b.acks):][:3]}"
        for i, (got, want) in enumerate(zip(b.acks, exp["acks"])):
            seen = dict(qpn=got["qpn"], syndrome=got["aeth"]["syndrome"], psn=got["psn"],
                        msn=got["aeth"]["msn"], epoch=got["epoch"], dest_qp=got["dest_qp"],
                        pkey_index=got["pkey_index"])
            assert seen == want, f"{tag}: ACK {i} {seen} expected {want}"
            assert got["opcode"] == P.OpAcknowledge and got["dlid"] == 0x42 and got["sl"] == 3
            assert got["pay_src"] == P.PaySrcNone and got["ack_req"] == 0
        assert len(b.cqes) == len(exp["cqes"]), \
            f"{tag}: {len(b.cqes)} CQE requests, expected {len(exp['cqes'])}"
        # CQEs keep their order within a QP, and QPs may pass one another
        for qpn in {c["qpn"] for c in exp["cqes"]}:
            gots = [c for c in b.cqes if c["qpn"] == qpn]
            wants = [c for c in exp["cqes"] if c["qpn"] == qpn]
            assert len(gots) == len(wants), f"{tag}: QP {qpn} {len(gots)} CQEs, expected {len(wants)}"
            for i, (got, want) in enumerate(zip(gots, wants)):
                for name, value in want.items():
                    if value is not None:
                        assert got[name] == value, \
                            f"{tag}: QP {qpn} CQE {i} {name}={got[name]:#x} expected {value:#x}"
        # An RC error waits for its NAK, so error requests keep their order only within a QP
        for qpn in {e["qpn"] for e in exp["errs"] + b.errs}:
            errs = [e["cause"] for e in b.errs if e["qpn"] == qpn]
            want = [e["cause"] for e in exp["errs"] if e["qpn"] == qpn]
            assert errs == want, f"{tag}: QP {qpn} error causes {errs} expected {want}"
        names = {"dup": P.CntDupRequests, "seq": P.CntSeqNaks, "rnr": P.CntRnrNaks}
        for name, index in names.items():
            assert b.counters.get(index, 0) == self.counters.get(name, 0), f"{tag}: counter {name}"
        for qpn, st in self.ref.qps.items():
            got = QPC.unpack(b.qpc[qpn])
            r, c = got["resp"], got["common"]
            want = dict(epsn=st.epsn, msn=st.msn, nak_suppress=st.nak_suppress,
                        rnr_suppress=st.rnr_suppress, place_kind=st.place_kind)
            seen = {k: r[k] for k in want}
            assert seen == want, f"{tag}: QP {qpn} context {seen} expected {want}"
            assert c["rq_ci"] == st.rq_ci, f"{tag}: QP {qpn} rq_ci {c['rq_ci']} expected {st.rq_ci}"
            if st.place_kind != PLACE_IDLE:
                assert (r["place_va"], r["place_remain"], r["recv_bytes"], r["place_key"]) == \
                    (st.place_va, st.place_remain, st.recv_bytes, st.place_key), f"{tag}: QP {qpn} placement"
        for srqn, s in self.ref.srqs.items():
            assert SRQC.unpack(b.srqc[srqn])["ci"] == s.ci, f"{tag}: SRQ {srqn} ci"


def interleave(rng, *streams):
    """Merge per-QP packet lists, keeping each list in order."""
    queues = [deque(s) for s in streams if s]
    out = []
    while queues:
        q = rng.choice(queues)
        out.append(q.popleft())
        if not q:
            queues.remove(q)
    return out


def run_bench(dut, world):
    async def loop():
        while True:
            await FallingEdge(dut.clk)
            world.bench.step()
            await ReadOnly()
            world.bench.count_translations()

    return cocotb.start_soon(loop())


async def start(dut, world):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    world.bench.reset_inputs()
    dut.rst_n.value = 0
    for _ in range(5):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1

    async def watchdog():
        for _ in range(WATCHDOG_CYCLES):
            await RisingEdge(dut.clk)
        raise AssertionError(f"watchdog: {WATCHDOG_CYCLES} cycles")

    cocotb.start_soon(watchdog())
    return run_bench(dut, world)


@cocotb.test()
async def protocol(dut):
    """In-order messages, duplicates, a gap, RNR, key faults, SRQ, UC, UD and PSN wrap."""
    w = World(dut, stress=True)
    rng = w.rng
    await start(dut, w)

    # In-order SEND and WRITE on three RC QPs with different MTUs
    a = w.add_qp(5, P.SvcRc, 3, 100)
    b = w.add_qp(6, P.SvcRc, 1, 0x5000)
    c = w.add_qp(7, P.SvcRc, 5, 7)
    for qpn in (5, 6, 7):
        w.post_recv(qpn, 12)
    sa = []
    for n in (0, 1, 64, 1000, 1024, 1025, 3000):
        sa += a.send(n)
    # One SEND with Invalidate names an unknown key and fails, the next a region it may invalidate
    sa += a.send(200, imm=0xCAFE0001, se=1) + a.send(2100, inv=0x00002201) + a.send(300, inv=INV_KEY)
    sb = b.send(100) + b.write(w.write_target(700), WR_KEY, 700) + b.write(w.write_target(1), WR_KEY, 0)
    sb += b.write(w.write_target(256), WR_KEY, 256, imm=0xBEEF) + b.write(w.write_target(900), WR_KEY, 900, imm=7)
    sb += b.send(256) + b.send(513)
    sc = c.write(w.write_target(10000), WR_KEY, 10000) + c.send(4096) + c.send(8192, imm=3)
    w.push_all(interleave(rng, sa, sb, sc))
    await w.idle(dut)
    w.compare("in order")

    # Duplicates: a whole message again, then a First replayed inside a message
    dup = a.send(1500)
    w.push_all(dup)
    w.push_all([dict(p) for p in dup])
    msg = a.send(3000)
    w.push_all(msg[:2] + [dict(msg[0])] + msg[2:])
    await w.idle(dut)
    w.compare("duplicates")

    # A gap: one sequence NAK, silence, then the retransmission is accepted
    gap = b.send(1024)
    w.push_all([gap[0], gap[2], gap[3]])
    w.push_all(gap[1:])
    await w.idle(dut)
    w.compare("gap")

    # RNR on an empty RQ, the rest of the gap silent, recovery after posting
    d = w.add_qp(8, P.SvcRc, 2, 900)
    first = d.send(100)
    second = d.send(1500)
    w.push_all(first + second)
    await w.idle(dut)
    w.post_recv(8, 3)
    w.push_all(first + second)
    await w.idle(dut)
    w.compare("rnr")

    # Key faults: read-only key, then bounds, on separate QPs
    e = w.add_qp(9, P.SvcRc, 3, 50)
    w.post_recv(9, 2)
    w.push_all(e.write(0x4000_0000, RO_KEY, 300) + e.send(20))
    f = w.add_qp(10, P.SvcRc, 3, 60)
    w.push_all(f.write(WR_BASE + (8 << 20) - 1000, WR_KEY, 2048))
    await w.idle(dut)
    w.compare("key faults")

    # PSN wrap in the middle of a SEND and of a WRITE
    g = w.add_qp(11, P.SvcRc, 1, PSN_MOD - 3)
    w.post_recv(11, 4)
    w.push_all(g.send(1280) + g.write(w.write_target(1000), WR_KEY, 1000, imm=5) + g.send(300))
    await w.idle(dut)
    w.compare("wrap")

    # Two QPs on one SRQ, RNR on the empty SRQ and recovery
    w.add_srq(4)
    h = w.add_qp(12, P.SvcRc, 2, 10, srqn=4)
    i = w.add_qp(13, P.SvcRc, 2, 20, srqn=4)
    w.post_recv(None, 3, srqn=4)
    sh = h.send(700) + h.send(40)
    si = i.send(1200) + i.send(10)
    w.push_all(interleave(rng, sh, si))
    await w.idle(dut)
    w.post_recv(None, 6, srqn=4)
    w.push_all([p for p in sh + si if (p["psn"] - w.ref.qps[p["qpn"]].epsn) % PSN_MOD < 1 << 23])
    await w.idle(dut)
    w.compare("srq")

    # UC: a lost middle drops the message and its WQE is used again
    u = w.add_qp(14, P.SvcUc, 1, 300)
    w.post_recv(14, 3)
    lost = u.send(700)
    w.push_all([lost[0], lost[2]] + u.send(300) + u.write(w.write_target(600), WR_KEY, 600))
    await w.idle(dut)
    w.compare("uc")

    # UD SENDs, one longer than its receive buffer
    v = w.add_qp(15, P.SvcUd, 3, 0)
    w.post_recv(15, 1, length=4096)
    w.post_recv(15, 1, length=100)
    w.post_recv(15, 1, length=4096)
    w.push_all(v.send(1000) + v.send(200) + v.send(64, imm=9))
    await w.idle(dut)
    w.compare("ud")

    # RC local length error
    x = w.add_qp(16, P.SvcRc, 3, 1)
    w.post_recv(16, 1, length=1500)
    w.push_all(x.send(2000))
    await w.idle(dut)
    w.compare("length")

    stats = w.bench.ctx_stats
    dut._log.info(f"cycles {w.bench.cycle}, context {stats}, mtt {w.bench.mtt_count}, "
                  f"WQE reads {w.bench.rd_count}, acks {len(w.bench.acks)}, cqes {len(w.bench.cqes)}")
    assert stats["peek"] > 10 and stats["srq"] > 4 and w.bench.rd_count > 10
    assert w.counters.get("seq", 0) >= 1 and w.counters.get("rnr", 0) >= 2 and w.counters.get("dup", 0) >= 3
    assert len(w.expect["errs"]) >= 3


@cocotb.test()
async def throughput(dut):
    """64 B SENDs over 64 QPs and 4 KB WRITE packets, with a 1 us host read latency."""
    w = World(dut, stress=False)
    rng = w.rng
    await start(dut, w)
    senders = [w.add_qp(100 + q, P.SvcRc, 5, rng.randrange(PSN_MOD)) for q in range(64)]
    for q in range(64):
        w.post_recv(100 + q, 4, length=256)
    rounds = 4
    pkts = [s.send(64)[0] for _ in range(rounds) for s in senders]
    w.push_all(pkts)
    await w.idle(dut)
    w.compare("send rate")
    b = w.bench
    span = b.last_activity - b.first_accept
    # Steady state: completions after the first round, past the first host read
    times = b.cqe_times[len(senders):]
    per_packet = (times[-1] - times[0]) / (len(times) - 1)
    dut._log.info(f"64 B SENDs: {len(pkts)} packets in {span} cycles from the first descriptor, "
                  f"{per_packet:.1f} cycles each in steady state ({333 / per_packet:.1f} Mpps at 333 MHz), "
                  f"{b.rd_count} WQE reads")

    wr = w.add_qp(200, P.SvcRc, 5, 1000)
    start_cycle = b.cycle
    n = 16
    w.push_all(wr.write(w.write_target(4096 * n), WR_KEY, 4096 * n))
    await w.idle(dut)
    w.compare("write rate")
    span = b.last_activity - start_cycle
    dut._log.info(f"4 KB WRITE packets: {n} in {span} cycles, {span / n:.1f} cycles each")
    assert span / n < 110, "4 KB WRITE packets slower than one per 110 cycles"
    assert per_packet < 14, "64 B SENDs slower than 24 Mpps"


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with packets, reads and locks in flight, then traffic from the first cycle after it."""
    w = World(dut, stress=True)
    loop = await start(dut, w)
    qps = [w.add_qp(30 + q, P.SvcRc, 2, 1000 * q) for q in range(4)]
    for q in range(4):
        w.post_recv(30 + q, 8)
    w.push_all(interleave(w.rng, *[s.send(1500) + s.write(w.write_target(900), WR_KEY, 900) for s in qps]))
    for _ in range(150):
        await FallingEdge(dut.clk)
    assert w.bench.accepted > 0 and w.bench.frees < w.bench.accepted, "reset did not land mid-traffic"
    loop.cancel()

    # Reset: the checker holds every valid and ready low from the second edge on
    w.bench.reset_inputs()
    dut.rst_n.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    # Software creates its objects again; the first descriptor is offered at once
    w2 = World(dut, stress=True)
    qp = w2.add_qp(30, P.SvcRc, 2, 77)
    w2.post_recv(30, 4)
    w2.push_all(qp.send(1100) + qp.write(w2.write_target(600), WR_KEY, 600, imm=1) + qp.send(8))
    w2.bench.step()
    run_bench(dut, w2)
    await w2.idle(dut)
    w2.compare("after reset")
    assert len(w2.bench.cqes) == 3


@cocotb.test()
async def qp_states(dut):
    """Requests to a QP in each state: only RTR, RTS, SQD and SQE take them, the rest free them silently."""
    w = World(dut, stress=True)
    await start(dut, w)
    states = [P.QpsReset, P.QpsInit, P.QpsRtr, P.QpsRts, P.QpsSqd, P.QpsSqe, P.QpsErr]
    streams = []
    for n, state in enumerate(states):
        for svc in (P.SvcRc, P.SvcUc):
            qpn = 50 + 2 * n + (svc == P.SvcUc)
            sender = w.add_qp(qpn, svc, 2, 40 * qpn)
            w.ref.qps[qpn].state = state
            w.bench.qpc_set_fields(qpn, common__state=state)
            w.post_recv(qpn, 4)
            streams.append(sender.send(600) + sender.write(w.write_target(300), WR_KEY, 300, imm=qpn)
                           + sender.send(20))

        # A receive buffer too short and a read-only key, faults only where the QP takes requests
        qpn = 80 + n
        sender = w.add_qp(qpn, P.SvcRc, 2, 40 * qpn)
        w.ref.qps[qpn].state = state
        w.bench.qpc_set_fields(qpn, common__state=state)
        w.post_recv(qpn, 1, length=100)
        streams.append(sender.send(600) + sender.write(0x4000_0000, RO_KEY, 64))
    w.push_all(interleave(w.rng, *streams))
    await w.idle(dut)
    w.compare("states")
    assert w.bench.frees == w.bench.accepted == sum(len(s) for s in streams)

    # Eight QPs take their messages, three CQEs each, and the four fault QPs that take them fail
    assert len(w.bench.cqes) == 8 * 3 + 4
    assert len(w.bench.errs) == 4


@cocotb.test()
async def invalid_request_keeps_send_claim(dut):
    """An invalid request that cuts an RC SEND leaves the SEND in progress in the context, with the
    index of the receive WQE it claimed, so that the move to ERR flushes that WQE."""
    w = World(dut, stress=False)
    await start(dut, w)
    s = w.add_qp(44, P.SvcRc, 1, 0x300)
    w.post_recv(44, 4)
    message = s.send(3 * 256)
    w.push(message[0])
    s.psn = message[1]["psn"]
    w.push(s._packet(P.OpSendLast, w.rng.randbytes(260), ack_req=1))
    await w.idle(dut)
    w.compare("invalid request inside a SEND")
    resp = QPC.unpack(w.bench.qpc[44])["resp"]
    assert resp["place_kind"] == PLACE_SEND, f"place_kind {resp['place_kind']} after the invalid request"
    assert resp["qkey"] & 0xFFFF == 0 and resp["nak_suppress"] == 1
    assert [(e["qpn"], e["cause"]) for e in w.bench.errs] == [(44, P.ErrRespInvalid)]


@cocotb.test()
async def uc_bad_length_returns_wqe(dut):
    """A SEND Middle of the wrong length inside a UC SEND abandons the message like a packet out of
    sequence: on an RQ the claimed receive WQE goes back, so the next SEND takes it, and on an SRQ
    it completes with a flush error."""
    w = World(dut, stress=False)
    await start(dut, w)
    rq = w.add_qp(48, P.SvcUc, 1, 0x40)
    w.post_recv(48, 2)
    w.add_srq(12)
    srq = w.add_qp(49, P.SvcUc, 1, 0x50, srqn=12)
    w.post_recv(None, 2, srqn=12)
    for s in (rq, srq):
        message = s.send(3 * 256)
        w.push(message[0])
        s.psn = message[1]["psn"]
        w.push(s._packet(P.OpSendMiddle, w.rng.randbytes(100)))
        w.push_all(s.send(64))
    await w.idle(dut)
    w.compare("bad length inside a UC SEND")
    got = [(c["qpn"], c["wqe_idx"], c["status"]) for c in w.bench.cqes]
    assert sorted(got) == [(48, 0, P.StSuccess), (49, 0, P.StWrFlushErr), (49, 1, P.StSuccess)], got
    assert QPC.unpack(w.bench.qpc[48])["common"]["rq_ci"] == 1


@cocotb.test()
async def error_nak_goes_before_err(dut):
    """An RC error NAK goes through the read responder even with no READ pending, and the error
    request that moves the QP to ERR waits for its retire note, with the cause that the lock
    stage found: an unknown R_Key, a SEND longer than its buffer and an opcode out of order."""
    w = World(dut, stress=False)
    b = w.bench
    b.rdr_echo = False
    await start(dut, w)
    access = w.add_qp(45, P.SvcRc, 2, 0x10, msn=3)
    length = w.add_qp(46, P.SvcRc, 2, 0x20, msn=4)
    invalid = w.add_qp(47, P.SvcRc, 2, 0x30, msn=5)
    w.post_recv(46, 1, length=100)
    w.push_all(access.write(w.write_target(64), 0x0BAD_0001, 64) + length.send(200)
               + [invalid._packet(P.OpSendMiddle, w.rng.randbytes(512))])
    await w.idle(dut)
    assert not b.acks, f"error NAK in the ACK queue: {[(a['qpn'], a['aeth']['syndrome']) for a in b.acks]}"
    assert not b.errs, f"error request before its NAK started: {b.errs}"
    naks = {r["qpn"]: r for r in b.rdr_reqs}
    want = {45: (P.NakRemoteAccess, 0x10, 3), 46: (P.NakInvalidRequest, 0x20, 4),
            47: (P.NakInvalidRequest, 0x30, 5)}
    assert sorted(naks) == sorted(want) and len(b.rdr_reqs) == 3, b.rdr_reqs
    for qpn, (code, psn, msn) in want.items():
        r = naks[qpn]
        assert r["opcode"] == P.OpAcknowledge and r["duplicate"] == 1
        assert (r["syndrome"], r["psn"], r["msn"]) == ((P.AethNak << 5) | code, psn, msn), f"QP {qpn}: {r}"
    assert [(c["qpn"], c["status"]) for c in b.cqes] == [(46, P.StLocLenErr)]

    for qpn, (code, psn, _) in want.items():
        b.retires.append(dict(qpn=qpn, psn=psn, duplicate=1, error=1, nak_code=code))
    await w.idle(dut)
    causes = {e["qpn"]: e["cause"] for e in b.errs}
    assert len(b.errs) == 3 and causes == {45: P.ErrRespAccess, 46: P.ErrLocalLen, 47: P.ErrRespInvalid}, b.errs
    for qpn in want:
        assert QPC.unpack(b.qpc[qpn])["resp"]["err_cause"] == 0, f"QP {qpn} kept its error cause"


@cocotb.test()
async def send_copy_after_error_nak(dut):
    """A SEND longer than the only receive buffer, delivered twice back to back, draws one invalid
    request NAK. The copy finds the error decided and is dropped, so it neither draws an RNR NAK
    for the empty receive queue nor completes another receive WQE."""
    w = World(dut, stress=False)
    b = w.bench
    b.rdr_echo = False
    await start(dut, w)
    qp = w.add_qp(49, P.SvcRc, 2, 0x40, msn=6)
    w.post_recv(49, 1, length=100)
    send = qp.send(200)
    w.push_all(send + [dict(pkt) for pkt in send])
    await w.idle(dut)
    assert not b.acks, f"answer in the ACK queue: {[(a['qpn'], a['aeth']['syndrome']) for a in b.acks]}"
    seen = [(r["psn"], r["syndrome"], r["msn"]) for r in b.rdr_reqs]
    assert seen == [(0x40, (P.AethNak << 5) | P.NakInvalidRequest, 6)], f"answers (psn, syndrome, msn) {seen}"
    assert [(c["qpn"], c["status"]) for c in b.cqes] == [(49, P.StLocLenErr)], b.cqes


@cocotb.test()
async def duplicates_need_no_wqe(dut):
    """A replayed SEND is acknowledged again even when the RQ is empty or its next buffer is short."""
    w = World(dut, stress=True)
    await start(dut, w)
    empty = w.add_qp(60, P.SvcRc, 2, 500)
    w.post_recv(60, 1)
    short = w.add_qp(61, P.SvcRc, 2, 900)
    w.post_recv(61, 1)
    w.post_recv(61, 1, length=16)
    first = empty.send(300) + empty.send(1200)
    second = short.send(300) + short.send(20)
    w.push_all(first[:1] + second[:1])
    await w.idle(dut)

    # Replays of the whole first messages, then the second messages in order
    w.push_all([dict(p) for p in first[:1] + second[:1]])
    w.push_all([dict(p) for p in first[:1]])
    await w.idle(dut)
    w.compare("replays")
    w.push_all(first[1:] + second[1:])
    await w.idle(dut)
    w.compare("after replays")
    assert w.counters.get("dup", 0) == 3 and w.counters.get("rnr", 0) == 1


@cocotb.test()
async def small_ring_wrap(dut):
    """Many SENDs wait on one QP whose small RQ holds fewer WQEs than packets, so indices wrap."""
    w = World(dut, stress=False)
    await start(dut, w)
    rq = w.add_qp(90, P.SvcRc, 2, 3000, rq_log_size=2)
    w.add_srq(9, log_size=2)
    sq = [w.add_qp(91, P.SvcRc, 2, 5000, srqn=9), w.add_qp(92, P.SvcRc, 2, 7000, srqn=9)]
    rq_msgs = [rq.send(64)[0] for _ in range(24)]
    srq_msgs = [s.send(64)[0] for _ in range(12) for s in sq]
    qp, srq = w.ref.qps[90], w.ref.srqs[9]
    for count in (3, 4, 1, 4, 2, 4, 3, 4, 4, 4, 4, 4):
        # Replay from each QP's expected PSN, as the requester does after an RNR NAK
        waiting = [p for p in rq_msgs + srq_msgs
                   if (p["psn"] - w.ref.qps[p["qpn"]].epsn) % PSN_MOD < 1 << 23]
        if not waiting:
            break
        w.post_recv(90, min(count, 4 - (qp.rq_pi - qp.rq_ci) % 65536), length=256)
        w.post_recv(None, min(count, 4 - (srq.pi - srq.ci) % 65536), length=256, srqn=9)
        w.push_all([dict(p) for p in waiting])
        await w.idle(dut)
        w.compare(f"wrap after {count} posted")
    assert w.ref.qps[90].rq_ci == 24 and w.ref.srqs[9].ci == 24
    assert w.counters.get("rnr", 0) >= 4 and len(w.bench.cqes) == 48


@cocotb.test()
async def read_atomic_requests(dut):
    """READs and atomics on RC: PSN span and MSN, resource slots and the depth limit, duplicates,
    ACKs that follow pending responses, a WRITE held behind an open atomic, and an error posted
    only after its NAK has gone."""
    w = World(dut, stress=True)
    b = w.bench
    b.rdr_echo = False
    await start(dut, w)
    qpn, start_psn, msn = 40, 0xFFFFFE, 10
    s = w.add_qp(qpn, P.SvcRc, 1, start_psn, msn=msn)
    b.qpc_set_fields(qpn, common__resp_depth=2)
    ack = (P.AethAck << 5) | P.CreditInvalid
    nak_invalid = (P.AethNak << 5) | P.NakInvalidRequest

    def read(psn, va, length):
        s.psn = psn
        return s._packet(P.OpReadRequest, b"", va=va, rkey=RD_KEY, dma_len=length)

    def fetch_add(psn, va, add):
        s.psn = psn
        return s._packet(P.OpFetchAdd, b"", atomic_eth=dict(va=va, rkey=RD_KEY, swap_add=add, compare=0))

    def write(psn, length):
        s.psn = psn
        return s.write(w.write_target(length), WR_KEY, length)

    async def settle(cycles):
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        assert not b.errors, b.errors[:5]

    def expect_req(index, **want):
        got = b.rdr_reqs[index]
        for name, value in want.items():
            field = got
            for part in name.split("__"):
                field = field[part]
            assert field == value, f"request {index}: {name} {field:#x}, expected {value:#x}"

    # A READ of four 256 B packets crosses the PSN wrap, and a WRITE behind it is acknowledged
    # through the read responder; a duplicate READ inside the first response is passed on
    b.queue_packet(read(start_psn, 0x7000_0010, 1000))
    b.queue_packet(write(0x000002, 100)[0])
    b.queue_packet(read(0xFFFFFF, 0x7000_0110, 744))
    await settle(400)
    assert len(b.rdr_reqs) == 3 and not b.acks and len(b.writes) == 1
    expect_req(0, qpn=qpn, epoch=qpn % 251, psn=start_psn, opcode=P.OpReadRequest, duplicate=0,
               resource_slot=0, msn=11, mtu=1, pkey_index=qpn % 16, remote_qpn=0x1000 + qpn, pd=PD,
               path__dlid=0x42, path__sl=3, reth__va=0x7000_0010, reth__rkey=RD_KEY,
               reth__dma_len=1000)
    expect_req(1, psn=0x000002, opcode=P.OpAcknowledge, duplicate=1, syndrome=ack, msn=12)
    expect_req(2, psn=0xFFFFFF, opcode=P.OpReadRequest, duplicate=1, reth__dma_len=744)
    assert b.counters.get(P.CntDupRequests, 0) == 1

    # Once the READ retires, an ACK goes straight to the ACK queue again
    b.retires.append(dict(qpn=qpn, psn=start_psn, duplicate=0, error=0, nak_code=0))
    b.queue_packet(write(0x000003, 64)[0])
    await settle(300)
    assert len(b.acks) == 1 and b.acks[0]["psn"] == 0x000003 and b.acks[0]["aeth"]["msn"] == 13

    # A fetch-and-add takes the next slot, and a WRITE behind it waits for its write
    b.queue_packet(fetch_add(0x000004, 0x7000_1000, 5))
    b.queue_packet(write(0x000005, 64)[0])
    await settle(500)
    assert len(b.rdr_reqs) == 5 and len(b.writes) == 2, "the WRITE passed the open atomic"
    expect_req(3, psn=0x000004, opcode=P.OpFetchAdd, duplicate=0, resource_slot=1, msn=14,
               atomic_eth__va=0x7000_1000, atomic_eth__swap_add=5)
    expect_req(4, psn=0x000005, opcode=P.OpAcknowledge, syndrome=ack, msn=15)
    b.atomic_dones.append(qpn)
    await settle(300)
    assert len(b.writes) == 3, "the WRITE did not follow the atomic's write"

    # With the atomic still holding a resource, one more READ fits the depth of two and the next
    # draws an invalid request NAK, which follows the responses; the error waits for its retire
    b.queue_packet(read(0x000006, 0x7000_2000, 0))
    b.queue_packet(read(0x000007, 0x7000_3000, 8))
    await settle(400)
    assert len(b.rdr_reqs) == 7 and not b.errs
    expect_req(5, psn=0x000006, opcode=P.OpReadRequest, duplicate=0, resource_slot=2, msn=16)
    expect_req(6, psn=0x000007, opcode=P.OpAcknowledge, duplicate=1, syndrome=nak_invalid, msn=16)
    b.retires.append(dict(qpn=qpn, psn=0x000004, duplicate=0, error=0, nak_code=0))
    b.retires.append(dict(qpn=qpn, psn=0x000006, duplicate=0, error=0, nak_code=0))
    b.retires.append(dict(qpn=qpn, psn=0x000007, duplicate=1, error=1, nak_code=P.NakInvalidRequest))
    await settle(300)
    assert [(e["qpn"], e["cause"]) for e in b.errs] == [(qpn, P.ErrRespInvalid)]
    ctx = QPC.unpack(b.qpc[qpn])
    assert ctx["resp"]["epsn"] == 0x000007 and ctx["resp"]["msn"] == 16 and ctx["resp"]["nak_suppress"] == 1
    assert ctx["common"]["resp_res_used"] == 0 and ctx["common"]["resp_res_tail"] == 3


@cocotb.test()
async def misaligned_atomic_twice(dut):
    """A fetch-and-add at a VA that is not a multiple of 8, delivered twice back to back, is an
    invalid request. It counts no message and takes no resource, so its NAK goes to the read
    responder at the atomic's PSN with the MSN from before it, and the copy, which finds the error
    decided, is dropped."""
    w = World(dut, stress=False)
    b = w.bench
    b.rdr_echo = False
    await start(dut, w)
    qpn, psn, msn = 59, 4, 2
    s = w.add_qp(qpn, P.SvcRc, 1, psn, msn=msn)
    nak_invalid = (P.AethNak << 5) | P.NakInvalidRequest
    for _ in range(2):
        s.psn = psn
        b.queue_packet(s._packet(P.OpFetchAdd, b"", atomic_eth=dict(va=0x7000_1004, rkey=RD_KEY,
                                                                    swap_add=3, compare=0)))
    for _ in range(400):
        await FallingEdge(dut.clk)
    assert not b.errors, b.errors[:5]
    seen = [(r["psn"], r["opcode"], r["duplicate"], r["syndrome"], r["msn"]) for r in b.rdr_reqs]
    want = [(psn, P.OpAcknowledge, 1, nak_invalid, msn)]
    assert seen == want, f"requests (psn, opcode, duplicate, syndrome, msn) {seen}, expected {want}"
    ctx = QPC.unpack(b.qpc[qpn])
    assert ctx["resp"]["epsn"] == psn and ctx["resp"]["msn"] == msn and ctx["common"]["resp_res_used"] == 0, \
        f"epsn {ctx['resp']['epsn']:#x} msn {ctx['resp']['msn']} resp_res_used {ctx['common']['resp_res_used']}"
    assert ctx["resp"]["err_cause"] == P.ErrRespInvalid


@cocotb.test()
async def failed_read_not_counted(dut):
    """A READ at PSN 4 after MSN 2 names an R_Key that does not exist. The lock stage checks the
    key before it counts the READ, so the READ draws NAK 0x62 with MSN 2 and moves neither the
    expected PSN nor the MSN. After the retire note the error is posted with cause 4, and a copy of
    the READ that arrives before the QP has entered ERR draws the same NAK, while a duplicate WRITE
    is acknowledged with MSN 2."""
    w = World(dut, stress=False)
    b = w.bench
    b.rdr_echo = False
    await start(dut, w)
    qpn, psn, msn = 57, 4, 2
    s = w.add_qp(qpn, P.SvcRc, 1, psn, msn=msn)
    ack = (P.AethAck << 5) | P.CreditInvalid
    nak_access = (P.AethNak << 5) | P.NakRemoteAccess

    def read():
        s.psn = psn
        return s._packet(P.OpReadRequest, b"", va=RD_BASE + 0x40, rkey=ABSENT_KEY, dma_len=300)

    async def settle(cycles):
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        assert not b.errors, b.errors[:5]

    b.queue_packet(read())
    await settle(300)
    seen = [(r["psn"], r["opcode"], r["syndrome"], r["msn"]) for r in b.rdr_reqs]
    assert seen == [(psn, P.OpAcknowledge, nak_access, msn)], f"answers (psn, opcode, syndrome, msn) {seen}"
    b.retires.append(dict(qpn=qpn, psn=psn, duplicate=1, error=1, nak_code=P.NakRemoteAccess))
    await settle(300)
    assert [(e["qpn"], e["cause"]) for e in b.errs] == [(qpn, P.ErrRespAccess)]
    ctx = QPC.unpack(b.qpc[qpn])
    assert (ctx["resp"]["epsn"], ctx["resp"]["msn"], ctx["common"]["resp_res_used"]) == (psn, msn, 0), \
        f"epsn {ctx['resp']['epsn']} msn {ctx['resp']['msn']} resp_res_used {ctx['common']['resp_res_used']}"

    # The copy is new again and fails again, and the WRITE's ACK goes to the ACK queue
    b.queue_packet(read())
    s.psn = psn - 1
    b.queue_packet(s.write(w.write_target(64), WR_KEY, 64)[0])
    await settle(400)
    seen = [(r["psn"], r["opcode"], r["syndrome"], r["msn"]) for r in b.rdr_reqs[1:]]
    assert seen == [(psn, P.OpAcknowledge, nak_access, msn)], f"copy (psn, opcode, syndrome, msn) {seen}"
    acks = [(a["psn"], a["aeth"]["syndrome"], a["aeth"]["msn"]) for a in b.acks]
    want = [(psn - 1, ack, msn)]
    assert acks == want, f"ACKs (psn, syndrome, msn) {acks}, expected {want}"


async def failing_requests_in_turn(dut, make):
    """QPs 0x60 and 0x61 at PSN 4 and MSN 2 each take a request from make(sender, qp_index) that
    fails its key check, back to back, then a copy of 0x60's, and once both retire notes are in,
    another copy of 0x60's. Returns the answers that reached the read responder."""
    w = World(dut, stress=False)
    b = w.bench
    b.rdr_echo = False
    await start(dut, w)
    psn, msn = 4, 2
    senders = [w.add_qp(qpn, P.SvcRc, 1, psn, msn=msn) for qpn in (0x60, 0x61)]

    def request(index):
        senders[index].psn = psn
        return make(senders[index], index)

    for packet in (request(0), request(1), request(0)):
        b.queue_packet(packet)
    for _ in range(400):
        await FallingEdge(dut.clk)
    for qpn in (0x60, 0x61):
        b.retires.append(dict(qpn=qpn, psn=psn, duplicate=1, error=1, nak_code=P.NakRemoteAccess))
    for _ in range(200):
        await FallingEdge(dut.clk)
    b.queue_packet(request(0))
    for _ in range(400):
        await FallingEdge(dut.clk)
    assert not b.errors, b.errors[:5]
    for qpn in (0x60, 0x61):
        ctx = QPC.unpack(b.qpc[qpn])
        assert (ctx["resp"]["epsn"], ctx["resp"]["msn"], ctx["common"]["resp_res_used"]) == (psn, msn, 0), \
            f"QP {qpn:#x}: epsn {ctx['resp']['epsn']} msn {ctx['resp']['msn']} " \
            f"resp_res_used {ctx['common']['resp_res_used']}"
    assert sorted((e["qpn"], e["cause"]) for e in b.errs) == [(0x60, P.ErrRespAccess), (0x61, P.ErrRespAccess)]
    return [(r["qpn"], r["psn"], r["opcode"], r["syndrome"], r["msn"]) for r in b.rdr_reqs]


@cocotb.test()
async def failed_reads_in_turn(dut):
    """A 3,000 B READ whose R_Key does not exist reaches QP 0x60 and then QP 0x61, both at MSN 2,
    followed by a copy of 0x60's READ right behind, before any answer has left. Each READ draws
    NAK 0x62 with MSN 2 and is never counted, the copy finds the error decided and is dropped, and
    a later copy that arrives after the retire note, before the QP enters ERR, draws NAK 0x62 with
    MSN 2 again."""
    def make(sender, _):
        return sender._packet(P.OpReadRequest, b"", va=RD_BASE + 0x100, rkey=ABSENT_KEY, dma_len=3000)

    seen = await failing_requests_in_turn(dut, make)
    nak = (P.AethNak << 5) | P.NakRemoteAccess
    want = [(0x60, 4, P.OpAcknowledge, nak, 2), (0x61, 4, P.OpAcknowledge, nak, 2),
            (0x60, 4, P.OpAcknowledge, nak, 2)]
    assert seen == want, f"answers (qpn, psn, opcode, syndrome, msn) {seen}, expected {want}"


@cocotb.test()
async def failed_atomics_in_turn(dut):
    """The atomic variant: a fetch-and-add on QP 0x60 whose region grants no atomic right and a
    compare-and-swap on QP 0x61 past the end of its region, both at MSN 2, then copies of 0x60's
    as above. Every answer is NAK 0x62 with MSN 2, and neither atomic is counted or opened."""
    def make(sender, index):
        if index == 0:
            return sender._packet(P.OpFetchAdd, b"", atomic_eth=dict(va=WR_BASE + 0x40, rkey=WR_KEY, swap_add=1,
                                                                     compare=0))
        return sender._packet(P.OpCompareSwap, b"", atomic_eth=dict(va=RD_BASE + (32 << 20), rkey=RD_KEY,
                                                                    swap_add=1, compare=0))

    seen = await failing_requests_in_turn(dut, make)
    nak = (P.AethNak << 5) | P.NakRemoteAccess
    want = [(0x60, 4, P.OpAcknowledge, nak, 2), (0x61, 4, P.OpAcknowledge, nak, 2),
            (0x60, 4, P.OpAcknowledge, nak, 2)]
    assert seen == want, f"answers (qpn, psn, opcode, syndrome, msn) {seen}, expected {want}"


@cocotb.test()
async def read_copy_before_cut(dut):
    """A 3,000 B READ at PSN 4 after MSN 2 whose R_Key does not exist arrives twice, back to back,
    as a copy that would reach the read responder before any packet of the READ is cut. Only the
    NAK 0x62 with MSN 2 reaches the read responder, because the copy finds the error decided."""
    w = World(dut, stress=True)
    b = w.bench
    b.rdr_echo = False
    await start(dut, w)
    qpn, psn, msn = 0x62, 4, 2
    s = w.add_qp(qpn, P.SvcRc, 2, psn, msn=msn)
    for _ in range(2):
        s.psn = psn
        b.queue_packet(s._packet(P.OpReadRequest, b"", va=RD_BASE + 0x200, rkey=ABSENT_KEY, dma_len=3000))
    for _ in range(600):
        await FallingEdge(dut.clk)
    assert not b.errors, b.errors[:5]
    seen = [(r["psn"], r["opcode"], r["syndrome"], r["msn"]) for r in b.rdr_reqs]
    want = [(psn, P.OpAcknowledge, (P.AethNak << 5) | P.NakRemoteAccess, msn)]
    assert seen == want, f"answers (psn, opcode, syndrome, msn) {seen}, expected {want}"
    ctx = QPC.unpack(b.qpc[qpn])
    assert (ctx["resp"]["epsn"], ctx["resp"]["msn"], ctx["common"]["resp_res_used"]) == (psn, msn, 0), ctx


@cocotb.test()
async def long_read_checked_over_its_range(dut):
    """A READ longer than one translation covers has its key checked once, over its whole range. A
    20,000 B READ inside its region is counted (MSN 3) and handed on, while one that starts inside
    the region and ends 1 B past it draws NAK 0x62 with the MSN from before it. A 4 KB READ with
    the remote read right missing fails too."""
    w = World(dut, stress=True)
    b = w.bench
    b.rdr_echo = False
    await start(dut, w)
    good, past, no_right = (w.add_qp(qpn, P.SvcRc, 1, 0x20, msn=2) for qpn in (0x70, 0x71, 0x72))
    b.queue_packet(good._packet(P.OpReadRequest, b"", va=RD_BASE + 0x10, rkey=RD_KEY, dma_len=20000))
    b.queue_packet(past._packet(P.OpReadRequest, b"", va=RD_BASE + (32 << 20) - 19999, rkey=RD_KEY,
                                dma_len=20000))
    b.queue_packet(no_right._packet(P.OpReadRequest, b"", va=WR_BASE + 0x10, rkey=WR_KEY, dma_len=4096))
    for _ in range(800):
        await FallingEdge(dut.clk)
    assert not b.errors, b.errors[:5]
    nak = (P.AethNak << 5) | P.NakRemoteAccess
    seen = sorted((r["qpn"], r["opcode"], r["duplicate"], r["syndrome"], r["msn"]) for r in b.rdr_reqs)
    ack = (P.AethAck << 5) | P.CreditInvalid
    want = [(0x70, P.OpReadRequest, 0, ack, 3), (0x71, P.OpAcknowledge, 1, nak, 2),
            (0x72, P.OpAcknowledge, 1, nak, 2)]
    assert seen == want, f"answers (qpn, opcode, duplicate, syndrome, msn) {seen}, expected {want}"
    checks = sorted((m["key"], m["va"], m["len"], m["check"], m["ok"]) for m in b.mtt_log if m["need"] == 0b0100)
    want = sorted([(WR_KEY, WR_BASE + 0x10, 4096, True, False), (RD_KEY, RD_BASE + 0x10, 20000, True, True),
                   (RD_KEY, RD_BASE + (32 << 20) - 19999, 20000, True, False)])
    assert checks == want, f"READ lookups (key, va, len, check, ok) {checks}, expected {want}"
    ctx = QPC.unpack(b.qpc[0x70])
    assert (ctx["resp"]["epsn"], ctx["resp"]["msn"]) == (0x20 + 79, 3), ctx["resp"]


@cocotb.test()
async def atomic_hold_own_qp(dut):
    """A WRITE behind an open fetch-and-add waits for the atomic's write, while a WRITE and a READ
    of another QP pass it, and a later READ of the same QP waits for the held WRITE. Then ten QPs each
    open an atomic, every one reaches the read responder before any is done, and each QP's WRITE
    behind it is placed once its own atomic is done."""
    w = World(dut, stress=False)
    b = w.bench
    await start(dut, w)

    async def settle(count):
        for _ in range(count):
            await FallingEdge(dut.clk)
        assert not b.errors, b.errors[:5]

    def fetch_add(s, va):
        return s._packet(P.OpFetchAdd, b"", atomic_eth=dict(va=va, rkey=RD_KEY, swap_add=1, compare=0))

    def placed(va):
        return [k for k, (at, _) in enumerate(b.writes) if at == w.keys.phys(WR_KEY, va)]

    # QPNs 50 and 51 fold to different hold buckets
    qa = w.add_qp(50, P.SvcRc, 1, 100)
    qb = w.add_qp(51, P.SvcRc, 1, 200)
    for qpn in (50, 51):
        b.qpc_set_fields(qpn, common__resp_depth=4)
    to_a, to_b = w.write_target(64), w.write_target(64)
    b.queue_packet(fetch_add(qa, 0x7000_1000))
    b.queue_packet(qa.write(to_a, WR_KEY, 64)[0])
    b.queue_packet(qb.write(to_b, WR_KEY, 64)[0])
    b.queue_packet(qb._packet(P.OpReadRequest, b"", va=0x7000_3000, rkey=RD_KEY, dma_len=8))
    b.queue_packet(qa._packet(P.OpReadRequest, b"", va=0x7000_2000, rkey=RD_KEY, dma_len=8))
    await settle(600)
    assert placed(to_b) and not placed(to_a), "QP 51's WRITE did not pass QP 50's held WRITE"
    reads = [(r["qpn"], r["opcode"]) for r in b.rdr_reqs if r["opcode"] != P.OpAcknowledge]
    assert reads == [(50, P.OpFetchAdd), (51, P.OpReadRequest)], f"read responder got {reads}"
    b.atomic_dones.append(50)
    await settle(400)
    assert placed(to_a), "the WRITE did not follow its atomic's write"
    reads = [(r["qpn"], r["opcode"]) for r in b.rdr_reqs if r["opcode"] != P.OpAcknowledge]
    assert reads[-1] == (50, P.OpReadRequest) and len(reads) == 3, f"read responder got {reads}"

    # Ten QPs, more than the eight the old table had, open an atomic each
    qpns = list(range(60, 70))
    senders = [w.add_qp(qpn, P.SvcRc, 1, 10 * qpn) for qpn in qpns]
    for qpn in qpns:
        b.qpc_set_fields(qpn, common__resp_depth=2)
    targets = [w.write_target(64) for _ in qpns]
    base = len(b.rdr_reqs)
    for k, s in enumerate(senders):
        b.queue_packet(fetch_add(s, 0x7100_0000 + 8 * k))
    for k, s in enumerate(senders):
        b.queue_packet(s.write(targets[k], WR_KEY, 64)[0])
    await settle(1500)
    atomics = [r["qpn"] for r in b.rdr_reqs[base:] if r["opcode"] == P.OpFetchAdd]
    assert atomics == qpns, f"atomics that reached the read responder: {atomics}"
    assert not any(placed(t) for t in targets), "a WRITE passed its QP's open atomic"
    for k, qpn in enumerate(qpns):
        b.atomic_dones.append(qpn)
        await settle(300)
        done = [j for j, t in enumerate(targets) if placed(t)]
        assert done == list(range(k + 1)), f"after the atomic of QP {qpn} is done, WRITEs {done} are placed"


@cocotb.test()
async def cache_clears(dut):
    """A destroyed SRQ and a QP given a new epoch leave nothing in the receive WQE cache. Each ring
    first holds three WQEs, so a SEND's pair read caches WQE 1. The ring is then replaced by a new
    one under the same number (the QP keeps its old epoch value, as after 256 epoch changes), and
    the clear is signalled. The new ring holds one WQE when the first SEND comes, so no pair read
    brings its WQE 1, and the second SEND must read WQE 1 from the new ring, not the cache."""
    w = World(dut, stress=False)
    await start(dut, w)
    w.add_srq(7, log_size=4)
    on_srq = w.add_qp(70, P.SvcRc, 2, 100, srqn=7)
    w.add_qp(71, P.SvcRc, 2, 200, epoch=33)
    w.post_recv(None, 3, length=256, srqn=7)
    w.post_recv(71, 3, length=256)
    w.push_all(on_srq.send(64) + w.senders[71].send(64))
    await w.idle(dut)
    w.compare("before the clears")

    async def pulse(valid, data, value):
        await FallingEdge(dut.clk)
        data.value = value
        valid.value = 1
        await FallingEdge(dut.clk)
        valid.value = 0

    w.add_srq(7, log_size=4)
    await pulse(dut.dbc_rsp_srq_gone_valid_i, dut.dbc_rsp_srq_gone_i, 7)
    by_rq = w.add_qp(71, P.SvcRc, 2, 300, epoch=33)
    await pulse(dut.rqc_epoch_note_valid_i, dut.rqc_epoch_note_i, (71 << 8) | 34)
    w.post_recv(None, 1, length=256, srqn=7)
    w.post_recv(71, 1, length=256)
    w.push_all(on_srq.send(64) + by_rq.send(64))
    await w.idle(dut)
    w.post_recv(None, 2, length=256, srqn=7)
    w.post_recv(71, 2, length=256)
    w.push_all(on_srq.send(64) + by_rq.send(64))
    await w.idle(dut)
    w.compare("after the clears")


@cocotb.test()
async def srq_limit(dut):
    """An SRQ armed with a limit raises one event when a SEND leaves fewer WQEs posted than the
    limit, and is disarmed in its context. Arming again above the posted count raises it at the
    next SEND."""
    w = World(dut, stress=False)
    await start(dut, w)
    w.add_srq(6, log_size=4)
    q = w.add_qp(95, P.SvcRc, 2, 800, srqn=6)
    w.post_recv(None, 6, length=256, srqn=6)
    w.bench.srq_set_fields(6, limit=3)
    for posted_after in (5, 4, 3):
        w.push_all(q.send(64))
        await w.idle(dut)
        assert w.bench.srq_events == [], f"event with {posted_after} posted and a limit of 3"
    w.push_all(q.send(64))
    await w.idle(dut)
    assert w.bench.srq_events == [6], f"events {w.bench.srq_events} with 2 posted"
    assert SRQC.unpack(w.bench.srqc[6])["limit"] == 0, "the limit stays armed after its event"
    w.push_all(q.send(64) + q.send(64))
    await w.idle(dut)
    assert w.bench.srq_events == [6], "a disarmed SRQ raised another event"
    w.post_recv(None, 3, length=256, srqn=6)
    w.bench.srq_set_fields(6, limit=5)
    w.push_all(q.send(64))
    await w.idle(dut)
    assert w.bench.srq_events == [6, 6], f"events {w.bench.srq_events} after arming above the count"
    w.compare("srq limit")


@cocotb.test()
async def invalidation_rnr(dut):
    """With the translation unit taking no invalidation, SENDs with Invalidate and other traffic
    still go through the lock stage. The responder holds two invalidations and three receive CQEs
    from the oldest of them on. A SEND beyond either gets an RNR NAK and takes no receive WQE, and
    its retry is accepted once the answers are in. A WRITE of the invalidating QP that names the
    key still waiting takes it as invalid, and a WRITE of another QP does not."""
    w = World(dut, stress=False)
    await start(dut, w)
    b = w.bench
    region = w.keys.regions[INV_KEY]

    async def cycles(n):
        for _ in range(n):
            await FallingEdge(dut.clk)
            assert not b.errors, b.errors[:5]

    def push_refused(pkt):
        # An RNR NAK at the packet's own PSN, with the QP's context otherwise untouched
        qp = w.ref.qps[pkt["qpn"]]
        b.queue_packet(pkt)
        w.expect["acks"].append(dict(qpn=qp.qpn, syndrome=(P.AethRnrNak << 5) | qp.min_rnr_timer,
                                     psn=pkt["psn"], msn=qp.msn, epoch=qp.epoch,
                                     dest_qp=qp.remote_qpn, pkey_index=qp.pkey_index))
        qp.rnr_suppress, qp.nak_suppress = 1, 0
        w.counters["rnr"] = w.counters.get("rnr", 0) + 1

    inv_qp = w.add_qp(73, P.SvcRc, 2, 40)
    other = w.add_qp(74, P.SvcRc, 2, 90)
    w.post_recv(73, 2, length=256)

    # The invalidation waits. The WRITE behind it on its QP fails on the key, the other QP's lands.
    b.inv_hold = True
    w.push_all(inv_qp.send(100, inv=INV_KEY))
    region["rw"] = False
    w.push_all(inv_qp.write(0x5000_0000, INV_KEY, 300))
    region["rw"] = True
    w.push_all(other.write(0x5000_1000, INV_KEY, 700))
    await cycles(1500)
    assert len(b.acks) == 3 and len(b.writes) == len(w.expect["writes"]), \
        f"{len(b.acks)} ACKs and {len(b.writes)} writes while the invalidation waits"
    assert b.cqes == [] and b.inv_requests == [], "the SEND with Invalidate completed before its answer"
    b.inv_hold = False
    await w.idle(dut)
    w.compare("key of a waiting invalidation")

    # Two invalidations of one QP wait and take both places aside. A plain SEND of that QP, whose
    # CQE would wait behind them, is refused, and so is an invalidation of another QP. SENDs of a
    # third QP are placed and completed meanwhile.
    a = w.add_qp(75, P.SvcRc, 2, 1000)
    c = w.add_qp(76, P.SvcRc, 2, 3000)
    d = w.add_qp(77, P.SvcRc, 2, 5000)
    w.post_recv(75, 4, length=256)
    w.post_recv(76, 4, length=1024)
    w.post_recv(77, 2, length=256)
    b.inv_hold = True
    done_before = len(b.cqes)
    w.push_all(a.send(64, inv=INV_KEY) + a.send(200, inv=INV_KEY))
    behind = a.send(64)
    push_refused(behind[0])
    third = d.send(64, inv=INV_KEY)
    push_refused(third[0])
    w.push_all(c.send(300) + c.send(64))
    w.push_all(other.write(0x5000_2000, INV_KEY, 64))
    await cycles(2000)
    assert len(b.acks) == len(w.expect["acks"]), \
        f"{len(b.acks)} ACKs while two invalidations wait: {[(x['qpn'], x['psn'], x['aeth']['syndrome']) for x in b.acks]} {w.expect['acks']}"
    assert len(b.writes) == len(w.expect["writes"]), f"{len(b.writes)} writes while two invalidations wait"
    taken = [x["qpn"] for x in b.cqes[done_before:]]
    assert taken == [76, 76], f"CQEs {taken} while two invalidations wait"
    rq = [QPC.unpack(b.qpc[n])["common"]["rq_ci"] for n in (75, 76, 77)]
    assert rq == [2, 2, 0], f"receive WQEs taken {rq}: a refused SEND took one"
    b.inv_hold = False
    await w.idle(dut)
    w.compare("refused")

    # The requester's retries after the RNR waits
    w.push_all([dict(behind[0]), dict(third[0])])
    await w.idle(dut)
    w.compare("retries")
    assert w.counters["rnr"] == 2 and len(b.inv_requests) == 4


@cocotb.test()
async def invalidation_keeps_qp_order(dut):
    """While a SEND with Invalidate waits for its answer, the CQEs of other QPs are written without
    waiting for it, and a later SEND of the same QP completes behind it, in order."""
    w = World(dut, stress=False)
    await start(dut, w)
    b = w.bench

    async def cycles(n):
        for _ in range(n):
            await FallingEdge(dut.clk)
            assert not b.errors, b.errors[:5]

    inv_qp = w.add_qp(90, P.SvcRc, 2, 40)
    busy = w.add_qp(91, P.SvcRc, 2, 400)
    w.post_recv(90, 2, length=256)
    w.post_recv(91, 6, length=512)
    b.inv_hold = True
    w.push_all(inv_qp.send(100, inv=INV_KEY) + inv_qp.send(40))
    w.push_all(busy.send(64) + busy.send(300) + busy.send(16) + busy.send(512) + busy.send(8))
    await cycles(2000)
    assert len(b.acks) == len(w.expect["acks"]), f"{len(b.acks)} ACKs while the invalidation waits"
    assert [x["qpn"] for x in b.cqes] == [91] * 5, \
        f"CQEs {[x['qpn'] for x in b.cqes]} while the invalidation waits"
    b.inv_hold = False
    await w.idle(dut)
    assert [x["qpn"] for x in b.cqes] == [91] * 5 + [90] * 2
    w.compare("other QPs pass a waiting invalidation")


@cocotb.test()
async def early_key_checks(dut):
    """Key checks start from the intake. With a slow translation unit, WRITE Only packets of eight
    QPs are placed correctly with their translations sent one at a time, and READs of eight QPs
    have several key checks out at once and are handed on far sooner than one check at a time. A
    WRITE that follows a SEND with Invalidate of its QP and names the same region fails with a
    remote access error NAK, even though its check was answered before the invalidation was
    accepted."""
    w = World(dut, stress=False)
    await start(dut, w)
    b = w.bench
    latency = 300

    qps = [w.add_qp(120 + q, P.SvcRc, 2, 700 * q) for q in range(8)]
    b.knobs.mtt_latency = (latency, latency)
    first = b.cycle
    for _ in range(2):
        for qp in qps:
            w.push_all(qp.write(w.write_target(256), WR_KEY, 256))
    await w.idle(dut)
    w.compare("writes behind slow key checks")
    dut._log.info(f"16 WRITE packets in {b.last_activity - first} cycles")

    # The WRITE's early check is answered long before the SEND with Invalidate is handed off, and
    # the translation unit accepts the invalidation before the WRITE is decided
    b.knobs.mtt_latency = (3, 3)
    inv_qp = w.add_qp(130, P.SvcRc, 2, 50)
    w.post_recv(130, 2, length=256)
    region = w.keys.regions[INV_KEY]
    w.push_all(inv_qp.send(100, inv=INV_KEY))
    region["rw"] = False
    w.push_all(inv_qp.write(0x5000_0000, INV_KEY, 300))
    region["rw"] = True
    await w.idle(dut)
    w.compare("early check older than an invalidation")
    assert len(b.inv_requests) == 1

    # READ checks overlap
    readers = [w.add_qp(140 + q, P.SvcRc, 1, 300 * q, msn=5) for q in range(8)]
    b.rdr_echo = False
    b.knobs.mtt_latency = (latency, latency)
    b.mtt_most = 0
    first = b.cycle
    taken = len(b.rdr_reqs)
    for q, qp in enumerate(readers):
        b.queue_packet(qp._packet(P.OpReadRequest, b"", va=RD_BASE + 0x1000 * q, rkey=RD_KEY, dma_len=3000))
    while len(b.rdr_reqs) < taken + len(readers):
        assert b.cycle - first < 8 * latency + 2000, f"{len(b.rdr_reqs) - taken} of 8 READs handed on"
        await FallingEdge(dut.clk)
        assert not b.errors, b.errors[:5]
    span = b.cycle - first
    dut._log.info(f"8 READs handed on in {span} cycles, {b.mtt_most} key checks out at most")
    ack = (P.AethAck << 5) | P.CreditInvalid
    seen = sorted((r["qpn"], r["opcode"], r["syndrome"], r["msn"]) for r in b.rdr_reqs[taken:])
    assert seen == [(140 + q, P.OpReadRequest, ack, 6) for q in range(8)], f"READs handed on {seen}"
    assert b.mtt_most >= 4, f"at most {b.mtt_most} key checks out at once"
    assert span < 8 * latency // 3, f"8 READs took {span} cycles behind {latency}-cycle key checks"


@cocotb.test()
async def late_write_failures(dut):
    """A receive CQE that leaves before its failed write is answered still carries its number, and
    the responder marks that number failed when the answer comes, so the DMA can give the CQE
    status 4. A CQE whose writes were all answered OK, and one of the same QP behind a failed
    WRITE without immediate, which is another message, stay unmarked."""
    w = World(dut, stress=False)
    await start(dut, w)
    b = w.bench

    async def cycles(n):
        for _ in range(n):
            await FallingEdge(dut.clk)
            assert not b.errors, b.errors[:5]

    def marked(cqe):
        return (int(dut.rsp_dma_cqe_failed_o.value) >> cqe["place_tag"]["num"]) & 1

    send_qp = w.add_qp(84, P.SvcRc, 3, 10)
    good_qp = w.add_qp(85, P.SvcRc, 3, 20)
    write_qp = w.add_qp(86, P.SvcRc, 3, 30)
    w.post_recv(84, 2, length=4096)
    w.post_recv(85, 2, length=4096)
    w.post_recv(86, 2, length=4096)
    b.knobs.wr_done_latency = (400, 400)

    # The failing SEND's CQE is handed on long before the error answer
    b.fail_writes = True
    before = len(w.expect["writes"])
    w.push_all(send_qp.send(700))
    failed = len(w.expect["writes"]) - before
    while len(b.cqes) < 1:
        await cycles(1)
    b.fail_writes = False
    w.push_all(good_qp.send(300))
    while len(b.writes) < len(w.expect["writes"]):
        await cycles(1)
    # A failed WRITE, then a SEND of the same QP before the failure comes back
    b.fail_writes = True
    before = len(w.expect["writes"])
    w.push_all(write_qp.write(w.write_target(300), WR_KEY, 300))
    failed_write = len(w.expect["writes"]) - before
    while len(b.writes) < len(w.expect["writes"]):
        await cycles(1)
    b.fail_writes = False
    w.push_all(write_qp.send(64))
    while len(b.cqes) < 3:
        await cycles(1)
    assert b.wr_done, "every write was answered before the CQEs left"
    sent = list(b.cqes)
    assert all(c["status"] == P.StSuccess and c["place_tag"]["valid"] == 1 for c in sent), \
        "a CQE handed on before its answers lost its number"
    assert len({c["place_tag"]["num"] for c in sent}) == 3, "two CQEs share a number"
    while b.wr_done:
        await cycles(1)
    await w.idle(dut)
    assert [marked(c) for c in sent] == [1, 0, 0], \
        f"failed marks {[marked(c) for c in sent]} for QPs {[c['qpn'] for c in sent]}"
    w.expect["errs"] += [dict(qpn=84, cause=P.ErrHostBus)] * failed
    w.expect["errs"] += [dict(qpn=86, cause=P.ErrHostBus)] * failed_write
    w.compare("late failures")


@cocotb.test()
async def write_failure_burst(dut):
    """Placement writes of six QPs fail within a few cycles of one another. Every failure posts
    its own error request for its own QP, none is only counted, and every receive CQE leaves with
    status 4 or with its number marked failed."""
    w = World(dut, stress=False)
    await start(dut, w)
    b = w.bench

    async def cycles(n):
        for _ in range(n):
            await FallingEdge(dut.clk)
            assert not b.errors, b.errors[:5]

    qpns = list(range(100, 106))
    qps = [w.add_qp(q, P.SvcRc, 3, 10 * (q - 99)) for q in qpns]
    for q in qpns:
        w.post_recv(q, 1, length=1024)
    b.knobs.wr_done_latency = (200, 204)
    b.fail_writes = True
    before = len(w.expect["writes"])
    for qp in qps:
        w.push_all(qp.send(100))
    failed = [a for a, _ in w.expect["writes"][before:]]
    while len(b.writes) < len(w.expect["writes"]) or b.wr_done:
        await cycles(1)
    b.fail_writes = False
    await cycles(100)
    await w.idle(dut)
    assert len(failed) == len(qpns), "a SEND took more than one placement write"
    want = sorted(qpns)
    got = sorted(e["qpn"] for e in b.errs)
    assert got == want, f"error requests for QPs {got}, expected one per failed write {want}"
    assert all(e["cause"] == P.ErrHostBus for e in b.errs)
    failed_bits = int(dut.rsp_dma_cqe_failed_o.value)
    for c in b.cqes:
        assert c["status"] == P.StLocProtErr or (failed_bits >> c["place_tag"]["num"]) & 1, \
            f"QP {c['qpn']}: CQE with status {c['status']} and an unmarked number"
    for cqe in w.expect["cqes"][-len(qpns):]:
        cqe.update(status=None, inv_valid=None)
    w.expect["errs"] += [dict(qpn=e["qpn"], cause=e["cause"]) for e in b.errs]
    w.compare("failure burst")


@cocotb.test()
async def placement_write_errors(dut):
    """A failed placement write moves its QP to ERR with a host bus error, and a receive CQE of the
    message still in the responder when the failure is seen leaves with status 4. A WRITE without
    immediate only moves the QP. A failure that comes before the message's last packet is marked
    open. A failure of a QP that the command unit has moved since the write (an epoch note) moves
    nothing."""
    w = World(dut, stress=False)
    await start(dut, w)
    b = w.bench

    async def cycles(n):
        for _ in range(n):
            await FallingEdge(dut.clk)
            assert not b.errors, b.errors[:5]

    send_qp = w.add_qp(80, P.SvcRc, 3, 10)
    write_qp = w.add_qp(81, P.SvcRc, 3, 20)
    moved_qp = w.add_qp(82, P.SvcRc, 3, 30)
    w.post_recv(80, 2, length=4096)

    # The second SEND's CQE waits in the responder, behind the first, while its write fails. The
    # first one is already offered and keeps its status.
    b.cqe_hold = True
    w.push_all(send_qp.send(64))
    while len(b.writes) < len(w.expect["writes"]) or b.wr_done:
        await cycles(1)
    b.fail_writes = True
    before = len(w.expect["writes"])
    w.push_all(send_qp.send(700))
    failed = len(w.expect["writes"]) - before
    await cycles(400)
    b.fail_writes = False
    assert b.cqes == [], "a CQE left while the completion unit took none"
    w.expect["cqes"][-1].update(status=P.StLocProtErr, inv_valid=0)
    # Each failed write, one per physical segment, posts the error
    w.expect["errs"] += [dict(qpn=80, cause=P.ErrHostBus)] * failed
    b.cqe_hold = False
    await w.idle(dut)
    w.compare("failed SEND")

    # A WRITE without immediate has no CQE, only the error
    b.fail_writes = True
    before = len(w.expect["writes"])
    w.push_all(write_qp.write(w.write_target(300), WR_KEY, 300))
    failed = len(w.expect["writes"]) - before
    await cycles(400)
    b.fail_writes = False
    w.expect["errs"] += [dict(qpn=81, cause=P.ErrHostBus)] * failed
    await w.idle(dut)
    w.compare("failed WRITE")
    assert not any(e["msg_open"] for e in b.errs), "a failure of an ended message marked open"

    # The first packet's write of a two-packet SEND fails before its last packet comes, so the
    # error says the message is open. The CQE that its last packet brings has status 4.
    open_qp = w.add_qp(83, P.SvcRc, 3, 40)
    w.post_recv(83, 1, length=4096)
    first, last = open_qp.send(2048)
    seen = len(b.errs)
    b.fail_writes = True
    w.push(first)
    while len(b.errs) == seen:
        await cycles(1)
    await cycles(50)
    b.fail_writes = False
    assert all(e["qpn"] == 83 and e["msg_open"] for e in b.errs[seen:]), b.errs[seen:]
    failed = len(b.errs) - seen
    w.push(last)
    w.expect["cqes"][-1].update(status=P.StLocProtErr, inv_valid=0)
    w.expect["errs"] += [dict(qpn=83, cause=P.ErrHostBus)] * failed
    await w.idle(dut)
    w.compare("failed SEND cut before its last packet")

    # The QP's epoch moves between the write and its failure
    b.knobs.wr_done_latency = (300, 300)
    b.fail_writes = True
    w.push_all(moved_qp.write(w.write_target(200), WR_KEY, 200))
    written = len(w.expect["writes"])
    while len(b.writes) < written:
        await cycles(1)
    b.fail_writes = False
    await FallingEdge(dut.clk)
    dut.dbc_epoch_note_i.value = (82 << 8) | 1
    dut.dbc_epoch_note_valid_i.value = 1
    await FallingEdge(dut.clk)
    dut.dbc_epoch_note_valid_i.value = 0
    await cycles(400)
    await w.idle(dut)
    w.compare("QP moved before the failure")


@cocotb.test()
async def atomic_operand_slots(dut):
    """The intake keeps the operands of four atomics beside its RAM. With the read responder taking
    no request, twelve fetch-and-adds of one QP fill the later stages and four slots, the intake
    then takes no descriptor, and once the read responder takes requests again every atomic
    reaches it in order with its own VA and operands."""
    w = World(dut, stress=False)
    b = w.bench
    await start(dut, w)
    qpn, psn = 45, 500
    s = w.add_qp(qpn, P.SvcRc, 2, psn)
    count = 12
    b.rdr_hold = True
    for k in range(count):
        s.psn = psn + k
        op = P.OpCompareSwap if k % 3 == 0 else P.OpFetchAdd
        b.queue_packet(s._packet(op, b"", atomic_eth=dict(
            va=0x7100_0000 + 8 * k, rkey=RD_KEY, swap_add=0x1111_0000_0000_0000 + k,
            compare=0x2222_0000_0000_0000 + 3 * k)))
    for _ in range(1500):
        await FallingEdge(dut.clk)
    assert not b.errors, b.errors[:5]
    assert b.rdr_reqs == [], "a request went to the held read responder"
    assert b.desc_cur is not None and not bits(dut.rxp_rsp_desc_ready_o.value), \
        f"the intake took {b.accepted} atomics with every operand slot in use"
    assert b.accepted < count
    b.rdr_hold = False
    for _ in range(3000):
        await FallingEdge(dut.clk)
        if len(b.rdr_reqs) == count:
            break
    assert len(b.rdr_reqs) == count, f"{len(b.rdr_reqs)} of {count} atomics reached the read responder"
    for k, req in enumerate(b.rdr_reqs):
        want = dict(psn=psn + k, va=0x7100_0000 + 8 * k, swap_add=0x1111_0000_0000_0000 + k,
                    compare=0x2222_0000_0000_0000 + 3 * k)
        seen = dict(psn=req["psn"], va=req["atomic_eth"]["va"], swap_add=req["atomic_eth"]["swap_add"],
                    compare=req["atomic_eth"]["compare"])
        assert seen == want, f"atomic {k}: {seen} expected {want}"


def test_rsp():
    from runner import RTL, read_filelist, run

    run(
        toplevel="cps_rsp",
        sources=read_filelist("rsp/rsp.f") + [RTL / "chk" / "cps_rsp_chk.sv", RTL / "chk" / "cps_rsp_place_chk.sv",
                                              RTL / "chk" / "cps_rsp_hold_chk.sv"],
        test_module="test_rsp",
        test_dir=HERE,
        build_name="cps_rsp",
    )
