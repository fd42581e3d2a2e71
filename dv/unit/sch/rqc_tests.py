"""Requester completion: ACKs and every NAK code, drops across the wrap, rewinds, RNR waits,
timeouts on a short tick, retry exhaustion, scheduler completions and the sustained ACK rate.
Expected values come from rqc_ref.py, written from the interface specification."""

import random
import sys
from collections import defaultdict, deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))

from rqc_ref import (  # noqa: E402
    ACK, CNT_ACK_DROPS, CNT_REWINDS, CNT_RNR_WAITS, CNT_TIMEOUTS, ERR, ERR_LOCAL_LEN,
    ERR_LOCAL_PROT, ERR_RETRY_EXC, KIND_ACK, KIND_NAK, KIND_TIMEOUT, NAK, RDAT, RNR, RNR_TICKS,
    RTS, ST_BAD_RESP, ST_LOC_LEN, ST_LOC_PROT, ST_RETRY_EXC, UC, RefQp, Wqe, before, expiry_pack,
    timeout_ticks,
    ERR_REMOTE_NAK, ST_REM_ACCESS, ST_REM_INV, ST_REM_OP, ERR_LOCAL_OP, ST_LOC_QP_OP,
)
from sch_env import (  # noqa: E402
    CMP_SWAP, COMMON, CPL, CTX_REQ, CTX_RSP, FETCH_ADD, P, QPC, READ, REC, REQ, RETIRE, SEND, WRITE,
)

DESC = P.struct("rx_desc_t")
CQE_REQ = P.struct("cqe_req_t")
ERR_REQ = P.struct("qp_err_req_t")
NOTE = P.struct("sch_sent_note_t")
EPOCH = P.struct("epoch_note_t")
CFG = P.struct("cfg_t")
STOP = P.struct("sch_retire_stop_t")
MTT_REQ = P.struct("mtt_req_t")
MTT_RSP = P.struct("mtt_rsp_t")
WR_REQ = P.struct("dma_wr_req_t")
WR_BEAT = P.struct("dma_wr_beat_t")
OP_READ_FIRST, OP_READ_MIDDLE, OP_READ_LAST, OP_READ_ONLY, OP_ATOMIC_ACK = 0x0D, 0x0E, 0x0F, 0x10, 0x12
OP_LOCK, OP_WRITE_UNLOCK, OP_UNLOCK = 0, 1, 2
M = (1 << 24) - 1
PORTS = [("rqc_ctx_req", "ctx_rqc_rsp"), ("rqc_ctx_lane1_req", "ctx_rqc_lane1_rsp")]
CHECKED_REQ = ("una_psn", "sq_ci", "retry_left", "rnr_retry_left", "rnr_wait", "implicit_nak")


class CtxPort:
    """One context client, with the hit timing of the cache's port: a lock answers seven cycles
    after it is taken, a write-unlock is taken two cycles after it is offered."""

    def __init__(self, env, index, lock_latency):
        self.env, self.index = env, index
        self.req_name, self.rsp_name = PORTS[index]
        self.lock_latency = lock_latency
        self.busy_until = None
        self.offered = 0
        self.held = None
        self.held_since = None
        self.rsp = None

    def drive(self, cycle):
        env = self.env
        valid = env.get(f"{self.req_name}_valid_o")
        ready = 0
        if self.busy_until is None and valid:
            op = CTX_REQ.unpack(env.get(f"{self.req_name}_o"))["op"]
            ready = int(op != OP_WRITE_UNLOCK or self.offered >= 2)
        env.drive(f"{self.req_name}_ready_i", ready)
        if self.rsp is not None and self.busy_until == cycle:
            env.drive(f"{self.rsp_name}_valid_i", 1)
            env.drive(f"{self.rsp_name}_i", self.rsp)
        else:
            env.drive(f"{self.rsp_name}_valid_i", 0)

    def sample(self, cycle):
        env = self.env
        if self.busy_until == cycle:
            self.busy_until, self.rsp = None, None
            return
        valid = env.get(f"{self.req_name}_valid_o")
        if not valid or self.busy_until is not None:
            self.offered = 0
            return
        self.offered += 1
        if not env.cache.get(f"{self.req_name}_ready_i"):
            return
        self.offered = 0
        r = CTX_REQ.unpack(env.get(f"{self.req_name}_o"))
        qp = env.ctx.get(r["num"])
        rsp = dict(status=0, line=r["num"] % 200, rdata=0)
        latency = 1
        if r["op"] == OP_LOCK:
            env.check(self.held is None, f"port {self.index} locks twice")
            if qp is None:
                rsp["status"] = 2
            else:
                env.check(all(p.held != r["num"] for p in env.ports), f"QP {r['num']} locked twice")
                self.held = r["num"]
                self.held_since = cycle
                rsp["rdata"] = QPC.pack(common=qp["common"], req=qp["req"])
                latency = self.lock_latency
        else:
            env.check(self.held == r["num"] and r["line"] == r["num"] % 200,
                      f"port {self.index} releases QP {r['num']} it does not hold")
            self.held = None
            env.holds.append(cycle - self.held_since)
            if r["op"] == OP_WRITE_UNLOCK:
                env.check(r["wr_banks"] & 0b110 == 0b010, f"write banks {r['wr_banks']:b}")
                qp["req"] = REQ.unpack((r["wdata"] >> 256) & ((1 << 256) - 1))
                if r["wr_banks"] & 1:
                    qp["common"] = COMMON.unpack(r["wdata"] & ((1 << 256) - 1))
            elif r["op"] != OP_UNLOCK:
                env.check(False, f"context op {r['op']}")
        self.rsp = CTX_RSP.pack(**rsp)
        self.busy_until = cycle + latency


class RqcEnv:
    def __init__(self, dut, seed=1, tick=0xFFFF, lead=400, lock_latency=7, rec_latency=3,
                 ready=(0.8, 0.6, 0.5), wr_latency=(20, 60)):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.cache = {}
        self.errors = []
        self.ctx = {}           # QPN -> context banks as dicts
        self.model = {}         # QPN -> RefQp
        self.sch_wqes = {}      # QPN -> the scheduler's WQE list
        self.live = {}          # act_idx -> QPN
        self.ports = [CtxPort(self, i, lock_latency) for i in range(2)]
        self.holds = []         # cycles from each lock to its release
        self.descs = deque()
        self.cpl_in = deque()
        self.notes = deque()
        self.pulses = deque()   # (cycle, act_idx, QPN) of entries admitted with a held NAK
        self.rec_out = deque()
        self.rec_latency = rec_latency
        self.retire_ready, self.cqe_ready, self.err_ready = ready
        self.next_psn = 0
        self.retx = 0
        self.retx_end = 0
        self.resume = 0
        self.tick_cfg = (tick, lead)
        self.out = defaultdict(lambda: defaultdict(list))   # QPN -> kind -> list
        self.counts = defaultdict(int)
        self.freed = []
        self.ack_cycles = []
        self.err_seen = False
        # Receive buffer words, translation answers in flight, host writes
        self.rxbuf = {}
        self.rd_pipe = deque()
        self.next_word = 0
        self.keys = {}
        self.mtt_busy = None
        self.wr_open = deque()
        self.host = {}
        self.exp_host = {}
        self.write_done_cycle = {}
        self.stop_word = 0
        self.cqe_cycle = {}
        # DMA write answers, in request order, and the host addresses whose writes fail
        self.wr_answers = deque()
        self.wr_latency = wr_latency
        self.answer_cycles = []
        self.fail_addrs = set()

    def drive(self, name, value):
        if self.cache.get(name) != value:
            getattr(self.dut, name).value = value
            self.cache[name] = value

    def get(self, name):
        return int(getattr(self.dut, name).value)

    def check(self, cond, msg):
        if not cond:
            self.errors.append(f"cycle {self.cycle}: {msg}")

    def add_qp(self, qp):
        self.model[qp.qpn] = qp
        self.ctx[qp.qpn] = dict(common=dict(qp.common), req=dict(qp.req))
        self.sch_wqes[qp.qpn] = deque(qp.wqes)
        self.live[qp.req["act_idx"]] = qp.qpn
        qp.wqes = deque(qp.wqes)
        for key, (base, size, phys) in qp.keys.items():
            self.keys[key] = (base, size, phys, qp.common["pd"])
        return qp

    # --- stimulus with its prediction
    def respond(self, qpn, psn, syndrome, pkt, now=0, opcode=0x11):
        self.descs.append(DESC.pack(qpn=qpn, pkt=pkt, bth=dict(opcode=opcode, psn=psn),
                                    aeth=dict(syndrome=syndrome, msn=7)))
        if opcode == 0x11:
            self.expect(qpn, self.model[qpn].response(syndrome, psn, now))

    def read_resp(self, qpn, psn, opcode, pkt, payload=b"", orig=0, now=0, pay_off=None, fail_at=None):
        """A READ response or atomic ACK, its payload put in the receive buffer. With fail_at the
        host fails the write that starts at that physical address."""
        if fail_at is not None:
            self.fail_addrs.add(fail_at)
        pay_off = (24 + 3 * pkt) % 64 if pay_off is None else pay_off
        word = self.next_word
        self.next_word = (word + 1 + (pay_off + len(payload)) // 64 + 1) % 256
        for i, byte in enumerate(payload):
            w, b = (word + (pay_off + i) // 64) % 256, (pay_off + i) % 64
            self.rxbuf[w] = (self.rxbuf.get(w, 0) & ~(0xFF << 8 * b)) | byte << 8 * b
        self.descs.append(DESC.pack(qpn=qpn, pkt=pkt, word=word, pay_off=pay_off,
                                    pay_len=len(payload), bth=dict(opcode=opcode, psn=psn),
                                    aeth=dict(syndrome=ack(), msn=7), atomic_orig=orig))
        atomic = opcode == OP_ATOMIC_ACK
        last = opcode in (OP_READ_LAST, OP_READ_ONLY, OP_ATOMIC_ACK)
        self.expect(qpn, self.model[qpn].read_response(psn, atomic, last, payload, orig, now,
                                                       write_fails=fail_at is not None))

    def complete(self, qpn, sq_idx, opcode, signaled, length, status=0, early=0):
        self.cpl_in.append(CPL.pack(qpn=qpn, sq_idx=sq_idx, opcode=opcode, signaled=signaled,
                                    byte_len=length, status=status, early=early))
        self.expect(qpn, self.model[qpn].completion(sq_idx, opcode, signaled, length, status))

    def expect(self, qpn, outcome):
        exp = self.out[qpn]
        if outcome.retire:
            exp["exp_retire"].append(outcome.retire)
        exp["exp_retire"] += outcome.retires
        for addr, data in outcome.writes:
            for i, byte in enumerate(data):
                self.exp_host[addr + i] = byte
        exp["exp_cqe"] += outcome.cqes
        if outcome.err is not None:
            exp["exp_err"].append(outcome.err)
        if outcome.note:
            exp["exp_note"].append(outcome.note)
        if outcome.wake:
            exp["exp_wake"].append(qpn)
        for bit, n in outcome.counts.items():
            self.counts[("exp", bit)] += n

    # --- cycle loop
    async def run(self):
        self.drive("dbc_cfg_i", CFG.pack(timer_tick=self.tick_cfg[0], recovery_lead=self.tick_cfg[1]))
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            self.drive_inputs()
            await ReadOnly()
            self.sample()

    def drive_inputs(self):
        self.drive("rxp_rqc_desc_valid_i", int(bool(self.descs)))
        if self.descs:
            self.drive("rxp_rqc_desc_i", self.descs[0])
        self.drive("sch_rqc_cpl_valid_i", int(bool(self.cpl_in)))
        if self.cpl_in:
            self.drive("sch_rqc_cpl_i", self.cpl_in[0])
        note = self.notes and self.notes[0][0] <= self.cycle
        self.drive("sch_rqc_sent_valid_i", int(bool(note)))
        if note:
            word = self.notes.popleft()[1]
            self.drive("sch_rqc_sent_i", word)
            # A send clears the entry's landed rewind
            owner = self.live.get(NOTE.unpack(word)["act_idx"])
            if owner is not None:
                self.model[owner].landed = False
        pulse = self.pulses and self.pulses[0][0] <= self.cycle
        self.drive("sch_rqc_nak_valid_i", int(bool(pulse)))
        if pulse:
            _, act_idx, qpn = self.pulses.popleft()
            self.drive("sch_rqc_nak_idx_i", act_idx)
            self.drive("sch_rqc_nak_qpn_i", qpn)
        for port in self.ports:
            port.drive(self.cycle)
        self.drive("rqc_sch_retire_ready_i", int(self.rng.random() < self.retire_ready))
        rec = self.rec_out and self.rec_out[0][0] <= self.cycle
        self.drive("sch_rqc_rec_valid_i", int(bool(rec)))
        if rec:
            self.drive("sch_rqc_rec_i", self.rec_out[0][1])
        self.drive("sch_rqc_next_psn_i", self.next_psn)
        self.drive("sch_rqc_retx_i", self.retx)
        self.drive("sch_rqc_retx_end_i", self.retx_end)
        self.drive("sch_rqc_resume_i", self.resume)
        self.drive("rqc_cqe_req_ready_i", int(self.rng.random() < self.cqe_ready))
        self.drive("rqc_dbc_err_ready_i", int(self.rng.random() < self.err_ready))
        self.drive("rqc_rxp_rd_ready_i", 1)
        self.drive("sch_rqc_stop_i", self.stop_word)
        if self.rd_pipe and self.rd_pipe[0][0] == self.cycle:
            self.drive("rxp_rqc_rd_data_i", self.rxbuf.get(self.rd_pipe.popleft()[1], 0))
        self.drive("rqc_mtt_req_ready_i", int(self.mtt_busy is None))
        rsp = self.mtt_busy is not None and self.mtt_busy[0] <= self.cycle
        self.drive("mtt_rqc_rsp_valid_i", int(rsp))
        if rsp:
            self.drive("mtt_rqc_rsp_i", self.mtt_busy[1])
        self.drive("rqc_dma_wr_req_ready_i", int(self.rng.random() < 0.7))
        self.drive("rqc_dma_wr_beat_ready_i", int(self.rng.random() < 0.8))
        answer = self.wr_answers and self.wr_answers[0][0] <= self.cycle
        self.drive("dma_rqc_wr_done_i", int(bool(answer)))
        if answer:
            _, cookie, error = self.wr_answers.popleft()
            self.answer_cycles.append(self.cycle)
            self.drive("dma_rqc_wr_done_cookie_i", cookie)
            self.drive("dma_rqc_wr_done_error_i", error)

    def sample(self):
        g = self.get
        if self.descs and g("rxp_rqc_desc_ready_o"):
            self.descs.popleft()
            self.ack_cycles.append(self.cycle)
        if self.cpl_in and g("sch_rqc_cpl_ready_o"):
            self.cpl_in.popleft()
        # The scheduler answers the PSN index a cycle later
        owner = self.live.get(g("rqc_sch_psn_idx_o"))
        self.next_psn = self.model[owner].live_next if owner is not None else 0
        self.retx = self.model[owner].retx if owner is not None else 0
        self.retx_end = self.model[owner].retx_end if owner is not None else 0
        self.resume = self.model[owner].resume if owner is not None else 0
        err_valid = g("rqc_dbc_err_valid_o")
        if err_valid and not self.err_seen:
            # The command unit takes the QP's lock for the error, so it must be free when offered
            # (a lock taken in the same cycle comes after)
            e = ERR_REQ.unpack(g("rqc_dbc_err_o"))
            self.check(all(p.held != e["qpn"] for p in self.ports), "error offered under the lock")
        if self.cache.get("rqc_dbc_err_ready_i") and err_valid:
            e = ERR_REQ.unpack(g("rqc_dbc_err_o"))
            self.out[e["qpn"]]["err"].append(e["cause"])
        self.err_seen = err_valid and not self.cache.get("rqc_dbc_err_ready_i")
        for port in self.ports:
            port.sample(self.cycle)
        if self.cache.get("rqc_sch_retire_ready_i") and g("rqc_sch_retire_valid_o"):
            self.retire(RETIRE.unpack(g("rqc_sch_retire_o")))
        if self.rec_out and self.rec_out[0][0] <= self.cycle and g("sch_rqc_rec_ready_o"):
            self.rec_out.popleft()
        if self.cache.get("rqc_cqe_req_ready_i") and g("rqc_cqe_req_valid_o"):
            c = CQE_REQ.unpack(g("rqc_cqe_req_o"))
            self.cqe_cycle[(c["qpn"], c["wqe_idx"])] = self.cycle
            self.out[c["qpn"]]["cqe"].append({k: c[k] for k in ("cqn", "qpn", "wqe_idx", "opcode",
                                                               "status", "byte_len")})
        if g("rqc_sch_wake_valid_o"):
            self.out[g("rqc_sch_wake_qpn_o")]["wake"].append(
                (g("rqc_sch_wake_held_o"), g("rqc_sch_wake_idx_o")))
        if g("rqc_epoch_note_valid_o"):
            n = EPOCH.unpack(g("rqc_epoch_note_o"))
            self.out[n["qpn"]]["note"].append((n["qpn"], n["epoch"]))
        if g("rqc_rxp_free_valid_o"):
            self.freed.append(g("rqc_rxp_free_pkt_o"))
        if g("rqc_rxp_rd_valid_o"):
            word = g("rqc_rxp_rd_o")
            self.rd_pipe.append((self.cycle + 2, word))
        if self.mtt_busy is not None and self.mtt_busy[0] <= self.cycle and g("mtt_rqc_rsp_ready_o"):
            self.mtt_busy = None
        elif self.mtt_busy is None and g("rqc_mtt_req_valid_o"):
            self.mtt_busy = (self.cycle + 3, self.translate(MTT_REQ.unpack(g("rqc_mtt_req_o"))))
        if self.cache.get("rqc_dma_wr_req_ready_i") and g("rqc_dma_wr_req_valid_o"):
            self.wr_open.append(dict(WR_REQ.unpack(g("rqc_dma_wr_req_o")), beats=[]))
        if self.cache.get("rqc_dma_wr_beat_ready_i") and g("rqc_dma_wr_beat_valid_o"):
            self.beat(WR_BEAT.unpack(g("rqc_dma_wr_beat_o")))
        inc = g("rqc_cnt_inc_o")
        for bit in (CNT_ACK_DROPS, CNT_TIMEOUTS, CNT_REWINDS, CNT_RNR_WAITS):
            self.counts[("got", bit)] += (inc >> bit) & 1

    def translate(self, req):
        """The translation unit's answer: one segment, or a failure for a key out of bounds."""
        key = self.keys.get(req["key"])
        va, size = req["va"], req["len"]
        self.check(req["need"] == dict(local_write=1, remote_write=0, remote_read=0, remote_atomic=0)
                   and req["remote"] == 0, f"translation asks {req}")
        if key is None or req["pd"] != key[3] or not (key[0] <= va and va + size <= key[0] + key[1]):
            return MTT_RSP.pack(status=5)
        return MTT_RSP.pack(status=0, seg0_addr=key[2] + va - key[0], seg0_len=size)

    def beat(self, b):
        if not self.wr_open:
            self.check(False, "write beat before its request")
            return
        w = self.wr_open[0]
        w["beats"].append(b["data"])
        need = (w["src_off"] + w["len"] + 63) // 64
        if len(w["beats"]) < need:
            self.check(not b["last"], f"early last beat {w}")
            return
        self.check(b["last"], f"missing last beat {w}")
        self.wr_open.popleft()
        raw = b"".join(d.to_bytes(64, "little") for d in w["beats"])
        failed = w["addr"] in self.fail_addrs
        # The B response comes back 20 to 60 cycles later unless told otherwise, in order
        after = self.wr_answers[-1][0] + 1 if self.wr_answers else 0
        self.wr_answers.append((max(after, self.cycle + self.rng.randrange(*self.wr_latency)), w["cookie"],
                                int(failed)))
        if failed:
            return
        for i in range(w["len"]):
            self.host[w["addr"] + i] = raw[w["src_off"] + i]
            self.write_done_cycle[w["addr"] + i] = self.cycle

    def retire(self, r):
        """The scheduler's answer, from the retire rules of the contract."""
        qpn = r["qpn"]
        self.check(any(p.held == qpn for p in self.ports), f"retire for QP {qpn} without its lock")
        got = dict(kind=r["kind"], psn=r["psn"], rewind=r["rewind"], epoch=r["epoch"], park=r["park"],
                   wake_tick=r["wake_tick"], code=r["code"], act_idx=r["act_idx"], cycle=self.cycle,
                   peek=r["peek"], answer=r["answer"], exhausted=r["exhausted"], ahead=r["ahead"])
        self.out[qpn]["retire"].append(got)
        wqes = self.sch_wqes[qpn]
        # An ACK, or a NAK other than a sequence error, neither rewinds nor parks the QP
        if r["kind"] == 0 or (r["kind"] == 1 and r["code"] != 0):
            self.check(not r["rewind"] and not r["park"], f"retire {r} rewinds or parks")
        recs = []
        p = r["psn"]
        if r["kind"] != KIND_TIMEOUT:
            nak = r["kind"] != KIND_ACK
            while wqes:
                last = wqes[0].last_psn
                if not (((p - last) & M) < (1 << 23) and not (nak and last == p)):
                    break
                if wqes[0].opcode in RDAT and not r["answer"]:
                    break
                w = wqes.popleft()
                recs.append(dict(qpn=qpn, sq_idx=w.idx, opcode=w.opcode, signaled=w.signaled,
                                 byte_len=w.length))
            head = wqes[0] if wqes else None
            gap = head is not None and head.opcode in RDAT and before(head.first_psn, p)
            if r["kind"] == KIND_NAK and not r["rewind"] and wqes and not (gap and not r["exhausted"]):
                w = wqes.popleft()
                recs.append(dict(qpn=qpn, sq_idx=w.idx, opcode=w.opcode, signaled=w.signaled,
                                 byte_len=w.length, failed=1))
        # Where the walk stopped, and where a rewind goes
        head = wqes[0] if wqes else None
        is_open = head is not None and head.opcode in RDAT
        gap = is_open and r["kind"] != KIND_TIMEOUT and before(head.first_psn, p) or \
            is_open and r["kind"] == KIND_TIMEOUT and before(head.first_psn, p)
        rewind_psn = p
        if gap:
            rewind_psn = head.first_psn if before(r["resume_psn"], head.first_psn) else r["resume_psn"]
        stop = dict(rdat=int(is_open), implicit=int(bool(r["rewind"] and gap)),
                    rewind_psn=rewind_psn)
        if head is not None:
            resume = head.first_psn if before(r["resume_psn"], head.first_psn) else r["resume_psn"]
            if r["peek"]:
                beyond = not before(p, resume)
            elif r["kind"] == KIND_ACK:
                beyond = not before(p, head.first_psn)
            else:
                beyond = before(head.first_psn, p)
            stop.update(first_psn=head.first_psn, last_psn=head.last_psn, resume_psn=resume,
                        gap=int(is_open and beyond))
            if r["peek"] and is_open:
                stop.update(opcode=head.opcode, laddr=head.laddr, lkey=head.lkey, length=head.length)
        self.stop_word = STOP.pack(**stop)
        if not recs:
            recs.append(dict(qpn=qpn, empty=1))
        for i, rec in enumerate(recs):
            self.rec_out.append((self.cycle + self.rec_latency + i,
                                 REC.pack(last=int(i == len(recs) - 1), **rec)))

    # --- results
    def compare(self):
        for qpn, o in self.out.items():
            got = [{k: r[k] for k in e} for r, e in zip(o["retire"], o["exp_retire"])]
            assert got == o["exp_retire"] and len(o["retire"]) == len(o["exp_retire"]), \
                f"QP {qpn} retires {o['retire']} expected {o['exp_retire']}"
            assert o["cqe"] == o["exp_cqe"], f"QP {qpn} CQEs {o['cqe']} expected {o['exp_cqe']}"
            assert o["err"] == o["exp_err"], f"QP {qpn} errors {o['err']} expected {o['exp_err']}"
            assert o["note"] == o["exp_note"], f"QP {qpn} notes {o['note']} expected {o['exp_note']}"
            assert len(o["wake"]) == len(o["exp_wake"]), \
                f"QP {qpn} wakes {o['wake']} expected {len(o['exp_wake'])}"
        for bit in (CNT_ACK_DROPS, CNT_TIMEOUTS, CNT_REWINDS, CNT_RNR_WAITS):
            assert self.counts[("got", bit)] == self.counts[("exp", bit)], \
                f"counter {bit}: {self.counts[('got', bit)]} expected {self.counts[('exp', bit)]}"
        for qpn, qp in self.model.items():
            got = self.ctx[qpn]
            for key in CHECKED_REQ:
                assert got["req"][key] == qp.req[key], \
                    f"QP {qpn} {key} {got['req'][key]:#x} expected {qp.req[key]:#x}"
            assert got["common"]["epoch"] == qp.common["epoch"], f"QP {qpn} epoch"
        assert self.host == self.exp_host, \
            f"host writes {sorted(self.host.items())[:8]} expected {sorted(self.exp_host.items())[:8]}"


async def start(dut, **kw):
    cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start())
    for name in ("rxp_rqc_desc_valid_i", "sch_rqc_cpl_valid_i", "ctx_rqc_rsp_valid_i",
                 "ctx_rqc_lane1_rsp_valid_i", "sch_rqc_rec_valid_i", "rqc_ctx_req_ready_i",
                 "rqc_ctx_lane1_req_ready_i", "rqc_sch_retire_ready_i", "rqc_cqe_req_ready_i",
                 "rqc_dbc_err_ready_i", "sch_rqc_sent_valid_i", "dma_rqc_wr_done_i",
                 "dma_rqc_wr_done_error_i", "dma_rqc_wr_done_cookie_i", "txb_rqc_err_valid_i",
                 "rqc_dma_wr_req_ready_i", "rqc_dma_wr_beat_ready_i", "rqc_mtt_req_ready_i",
                 "mtt_rqc_rsp_valid_i", "rqc_rxp_rd_ready_i", "sch_rqc_nak_valid_i"):
        getattr(dut, name).value = 0
    dut.dbc_cfg_i.value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    for name in ("rxp_rqc_desc_ready_o", "rqc_ctx_req_valid_o", "rqc_ctx_lane1_req_valid_o",
                 "rqc_sch_retire_valid_o", "sch_rqc_rec_ready_o", "sch_rqc_cpl_ready_o",
                 "rqc_cqe_req_valid_o", "rqc_dbc_err_valid_o", "rqc_rxp_free_valid_o"):
        assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    env = RqcEnv(dut, **kw)
    dut.dbc_cfg_i.value = CFG.pack(timer_tick=env.tick_cfg[0], recovery_lead=env.tick_cfg[1])
    dut.rst_n.value = 1
    cocotb.start_soon(env.run())
    return env


def busy(env):
    return (env.descs or env.cpl_in or env.pulses or env.rec_out or any(p.held is not None or p.busy_until
                                                          for p in env.ports)
            or env.wr_answers or int(env.dut.rqc_cqe_req_valid_o.value)
            or int(env.dut.rqc_dbc_err_valid_o.value))


async def wait_idle(env, limit=5000):
    quiet = 0
    for _ in range(limit):
        await RisingEdge(env.dut.clk)
        assert not env.errors, "\n".join(env.errors[:10])
        quiet = 0 if busy(env) else quiet + 1
        if quiet == 30:
            return
    raise AssertionError("watchdog: requester completion did not go idle")


def ack(code=0x1F):
    return ACK << 5 | code


def payload(n, seed):
    rng = random.Random(seed)
    return bytes(rng.randrange(256) for _ in range(n))


K1, K2 = 0x1234_5601, 0x0BAD_0002


@cocotb.test()
async def read_responses(dut):
    """READ responses placed at their offsets, an atomic ACK's original value, implicit NAKs for a
    skipped READ response and for an ACK beyond an atomic, taken once per gap, a READ response
    longer than its WQE, an L_Key that fails, and a NAK beyond an unanswered READ."""
    env = await start(dut, lock_latency=9, rec_latency=4)
    keys = {K1: (0x10000, 0x30000, 0x8000_0000)}
    env.add_qp(RefQp(70, 4, una=0x100, nxt=0x107, mtu=1, keys=keys, wqes=[
        Wqe(0, SEND, 1, 40, 0x100),
        Wqe(1, READ, 0, 600, 0x103, laddr=0x10000, lkey=K1),
        Wqe(2, FETCH_ADD, 1, 8, 0x104, laddr=0x20008, lkey=K1),
        Wqe(3, WRITE, 1, 10, 0x105),
        Wqe(4, READ, 1, 256, 0x106, laddr=0x30000, lkey=K1)]))
    first, middle, last = payload(256, 1), payload(256, 2), payload(88, 3)
    env.respond(70, 0x100, ack(), pkt=1)
    env.read_resp(70, 0x101, OP_READ_FIRST, pkt=2, payload=first)
    env.read_resp(70, 0x103, OP_READ_LAST, pkt=3, payload=last)       # skips 0x102
    env.read_resp(70, 0x103, OP_READ_LAST, pkt=4, payload=last)       # the same gap again
    env.read_resp(70, 0x102, OP_READ_MIDDLE, pkt=5, payload=middle)
    env.read_resp(70, 0x103, OP_READ_LAST, pkt=6, payload=last)
    env.respond(70, 0x105, ack(), pkt=7)                              # beyond the atomic
    env.read_resp(70, 0x104, OP_ATOMIC_ACK, pkt=8, orig=0x1122_3344_5566_7788)
    env.read_resp(70, 0x105, OP_READ_ONLY, pkt=9, payload=b"x")       # PSN of the WRITE
    env.respond(70, 0x105, ack(), pkt=10)
    env.read_resp(70, 0x106, OP_READ_ONLY, pkt=11, payload=payload(300, 4))  # too long

    env.add_qp(RefQp(71, 5, una=0x50, nxt=0x51, mtu=2, keys=keys, wqes=[
        Wqe(9, READ, 0, 100, 0x50, laddr=0x10000, lkey=K2)]))
    env.read_resp(71, 0x50, OP_READ_ONLY, pkt=12, payload=payload(100, 5))

    env.add_qp(RefQp(72, 6, una=0xFFFFFF, nxt=0x3, mtu=1, keys=keys, wqes=[
        Wqe(0, READ, 1, 512, 0x0, laddr=0x12000, lkey=K1),
        Wqe(1, SEND, 1, 8, 0x1),
        Wqe(2, CMP_SWAP, 1, 8, 0x2, laddr=0x13000, lkey=K1)]))
    env.respond(72, 0x1, NAK << 5 | 2, pkt=13)                        # remote access beyond READ
    env.respond(72, 0x1, NAK << 5, pkt=14)                            # sequence error beyond it
    env.read_resp(72, 0xFFFFFF, OP_READ_FIRST, pkt=15, payload=payload(256, 6))
    env.read_resp(72, 0x0, OP_READ_LAST, pkt=16, payload=payload(256, 7))
    env.respond(72, 0x1, ack(), pkt=17)
    env.read_resp(72, 0x2, OP_ATOMIC_ACK, pkt=18, orig=5)
    env.add_qp(RefQp(73, 7, una=0x300, nxt=0x302, mtu=1, retry=0, keys=keys, wqes=[
        Wqe(4, READ, 0, 100, 0x300, laddr=0x14000, lkey=K1),
        Wqe(5, SEND, 1, 8, 0x301)]))
    env.respond(73, 0x301, NAK << 5, pkt=19)                          # no retries left

    # Retries spent before: an ACK beyond an unanswered READ at una_psn makes no progress and
    # reloads nothing, and an error NAK for the same gap is dropped
    spent = RefQp(74, 8, una=0x400, nxt=0x404, mtu=1, retry=5, keys=keys, wqes=[
        Wqe(0, READ, 1, 512, 0x401, laddr=0x15000, lkey=K1),
        Wqe(1, SEND, 1, 8, 0x402),
        Wqe(2, READ, 1, 100, 0x403, laddr=0x16000, lkey=K1)])
    spent.req["retry_left"] = 2
    env.add_qp(spent)
    env.respond(74, 0x402, ack(), pkt=20)
    env.respond(74, 0x402, NAK << 5 | 3, pkt=21)
    await wait_idle(env, limit=20000)
    env.compare()
    assert env.out[73]["err"] == [ERR_RETRY_EXC]
    assert [(c["wqe_idx"], c["status"]) for c in env.out[73]["cqe"]] == [(4, ST_RETRY_EXC)]
    assert sorted(env.freed) == list(range(1, 22)), env.freed
    assert not env.out[74]["err"] and spent.req["retry_left"] == 2
    assert env.out[70]["err"] == [ERR_LOCAL_LEN] and env.out[71]["err"] == [ERR_LOCAL_PROT]
    assert not env.out[72]["err"]
    assert [c["wqe_idx"] for c in env.out[72]["cqe"]] == [0, 1, 2]
    # Every CQE of a READ or atomic comes after the writes of its data
    for qpn, idx, base, size in ((70, 2, 0x8001_0008, 8), (72, 0, 0x8000_2000, 512),
                                 (72, 2, 0x8000_3000, 8)):
        done = max(env.write_done_cycle[base + i] for i in range(size))
        assert env.cqe_cycle[(qpn, idx)] > done, (qpn, idx)
    got = {bit: env.counts[("got", bit)] for bit in (CNT_ACK_DROPS, CNT_REWINDS)}
    assert got[CNT_REWINDS] >= 3 and got[CNT_ACK_DROPS] >= 2, got


@cocotb.test()
async def read_response_lengths(dut):
    """First and Middle READ responses that are not one MTU, and Last and Only responses that do
    not end the READ exactly, complete the READ with status 7 and write nothing of the packet. A
    response at the wrong position is dropped and changes nothing, and one behind an unacknowledged
    SEND moves una_psn past the SEND that its walk retired."""
    env = await start(dut, lock_latency=9, rec_latency=4)
    keys = {K1: (0x40000, 0x40000, 0x9000_0000)}

    def read_qp(qpn, act_idx, una, length, base, before_send=False):
        wqes = []
        first = una
        if before_send:
            wqes.append(Wqe(0, SEND, 1, 16, una))
            first = (una + 1) & M
        packets = max(1, (length + 255) // 256)
        wqes.append(Wqe(len(wqes), READ, 0, length, (first + packets - 1) & M, laddr=base, lkey=K1))
        return env.add_qp(RefQp(qpn, act_idx, una=una, nxt=(first + packets) & M, mtu=1, keys=keys,
                                wqes=wqes))

    read_qp(75, 10, 0x200, 600, 0x40000, before_send=True)
    env.read_resp(75, 0x201, OP_READ_FIRST, pkt=1, payload=payload(200, 1))      # short First
    read_qp(76, 11, 0x300, 600, 0x41000)
    env.read_resp(76, 0x300, OP_READ_FIRST, pkt=2, payload=payload(256, 2))
    env.read_resp(76, 0x301, OP_READ_MIDDLE, pkt=3, payload=payload(320, 3))     # long Middle
    read_qp(77, 12, 0x400, 600, 0x42000)
    env.read_resp(77, 0x400, OP_READ_FIRST, pkt=4, payload=payload(256, 4))
    env.read_resp(77, 0x401, OP_READ_MIDDLE, pkt=5, payload=payload(256, 5))
    env.read_resp(77, 0x402, OP_READ_LAST, pkt=6, payload=payload(80, 6))        # short Last
    read_qp(78, 13, 0x500, 600, 0x43000)
    env.read_resp(78, 0x500, OP_READ_FIRST, pkt=7, payload=payload(256, 7))
    env.read_resp(78, 0x501, OP_READ_MIDDLE, pkt=8, payload=payload(256, 8))
    env.read_resp(78, 0x502, OP_READ_LAST, pkt=9, payload=payload(96, 9))        # long Last
    read_qp(79, 14, 0x600, 100, 0x44000)
    env.read_resp(79, 0x600, OP_READ_ONLY, pkt=10, payload=payload(99, 10))     # short Only
    read_qp(80, 15, 0x700, 512, 0x45000)
    env.read_resp(80, 0x700, OP_READ_FIRST, pkt=11, payload=payload(256, 11))
    env.read_resp(80, 0x701, OP_READ_LAST, pkt=12, payload=payload(256, 12))    # exact
    read_qp(81, 16, 0x800, 600, 0x46000)
    env.read_resp(81, 0x800, OP_READ_LAST, pkt=13, payload=payload(88, 13))     # wrong position
    read_qp(82, 17, 0x900, 600, 0x47000, before_send=True)
    env.read_resp(82, 0x901, OP_READ_LAST, pkt=14, payload=payload(88, 14))     # behind the SEND
    await wait_idle(env, limit=20000)
    assert env.ctx[82]["req"]["una_psn"] == 0x901 and env.ctx[82]["req"]["sq_ci"] == 1
    env.read_resp(82, 0x901, OP_READ_FIRST, pkt=15, payload=payload(256, 15))
    env.read_resp(82, 0x902, OP_READ_MIDDLE, pkt=16, payload=payload(256, 16))
    env.read_resp(82, 0x903, OP_READ_LAST, pkt=17, payload=payload(88, 17))
    await wait_idle(env, limit=20000)
    env.compare()

    statuses = {qpn: [(c["wqe_idx"], c["status"]) for c in env.out[qpn]["cqe"]]
                for qpn in range(75, 83)}
    assert statuses[75] == [(0, 0), (1, ST_BAD_RESP)], statuses
    for qpn in (76, 77, 78, 79):
        assert statuses[qpn] == [(0, ST_BAD_RESP)], statuses
        assert env.out[qpn]["err"] == [ERR_LOCAL_LEN]
    assert not env.out[80]["err"] and not statuses[81] and not env.out[81]["err"]
    assert env.model[81].req["una_psn"] == 0x800 and env.ctx[81]["req"]["una_psn"] == 0x800
    assert statuses[82] == [(0, 0)] and not env.out[82]["err"]
    assert env.ctx[82]["req"]["una_psn"] == 0x904 and env.ctx[82]["req"]["sq_ci"] == 2
    assert all(0x9000_7000 + i in env.host for i in range(600))
    # Nothing of a failing packet reaches the host, and the packets before it stay written
    for base, lo, hi in ((0x9000_0000, 0, 0x1000), (0x9000_1100, 0, 0x100),
                         (0x9000_2200, 0, 0x100), (0x9000_3200, 0, 0x100),
                         (0x9000_4000, 0, 0x100)):
        assert not any(base + i in env.host for i in range(lo, hi)), hex(base)
    assert all(0x9000_1000 + i in env.host for i in range(256))
    assert sorted(env.freed) == list(range(1, 18)), env.freed


@cocotb.test()
async def nak_inside_read(dut):
    """Error NAKs after a READ's first PSN and up to its last: after a placed First response and a
    lost Middle, after an implicit NAK for the same READ, and at the READ's last PSN with none of
    its responses in. Each fails the READ with the NAK's status and no rewind. A sequence-error
    NAK inside a READ still rewinds to it."""
    env = await start(dut, lock_latency=7, rec_latency=3)
    keys = {K1: (0x10000, 0x30000, 0x8000_0000)}
    env.add_qp(RefQp(90, 12, una=0x500, nxt=0x506, mtu=1, keys=keys, wqes=[
        Wqe(0, SEND, 1, 8, 0x500),
        Wqe(1, READ, 1, 1000, 0x504, laddr=0x10000, lkey=K1),
        Wqe(2, SEND, 1, 8, 0x505)]))
    env.respond(90, 0x500, ack(), pkt=1)
    env.read_resp(90, 0x501, OP_READ_FIRST, pkt=2, payload=payload(256, 11))
    env.respond(90, 0x503, NAK << 5 | 2, pkt=3)                       # 0x502 lost
    env.add_qp(RefQp(91, 13, una=0x600, nxt=0x603, mtu=1, keys=keys, wqes=[
        Wqe(5, READ, 0, 700, 0x602, laddr=0x11000, lkey=K1)]))
    env.read_resp(91, 0x600, OP_READ_FIRST, pkt=4, payload=payload(256, 12))
    env.read_resp(91, 0x602, OP_READ_LAST, pkt=5, payload=payload(188, 13))  # implicit NAK
    env.respond(91, 0x601, NAK << 5 | 1, pkt=6)
    env.add_qp(RefQp(92, 14, una=0x700, nxt=0x702, mtu=1, keys=keys, wqes=[
        Wqe(7, READ, 1, 300, 0x701, laddr=0x12000, lkey=K1)]))
    env.respond(92, 0x701, NAK << 5 | 3, pkt=7)
    env.add_qp(RefQp(93, 15, una=0x800, nxt=0x803, mtu=1, retry=3, keys=keys, wqes=[
        Wqe(8, READ, 1, 600, 0x802, laddr=0x13000, lkey=K1)]))
    env.respond(93, 0x801, NAK << 5, pkt=8)
    await wait_idle(env, limit=20000)
    env.compare()
    assert [(c["wqe_idx"], c["status"]) for c in env.out[90]["cqe"]] == [(0, 0), (1, ST_REM_ACCESS)]
    assert [(c["wqe_idx"], c["status"]) for c in env.out[91]["cqe"]] == [(5, ST_REM_INV)]
    assert [(c["wqe_idx"], c["status"]) for c in env.out[92]["cqe"]] == [(7, ST_REM_OP)]
    assert env.out[90]["err"] == env.out[91]["err"] == env.out[92]["err"] == [ERR_REMOTE_NAK]
    assert not env.out[93]["err"] and not env.out[93]["cqe"]
    for qpn in (90, 91, 92):
        assert not any(r["rewind"] for r in env.out[qpn]["retire"][-2:]), env.out[qpn]["retire"]
    assert env.counts[("got", CNT_REWINDS)] == 2, env.counts[("got", CNT_REWINDS)]


@cocotb.test()
async def failed_writes(dut):
    """Host writes that fail: the first response of a 2-packet READ and an atomic's original value.
    Each WQE completes with a local protection error once its last response is placed, after the
    answers of its writes, and its QP goes to ERR. A READ of another QP placed between them
    completes with status 0."""
    env = await start(dut, lock_latency=5)
    keys = {K1: (0x10000, 0x30000, 0x8000_0000)}
    env.add_qp(RefQp(80, 9, una=0x200, nxt=0x203, mtu=1, keys=keys, wqes=[
        Wqe(0, READ, 0, 400, 0x201, laddr=0x11000, lkey=K1),
        Wqe(1, SEND, 1, 8, 0x202)]))
    env.add_qp(RefQp(81, 10, una=0x20, nxt=0x21, mtu=1, keys=keys, wqes=[
        Wqe(6, READ, 1, 200, 0x20, laddr=0x12000, lkey=K1)]))
    env.add_qp(RefQp(82, 11, una=0x70, nxt=0x71, mtu=1, keys=keys, wqes=[
        Wqe(3, FETCH_ADD, 0, 8, 0x70, laddr=0x13008, lkey=K1)]))
    env.read_resp(80, 0x200, OP_READ_FIRST, pkt=1, payload=payload(256, 8), fail_at=0x8000_1000)
    env.read_resp(81, 0x20, OP_READ_ONLY, pkt=2, payload=payload(200, 9))
    env.read_resp(80, 0x201, OP_READ_LAST, pkt=3, payload=payload(144, 10))
    env.read_resp(82, 0x70, OP_ATOMIC_ACK, pkt=4, orig=0x99, fail_at=0x8000_3008)
    await wait_idle(env, limit=20000)
    env.compare()
    assert env.out[80]["err"] == [ERR_LOCAL_PROT] and env.out[82]["err"] == [ERR_LOCAL_PROT]
    assert not env.out[81]["err"]
    assert [(c["wqe_idx"], c["status"]) for c in env.out[80]["cqe"]] == [(0, ST_LOC_PROT)]
    assert [(c["wqe_idx"], c["status"]) for c in env.out[82]["cqe"]] == [(3, ST_LOC_PROT)]
    assert [(c["wqe_idx"], c["status"]) for c in env.out[81]["cqe"]] == [(6, 0)]


@cocotb.test()
async def acks_and_naks(dut):
    """ACK range across the wrap, every NAK code, reserved syndromes, and non-ACK responses."""
    env = await start(dut)
    a = env.add_qp(RefQp(9, 5, una=0xFFFFFE, nxt=0x8,
                         wqes=[(0, SEND, 1, 100, 0xFFFFFF), (1, WRITE, 0, 9000, 0x2),
                               (2, SEND, 1, 0, 0x3), (3, WRITE, 1, 5, 0x7)]))
    env.add_qp(RefQp(10, 6, una=0x50, nxt=0x60, sig_all=1,
                     wqes=[(7, SEND, 0, 1, 0x50), (8, SEND, 0, 2, 0x51), (9, SEND, 0, 3, 0x5F)]))
    env.add_qp(RefQp(11, 7, una=0x10, nxt=0x20, state=ERR, wqes=[(0, SEND, 1, 1, 0x1F)]))
    env.add_qp(RefQp(12, 8, una=0x100, nxt=0x100, active=0))
    for code, qpn in zip((1, 2, 3, 4, 5), (20, 21, 22, 23, 24)):
        env.add_qp(RefQp(qpn, 10 + code, una=0xFFFFF0, nxt=0x10,
                         wqes=[(4, SEND, 1, 64, 0xFFFFF8), (5, WRITE, 0, 64, 0x2), (6, SEND, 1, 8, 0xF)]))
        env.respond(qpn, 0x1, NAK << 5 | code, pkt=40 + code)

    env.respond(9, 0xFFFFFD, ack(), pkt=1)         # repeats the last ACK
    env.respond(9, 0xFFFFFC, ack(), pkt=2)         # behind the range
    env.respond(9, 0x2, ack(), pkt=3)              # across the wrap, retires 0 and 1
    env.respond(9, 0x8, ack(), pkt=4)              # at next_psn
    env.respond(9, 0x2, NAK << 5, pkt=5)           # NAK below una
    env.respond(9, 0x3, 0x40, pkt=6)               # reserved syndrome
    env.read_resp(9, 0x3, OP_READ_ONLY, pkt=7, payload=b"ab")  # READ response for a SEND
    env.respond(11, 0x12, ack(), pkt=8)            # QP in ERR
    env.respond(12, 0xFF, ack(), pkt=9)            # nothing outstanding, repeat of una - 1
    env.respond(12, 0x100, ack(), pkt=10)          # nothing outstanding
    env.respond(10, 0x51, ack(), pkt=11)           # sig_all
    env.respond(10, 0x52, NAK << 5 | 2, pkt=12)    # remote access error at WQE 9
    env.respond(9, 0x5, NAK << 5 | 3, pkt=13)      # remote operational error at WQE 3
    env.respond(9, 0x6, ack(), pkt=14)             # behind next_psn but after the error
    await wait_idle(env)
    env.compare()
    assert sorted(env.freed) == sorted([1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 41, 42, 43,
                                        44, 45]), env.freed
    assert a.req["una_psn"] == 0x7


@cocotb.test()
async def rewinds_and_rnr(dut):
    """Sequence-error rewinds spending the retry count, RNR waits with unlimited and finite counts,
    exhaustion of both, and a sequence-error NAK at an armed RNR wait."""
    env = await start(dut)
    env.add_qp(RefQp(30, 1, una=0x10, nxt=0x30, retry=2,
                     wqes=[(0, SEND, 1, 64, 0x11), (1, SEND, 1, 64, 0x18), (2, WRITE, 1, 9, 0x2F)]))
    for i, psn in enumerate((0x12, 0x12, 0x12, 0x12)):   # progress, then three without
        env.respond(30, psn, NAK << 5, pkt=i)
    env.add_qp(RefQp(31, 2, una=0xFFFFFF, nxt=0x9, rnr_retry=7,
                     wqes=[(8, SEND, 1, 10, 0xFFFFFF), (9, SEND, 1, 10, 0x3), (10, SEND, 0, 10, 0x8)]))
    for i, (psn, syn) in enumerate(((0xFFFFFF, RNR << 5 | 1), (0xFFFFFF, NAK << 5),
                                    (0xFFFFFF, RNR << 5 | 14), (0x0, RNR << 5 | 0),
                                    (0x0, NAK << 5), (0x1, NAK << 5), (0x8, ack()))):
        env.respond(31, psn, syn, pkt=10 + i)
    env.add_qp(RefQp(32, 3, una=0x40, nxt=0x48, rnr_retry=2,
                     wqes=[(3, SEND, 0, 10, 0x41), (4, SEND, 1, 10, 0x47)]))
    for i in range(3):
        env.respond(32, 0x42, RNR << 5 | 31, pkt=20 + i)
    await wait_idle(env)
    env.compare()
    q = env.model
    assert q[30].req["retry_left"] == 0 and q[30].common["epoch"] == 5
    assert q[32].common["epoch"] == 5 and env.out[32]["err"] == [3]
    walks = [r["wake_tick"] for r in env.out[31]["retire"] if r["park"]]
    assert walks == [RNR_TICKS[1], RNR_TICKS[14], RNR_TICKS[0]], walks


@cocotb.test()
async def acks_after_rewind(dut):
    """A QP part way through a retransmission that had reached PSN 0x20 before its rewind: an ACK
    behind the send point retires as usual, a sequence-error NAK repeated at una_psn is dropped,
    and an ACK past the send point retires its WQEs through a rewind to the PSN after it. A QP
    with no retransmission in progress takes the same NAK as a new loss."""
    env = await start(dut)
    q = env.add_qp(RefQp(40, 12, una=0x10, nxt=0x14, retry=3,
                         wqes=[(0, SEND, 1, 64, 0x12), (1, WRITE, 1, 900, 0x18), (2, SEND, 1, 9, 0x1F)]))
    q.retx, q.retx_end = 1, 0x20
    env.add_qp(RefQp(41, 13, una=0x30, nxt=0x34, retry=3,
                     wqes=[(5, SEND, 1, 64, 0x31), (6, SEND, 1, 64, 0x33)]))
    env.respond(40, 0x12, ack(), pkt=1)            # behind the send point
    env.respond(40, 0x13, NAK << 5, pkt=2)         # repeats the loss being resent
    env.respond(40, 0x18, ack(), pkt=3)            # past the send point
    env.respond(41, 0x30, NAK << 5, pkt=4)         # no retransmission: a new loss
    env.respond(41, 0x34, ack(), pkt=5)            # beyond everything sent
    await wait_idle(env)
    env.compare()
    assert q.req["una_psn"] == 0x19 and q.req["retry_left"] == 3
    assert [r["psn"] for r in env.out[40]["retire"]] == [0x12, 0x19], env.out[40]["retire"]
    assert env.model[41].req["retry_left"] == 2


@cocotb.test()
async def ack_repeats_implicit_nak(dut):
    """While implicit_nak holds una_psn at an unanswered READ or atomic, an ACK with progress is
    the same gap and is dropped without a walk. QP 28 took the implicit NAK for its fetch-and-add
    at PSN 4, and its WQE list was then emptied for an exit: a second ACK at 4 leaves una_psn at
    4, and the resent fetch-and-add completes with its answer. QP 29 has a READ part answered
    and the READ still in the list, and takes ACKs past the send point and inside the range."""
    env = await start(dut)
    keys = {K1: (0x10000, 0x30000, 0x8000_0000)}
    atomic = RefQp(28, 3, una=0x4, nxt=0x4, mtu=1, keys=keys, wqes=[
        Wqe(4, FETCH_ADD, 1, 8, 0x4, laddr=0x10040, lkey=K1)])
    atomic.req["implicit_nak"] = 1
    atomic.retx, atomic.retx_end = 1, 0x5
    env.add_qp(atomic)
    env.sch_wqes[28].clear()
    read = RefQp(29, 4, una=0x102, nxt=0x103, mtu=1, keys=keys, retry=7, wqes=[
        Wqe(0, READ, 1, 600, 0x103, laddr=0x11000, lkey=K1, first_psn=0x101),
        Wqe(1, SEND, 1, 8, 0x104)])
    read.req["implicit_nak"] = 1
    read.req["retry_left"] = 5
    read.retx, read.retx_end = 1, 0x105
    env.add_qp(read)
    env.respond(28, 0x4, ack(), pkt=1)
    env.respond(29, 0x104, ack(), pkt=2)          # past the send point
    env.respond(29, 0x102, ack(), pkt=3)          # inside the range resent
    await wait_idle(env)
    for qpn, una in ((28, 0x4), (29, 0x102)):
        req = env.ctx[qpn]["req"]
        assert (req["una_psn"], req["implicit_nak"]) == (una, 1), (qpn, hex(req["una_psn"]))
    assert env.ctx[29]["req"]["retry_left"] == 5
    assert not env.out[28]["retire"] and not env.out[29]["retire"], \
        (env.out[28]["retire"], env.out[29]["retire"])

    # The readmitted QP fetches the fetch-and-add again and resends it at PSN 4
    env.sch_wqes[28].extend(atomic.wqes)
    atomic.live_next, atomic.retx = 0x5, 0
    env.read_resp(28, 0x4, OP_ATOMIC_ACK, pkt=4, orig=0x1234)
    await wait_idle(env, limit=20000)
    env.compare()
    assert [(c["wqe_idx"], c["status"]) for c in env.out[28]["cqe"]] == [(4, 0)]
    assert env.ctx[28]["req"]["una_psn"] == 0x5 and env.ctx[28]["req"]["implicit_nak"] == 0
    assert env.counts[("got", CNT_ACK_DROPS)] == 3 and env.counts[("got", CNT_REWINDS)] == 0
    assert all(env.host[0x8000_0040 + i] == b for i, b in enumerate((0x1234).to_bytes(8, "little")))


@cocotb.test()
async def rewinding_nak_after_implicit_nak(dut):
    """A sequence-error or RNR NAK beyond the READ or atomic of an implicit NAK already taken
    rewinds to una_psn, where that READ or atomic resumes, without the walk having to find it:
    QPs 30 and 31 have their WQE lists emptied for an exit, and QP 32 still holds its READ."""
    env = await start(dut)
    keys = {K1: (0x10000, 0x30000, 0x8000_0000)}
    qps = []
    for qpn, act_idx, una, wqes, drained in (
            (30, 7, 0x20, [Wqe(3, FETCH_ADD, 1, 8, 0x20, laddr=0x10100, lkey=K1),
                           Wqe(4, SEND, 1, 8, 0x21)], True),
            (31, 8, 0x30, [Wqe(5, CMP_SWAP, 1, 8, 0x30, laddr=0x10108, lkey=K1),
                           Wqe(6, WRITE, 1, 600, 0x33)], True),
            (32, 9, 0x41, [Wqe(0, READ, 1, 700, 0x42, laddr=0x11000, lkey=K1, first_psn=0x40),
                           Wqe(1, SEND, 1, 8, 0x43)], False)):
        last = wqes[-1].last_psn
        qp = RefQp(qpn, act_idx, una=una, nxt=una, mtu=1, keys=keys, retry=7, rnr_retry=7,
                   wqes=wqes)
        qp.req.update(implicit_nak=1, retry_left=4)
        qp.retx, qp.retx_end = 1, (last + 1) & M
        qps.append(env.add_qp(qp))
        if drained:
            env.sch_wqes[qpn].clear()
    env.respond(30, 0x21, NAK << 5, pkt=1)
    env.respond(31, 0x32, RNR << 5 | 3, pkt=2)
    env.respond(32, 0x43, NAK << 5, pkt=3)
    await wait_idle(env)
    for qp in qps:
        req = env.ctx[qp.qpn]["req"]
        una = qp.wqes[0].first_psn if qp.qpn != 32 else 0x41
        assert (req["una_psn"], req["implicit_nak"]) == (una, 1), (qp.qpn, hex(req["una_psn"]))
        retires = [(r["psn"], r["rewind"]) for r in env.out[qp.qpn]["retire"]]
        assert retires == [(una, 1)], (qp.qpn, retires)
    env.compare()
    assert env.ctx[30]["req"]["retry_left"] == 6 and env.ctx[32]["req"]["retry_left"] == 6
    assert env.ctx[31]["req"]["rnr_wait"] == 1
    assert env.counts[("got", CNT_REWINDS)] == 2 and env.counts[("got", CNT_RNR_WAITS)] == 1


@cocotb.test()
async def ack_past_send_point_implicit(dut):
    """An ACK past the retransmission's send point that lies beyond an unanswered READ or atomic
    is an implicit NAK. Its rewind, which the walker moves back to the READ or atomic, counts one
    in REWINDS and stops the transport timer. QP 78 retires a WRITE and rewinds to its
    fetch-and-add, so the retry counts reload. QP 79's READ is at una_psn, so they keep their
    values."""
    env = await start(dut)
    keys = {K1: (0x10000, 0x30000, 0x8000_0000)}
    qps = []
    for qpn, act_idx, una, nxt, end, wqes in (
            (78, 5, 0x0EB69C, 0x0EB69D, 0x0EB6A2, [
                Wqe(1, WRITE, 1, 5 * 256, 0x0EB6A0),
                Wqe(2, FETCH_ADD, 1, 8, 0x0EB6A1, laddr=0x10080, lkey=K1)]),
            (79, 6, 0x3F, 0x5F, 0x61, [
                Wqe(0, READ, 1, 300, 0x40, laddr=0x12000, lkey=K1),
                Wqe(1, WRITE, 1, 31 * 256, 0x5F),
                Wqe(2, SEND, 1, 8, 0x60)])):
        qp = RefQp(qpn, act_idx, una=una, nxt=nxt, mtu=1, keys=keys, retry=7, rnr_retry=3,
                   timeout=14, wqes=wqes)
        qp.req.update(retry_left=2, rnr_retry_left=1, timer_armed=1,
                      expiry_tick=expiry_pack(0x4000, False))
        qp.retx, qp.retx_end = 1, end
        qps.append(env.add_qp(qp))
    env.respond(78, 0x0EB6A1, ack(), pkt=1)
    env.respond(79, 0x60, ack(), pkt=2)
    await wait_idle(env)
    env.compare()
    for qp, psn, resume, retry in ((qps[0], 0x0EB6A2, 0x0EB6A1, 7), (qps[1], 0x61, 0x3F, 2)):
        req = env.ctx[qp.qpn]["req"]
        retires = [(r["psn"], r["rewind"]) for r in env.out[qp.qpn]["retire"]]
        assert retires == [(psn, 1)], retires
        assert (req["una_psn"], req["implicit_nak"], req["retry_left"]) == (resume, 1, retry), req
        assert req["timer_armed"] == 0, f"QP {qp.qpn} timer still armed"
    assert [c["wqe_idx"] for c in env.out[78]["cqe"]] == [1] and not env.out[79]["cqe"]
    assert env.counts[("got", CNT_REWINDS)] == 2, env.counts[("got", CNT_REWINDS)]


def admit(env, qp, act_idx):
    """The scheduler admits a QP that holds an error NAK to entry act_idx: the entry is halted at
    una_psn and fetches the WQEs from sq_ci again."""
    for bank in (env.ctx[qp.qpn]["req"], qp.req):
        bank.update(active=1, act_idx=act_idx, rnr_wait=0, timer_park=0)
    env.live[act_idx] = qp.qpn
    env.sch_wqes[qp.qpn] = deque(qp.wqes)
    qp.drained = False
    qp.live_next, qp.retx, qp.resume = qp.req["una_psn"], 0, 0


@cocotb.test()
async def implicit_nak_after_drain(dut):
    """QP 33's sequence-error NAK at its fetch-and-add rewinds onto it at una_psn, and the exit
    then empties its WQE list. An ACK past the fetch-and-add is still the implicit NAK: una_psn
    stays there and the QP rewinds to it again. QP 34 holds implicit_nak with its list emptied,
    and an error NAK past its compare-and-swap is held, because only the list can tell whether it
    lies inside a READ. Its next entry's held event finds the compare-and-swap and rewinds to it,
    although nothing has moved since the implicit NAK, because the entry has sent nothing since.
    QP 35's READ was part answered, and its error NAK inside the READ is held in the same way and
    fails the READ on the held event."""
    env = await start(dut)
    keys = {K1: (0x10000, 0x30000, 0x8000_0000)}
    atomic = env.add_qp(RefQp(33, 10, una=0x70, nxt=0x72, mtu=1, keys=keys, retry=5, wqes=[
        Wqe(6, FETCH_ADD, 1, 8, 0x70, laddr=0x10040, lkey=K1),
        Wqe(7, SEND, 1, 8, 0x71)]))
    env.respond(33, 0x70, NAK << 5, pkt=1)
    await wait_idle(env)
    atomic.live_next, atomic.retx, atomic.retx_end = 0x70, 1, 0x72
    env.sch_wqes[33].clear()
    env.respond(33, 0x71, ack(), pkt=2)
    held = RefQp(34, 11, una=0x90, nxt=0x92, mtu=1, keys=keys, retry=7, wqes=[
        Wqe(2, CMP_SWAP, 1, 8, 0x90, laddr=0x10080, lkey=K1),
        Wqe(3, SEND, 1, 8, 0x91)])
    held.req.update(implicit_nak=1, retry_left=4)
    env.add_qp(held)
    read = RefQp(35, 13, una=0x102, nxt=0x104, mtu=1, keys=keys, retry=7, wqes=[
        Wqe(0, READ, 1, 1000, 0x103, laddr=0x11000, lkey=K1, first_psn=0x100)])
    read.req.update(implicit_nak=1, retry_left=4)
    env.add_qp(read)
    for qp in (held, read):
        env.sch_wqes[qp.qpn].clear()
        qp.drained = True
    env.respond(34, 0x91, NAK << 5 | 2, pkt=3)
    env.respond(35, 0x103, NAK << 5 | 2, pkt=4)
    await wait_idle(env)
    env.compare()
    req = env.ctx[33]["req"]
    assert (req["una_psn"], req["implicit_nak"]) == (0x70, 1), hex(req["una_psn"])
    assert [(r["psn"], r["rewind"]) for r in env.out[33]["retire"]] == [(0x70, 1), (0x70, 1)]
    for qp, psn, una in ((held, 0x91, 0x90), (read, 0x103, 0x102)):
        req = env.ctx[qp.qpn]["req"]
        assert (req["next_psn"], req["send_offset"] & 3) == (psn, 2), req
        assert (req["una_psn"], req["retry_left"]) == (una, 4), req
        assert not env.out[qp.qpn]["err"] and not env.out[qp.qpn]["cqe"], env.out[qp.qpn]
    assert env.counts[("got", CNT_ACK_DROPS)] == 0

    # Both QPs are admitted again, halted at una_psn, with their WQEs fetched
    for qp, act_idx in ((held, 20), (read, 21)):
        admit(env, qp, act_idx)
        env.pulses.append((env.cycle + 2 + act_idx, act_idx, qp.qpn))
        env.expect(qp.qpn, qp.held_event(act_idx))
    await wait_idle(env)
    env.compare()
    assert [(r["psn"], r["rewind"], r["ahead"]) for r in env.out[34]["retire"]][-2:] == \
        [(0x91, 0, 1), (0x90, 1, 0)], env.out[34]["retire"]
    assert env.ctx[34]["req"]["una_psn"] == 0x90 and not env.out[34]["err"]
    assert [(c["wqe_idx"], c["status"]) for c in env.out[35]["cqe"]] == [(0, ST_REM_ACCESS)]
    assert env.out[35]["err"] == [ERR_REMOTE_NAK]
    assert [r["exhausted"] for r in env.out[35]["retire"]][-2:] == [0, 1]


@cocotb.test()
async def repeated_nak_after_readmission(dut):
    """An entry readmitted part way through a retransmission drops a sequence-error NAK at
    una_psn without spending a retry. A QP without one takes the same NAK as a new loss."""
    env = await start(dut)
    resumed = env.add_qp(RefQp(42, 14, una=0x50, nxt=0x52, retry=3,
                               wqes=[(8, SEND, 1, 64, 0x51), (9, SEND, 1, 64, 0x55)]))
    resumed.resume, resumed.retx_end = 1, 0x56
    env.add_qp(RefQp(43, 15, una=0x60, nxt=0x62, retry=3,
                     wqes=[(10, SEND, 1, 64, 0x61), (11, SEND, 1, 64, 0x63)]))
    env.respond(42, 0x50, NAK << 5, pkt=1)         # repeats the loss before the park
    env.respond(43, 0x60, NAK << 5, pkt=2)         # no resumed retransmission: a new loss
    await wait_idle(env)
    env.compare()
    assert not env.out[42]["retire"] and resumed.req["retry_left"] == 3
    assert [r["rewind"] for r in env.out[43]["retire"]] == [1]
    assert env.model[43].req["retry_left"] == 2


@cocotb.test()
async def scheduler_completions(dut):
    """UC and UD completions and local errors, with a response in between. A UC message that
    the builder completed in error at a packet before its last one gets that CQE alone: its own
    completion and a second failure come with sq_ci past the WQE and are discarded, and the next
    WQE completes as usual."""
    env = await start(dut)
    env.add_qp(RefQp(20, 1, una=0, nxt=0, svc=UC))
    env.add_qp(RefQp(21, 2, una=0, nxt=0, svc=UC, sig_all=1))
    env.add_qp(RefQp(22, 3, una=0, nxt=0, state=ERR))
    env.complete(20, 4, SEND, 0, 8)
    env.complete(20, 5, WRITE, 1, 9)
    env.complete(21, 0, SEND, 0, 1)
    env.complete(22, 0, SEND, 1, 1)
    env.complete(20, 6, READ, 0, 300, status=ST_LOC_LEN)
    env.add_qp(RefQp(24, 5, una=0, nxt=0, svc=UC))
    env.complete(24, 7, SEND, 0, 900, status=ST_LOC_QP_OP, early=1)
    env.complete(24, 7, SEND, 0, 900, status=ST_LOC_QP_OP, early=1)
    env.complete(24, 7, SEND, 0, 900)
    env.complete(24, 8, WRITE, 1, 20)
    env.add_qp(RefQp(23, 4, una=0x100, nxt=0x101, wqes=[(0, SEND, 1, 3, 0x100)]))
    env.respond(23, 0x100, ack(), pkt=30)
    await wait_idle(env)
    env.compare()
    assert env.out[20]["err"] == [ERR_LOCAL_LEN]
    assert [(c["wqe_idx"], c["status"]) for c in env.out[24]["cqe"]] == [(7, ST_LOC_QP_OP), (8, 0)]
    assert env.out[24]["err"] == [ERR_LOCAL_OP]
    assert env.freed == [30]


@cocotb.test()
async def cqe_port_held(dut):
    """With the completion unit taking no CQEs, every lane still releases its QP lock within a
    bound, events whose CQEs might not fit wait before their lock, and once the port is free the
    CQEs of each QP leave in SQ order."""
    env = await start(dut, ready=(1.0, 0.0, 1.0))
    per_qp, qps = 8, 6
    for q in range(qps):
        env.add_qp(RefQp(400 + q, q, una=0x2000, nxt=0x2000 + per_qp,
                         wqes=[(i, SEND, 1, 64 + i, 0x2000 + i) for i in range(per_qp)]))
    # One ACK per QP retires all eight WQEs, then a second ACK that retires nothing
    for q in range(qps):
        env.respond(400 + q, 0x2000 + per_qp - 1, ack(), pkt=q)
        env.respond(400 + q, 0x2000 + per_qp - 1, ack(), pkt=10 + q)
    await run_until(env, 3000)
    assert not env.errors, "\n".join(env.errors[:10])
    held = [p.held for p in env.ports if p.held is not None]
    assert not held, f"QPs {held} still locked with the CQE port held"
    assert env.holds and max(env.holds) <= 60, f"lock held {max(env.holds)} cycles"
    walked = sum(1 for o in env.out.values() for r in o["retire"])
    assert not any(o["cqe"] for o in env.out.values())
    # Sixteen CQE slots hold two events of eight, and no third such event locks its QP
    assert walked == 2, f"{walked} walks with the CQE port held"
    env.cqe_ready = 1.0
    await wait_idle(env, limit=20000)
    env.compare()
    assert max(env.holds) <= 60, f"lock held {max(env.holds)} cycles"


def note(act_idx, qpn, timeout, retx=0):
    return NOTE.pack(act_idx=act_idx, qpn=qpn, timeout=timeout, retx=retx)


async def run_until(env, cycle):
    while env.cycle < cycle:
        await RisingEdge(env.dut.clk)
        assert not env.errors, "\n".join(env.errors[:10])


@cocotb.test()
async def timeouts(dut):
    """Timeouts on a short tick: expiry from the last send, restart on ACK progress, stop when all
    is acknowledged, a timeout longer than the wheel, and retry exhaustion."""
    tick, lead = 20, 6
    env = await start(dut, tick=tick, lead=lead)
    bound = 40   # cycles from the check to the retire request: intake, lock and decision

    def expiry_cycle(note_cycle, code):
        # The note is driven in cycle note_cycle; tick N covers cycles N*tick+1 .. (N+1)*tick
        n = (note_cycle - 1) // tick
        return (n + timeout_ticks(code) + 1) * tick - lead

    # Short timeout: notes restart it, an ACK with progress restarts it, the timeout fires once
    a = env.add_qp(RefQp(40, 4, una=0x100, nxt=0x103, timeout=2, retry=3,
                         wqes=[(0, SEND, 1, 1, 0x100), (1, SEND, 1, 1, 0x101), (2, SEND, 1, 1, 0x102)]))
    for c in (50, 90, 130):
        env.notes.append((c, note(4, 40, 2)))
    await run_until(env, 150)
    env.respond(40, 0x100, ack(), pkt=1)
    await run_until(env, 170)
    ack_cycle = env.ack_cycles[-1]
    expected = max(expiry_cycle(130, 2), expiry_cycle(ack_cycle, 2))
    env.expect(40, a.timeout())
    await run_until(env, expected + bound + 5 * tick)
    got = [r["cycle"] for r in env.out[40]["retire"] if r["kind"] == KIND_TIMEOUT]
    assert len(got) == 1 and expected <= got[0] <= expected + bound, (got, expected)

    # The retransmission restarts it, and an ACK of everything stops it
    env.notes.append((env.cycle + 3, note(4, 40, 2, retx=1)))
    await run_until(env, env.cycle + 20)
    env.respond(40, 0x102, ack(), pkt=2)
    await run_until(env, env.cycle + 40 * tick)
    assert [r["kind"] for r in env.out[40]["retire"]].count(KIND_TIMEOUT) == 1

    # Longer than the wheel: code 6 is 64 ticks
    b = env.add_qp(RefQp(41, 9, una=0x200, nxt=0x201, timeout=6, retry=1,
                         wqes=[(0, WRITE, 1, 5, 0x200)]))
    start_cycle = env.cycle + 2
    env.notes.append((start_cycle, note(9, 41, 6)))
    env.expect(41, b.timeout())
    expected = expiry_cycle(start_cycle, 6)
    await run_until(env, expected + bound + 2)
    got = [r["cycle"] for r in env.out[41]["retire"] if r["kind"] == KIND_TIMEOUT]
    assert len(got) == 1 and expected <= got[0] <= expected + bound, (got, expected)

    # The retransmission times out too, with no retries left
    start_cycle = env.cycle + 2
    env.notes.append((start_cycle, note(9, 41, 6, retx=1)))
    env.expect(41, b.timeout())
    expected = expiry_cycle(start_cycle, 6)
    await run_until(env, expected + bound + 2)
    await wait_idle(env)
    env.compare()
    assert env.out[41]["err"] == [ERR_RETRY_EXC]
    assert env.out[41]["cqe"][-1]["status"] == ST_RETRY_EXC
    assert env.counts[("got", CNT_TIMEOUTS)] == 2


@cocotb.test()
async def error_nak_ahead(dut):
    """Error NAKs past the live send point of an entry act when they arrive, with a retire request
    that counts the WQEs before the NAK as sent. QP 61 has rewound to 0x401 after sending up to
    0x407 and takes NAK 0x64 at 0x406. QP 62 has been admitted again after a park, has resent
    0x500 and takes NAK 0x63 at 0x504 of the 0x500 to 0x505 it had sent before. QP 63 has rewound
    to its WRITE at 0x600 and takes NAK 0x62 inside the READ at 0x601 to 0x603 behind it. The
    WQEs before each NAK complete, the one that holds it fails with the NAK's status, nothing is
    rewound, and the QP goes to ERR."""
    env = await start(dut)
    rewound = env.add_qp(RefQp(61, 22, una=0x400, nxt=0x401, retry=1,
                               wqes=[(4, SEND, 1, 64, 0x401), (5, WRITE, 1, 900, 0x405),
                                     (6, SEND, 1, 8, 0x407)]))
    rewound.retx, rewound.retx_end = 1, 0x408
    resumed = env.add_qp(RefQp(62, 23, una=0x500, nxt=0x501, retry=1,
                               wqes=[(7, SEND, 1, 64, 0x502), (8, SEND, 1, 64, 0x504),
                                     (9, SEND, 1, 8, 0x505)]))
    resumed.resume, resumed.retx_end = 1, 0x506
    read = env.add_qp(RefQp(63, 24, una=0x600, nxt=0x600, mtu=1, wqes=[
        Wqe(0, WRITE, 1, 64, 0x600), Wqe(1, READ, 1, 600, 0x603, laddr=0x11000, lkey=K1),
        Wqe(2, SEND, 1, 8, 0x604)]))
    read.retx, read.retx_end = 1, 0x605
    env.respond(61, 0x406, NAK << 5 | 4, pkt=1)
    env.respond(62, 0x504, NAK << 5 | 3, pkt=2)
    env.respond(63, 0x602, NAK << 5 | 2, pkt=3)
    await wait_idle(env)
    env.compare()
    for qpn, psn in ((61, 0x406), (62, 0x504), (63, 0x602)):
        first = env.out[qpn]["retire"][0]
        assert (first["psn"], first["ahead"], first["rewind"]) == (psn, 1, 0), env.out[qpn]["retire"]
        assert not env.out[qpn]["note"], f"QP {qpn} rewound"
    statuses = {qpn: [(c["wqe_idx"], c["status"]) for c in env.out[qpn]["cqe"]] for qpn in (61, 62, 63)}
    assert statuses == {61: [(4, 0), (5, 0), (6, ST_REM_INV)], 62: [(7, 0), (8, ST_REM_OP)],
                        63: [(0, 0), (1, ST_REM_ACCESS)]}, statuses
    assert all(env.out[qpn]["err"] == [ERR_REMOTE_NAK] for qpn in (61, 62, 63))
    assert [r["exhausted"] for r in env.out[63]["retire"]] == [0, 1]
    assert env.counts[("got", CNT_ACK_DROPS)] == 0


@cocotb.test()
async def error_nak_without_entry(dut):
    """A QP without an entry holds an error NAK up to the highest PSN it has sent: QP 60 is parked
    on its timer with PSNs 0x300 to 0x305 sent (six kept in act_idx), QP 64 waits in the
    deferred ring after its quantum with PSNs 0x700 to 0x703 sent (resume point 0x704), and QP 65
    left during a retransmission with resume point 0x802 and three PSNs still to resend. The NAK
    goes into the context, the parked QP is woken, and nothing is counted. A NAK past what QP 65
    had sent is dropped. Once each QP is admitted again and its entry has fetched its WQEs, the
    entry's held event takes the NAK: the WQEs before it complete, the one that holds it fails
    with its status, and the QP goes to ERR. QP 66 has lost its held NAK to a MODIFY_QP, and
    its held event does nothing."""
    env = await start(dut)
    parked = RefQp(60, 6, una=0x300, nxt=0x300, retry=1, active=0,
                   wqes=[(0, SEND, 1, 64, 0x301), (1, SEND, 1, 64, 0x303), (2, WRITE, 1, 64, 0x304),
                         (3, SEND, 1, 8, 0x305)])
    parked.req.update(rnr_wait=1, timer_park=1, retry_left=0, expiry_tick=expiry_pack(900, False))
    quantum = RefQp(64, 0, una=0x700, nxt=0x704, active=0,
                    wqes=[(10, WRITE, 1, 300, 0x701), (11, SEND, 0, 8, 0x702), (12, SEND, 1, 8, 0x703)])
    drained = RefQp(65, 3, una=0x800, nxt=0x802, active=0,
                    wqes=[(20, SEND, 1, 8, 0x800), (21, WRITE, 1, 600, 0x803), (22, SEND, 1, 8, 0x804)])
    dropped = RefQp(66, 30, una=0x900, nxt=0x901, wqes=[(30, SEND, 1, 8, 0x900)])
    for qp in (parked, quantum, drained, dropped):
        env.add_qp(qp)
    env.respond(60, 0x304, NAK << 5 | 2, pkt=1)
    env.respond(64, 0x702, NAK << 5 | 1, pkt=2)
    env.respond(65, 0x805, NAK << 5 | 3, pkt=3)    # past the retransmission's end
    env.respond(65, 0x804, NAK << 5 | 3, pkt=4)
    await wait_idle(env)
    env.compare()
    assert not any(env.out[qpn]["retire"] for qpn in (60, 64, 65))
    held = {qpn: (env.ctx[qpn]["req"]["next_psn"], env.ctx[qpn]["req"]["send_offset"] & 3)
            for qpn in (60, 64, 65)}
    assert held == {60: (0x304, 2), 64: (0x702, 1), 65: (0x804, 3)}, held
    assert env.ctx[60]["req"]["timer_park"] == 0 and env.ctx[60]["req"]["rnr_wait"] == 1
    assert [w[0] for w in env.out[60]["wake"]] == [0] and not env.out[64]["wake"]
    assert env.counts[("got", CNT_ACK_DROPS)] == 1

    # Admitted again, each halted entry raises its held event once its WQEs are fetched
    for qp, act_idx in ((parked, 21), (quantum, 22), (drained, 23)):
        admit(env, qp, act_idx)
    for i, (act_idx, qpn) in enumerate(((21, 60), (22, 64), (23, 65), (30, 66))):
        env.pulses.append((env.cycle + 3 + 2 * i, act_idx, qpn))
        env.expect(qpn, env.model[qpn].held_event(act_idx))
    await wait_idle(env)
    env.compare()
    statuses = {qpn: [(c["wqe_idx"], c["status"]) for c in env.out[qpn]["cqe"]] for qpn in (60, 64, 65)}
    assert statuses == {60: [(0, 0), (1, 0), (2, ST_REM_ACCESS)], 64: [(10, 0), (11, ST_REM_INV)],
                        65: [(20, 0), (21, 0), (22, ST_REM_OP)]}, statuses
    for qpn in (60, 64, 65):
        assert env.out[qpn]["err"] == [ERR_REMOTE_NAK], (qpn, env.out[qpn]["err"])
        assert [r["ahead"] for r in env.out[qpn]["retire"]] == [1], env.out[qpn]["retire"]
        assert env.ctx[qpn]["req"]["send_offset"] & 3 == 0
    # next_psn is back at the send point of the halted entry
    assert [env.ctx[qpn]["req"]["next_psn"] for qpn in (60, 64, 65)] == [0x300, 0x700, 0x800]
    assert not env.out[66]["retire"] and not env.out[66]["err"]
    assert env.counts[("got", CNT_ACK_DROPS)] == 1 and env.counts[("got", CNT_TIMEOUTS)] == 0


@cocotb.test()
async def error_nak_in_rnr_wait(dut):
    """Error NAKs during an RNR wait. QP 70 waits out of the table, with PSNs 0x900 to 0x903 sent:
    its NAK is held, its wake tick becomes the current tick and the scheduler is told to wake it,
    and its held event after the readmission takes the NAK. QP 71 is still leaving its entry for
    the wait, so its NAK goes to the walker at once. QP 72 is leaving too, but its WQE list has
    been emptied for the exit: the walk finds nothing, the NAK is held and the QP woken, with the
    entry named."""
    env = await start(dut)
    far = expiry_pack(1 << 24, False)
    waiting = RefQp(70, 0, una=0x900, nxt=0x900, active=0, rnr_retry=3,
                    wqes=[(0, SEND, 1, 64, 0x901), (1, SEND, 1, 64, 0x903)])
    waiting.req.update(act_idx=4, rnr_wait=1, rnr_retry_left=1, expiry_tick=far)
    leaving = RefQp(71, 8, una=0xA00, nxt=0xA00, rnr_retry=3,
                    wqes=[(2, SEND, 1, 64, 0xA01), (3, WRITE, 1, 64, 0xA03)])
    leaving.req.update(rnr_wait=1, rnr_retry_left=1, expiry_tick=far)
    leaving.retx, leaving.retx_end = 1, 0xA04
    emptied = RefQp(72, 9, una=0xB00, nxt=0xB00, rnr_retry=3,
                    wqes=[(4, SEND, 1, 64, 0xB01), (5, SEND, 1, 64, 0xB02)])
    emptied.req.update(rnr_wait=1, rnr_retry_left=1, expiry_tick=far)
    emptied.retx, emptied.retx_end = 1, 0xB03
    for qp in (waiting, leaving, emptied):
        env.add_qp(qp)
    env.sch_wqes[72].clear()
    emptied.drained = True
    env.respond(70, 0x902, NAK << 5 | 3, pkt=1)
    env.respond(71, 0xA02, NAK << 5 | 3, pkt=2)
    env.respond(72, 0xB01, NAK << 5 | 3, pkt=3)
    await wait_idle(env)
    env.compare()
    assert not env.out[70]["retire"]
    assert [(c["wqe_idx"], c["status"]) for c in env.out[71]["cqe"]] == [(2, 0), (3, ST_REM_OP)]
    assert env.out[71]["err"] == [ERR_REMOTE_NAK] and env.out[71]["retire"][0]["ahead"] == 1
    assert not env.out[72]["cqe"] and not env.out[72]["err"]
    assert env.out[70]["wake"] == [(0, 4)] and env.out[72]["wake"] == [(1, 9)], \
        (env.out[70]["wake"], env.out[72]["wake"])
    for qpn, psn, una in ((70, 0x902, 0x900), (72, 0xB01, 0xB00)):
        req = env.ctx[qpn]["req"]
        assert (req["next_psn"], req["send_offset"] & 3, req["rnr_wait"]) == (psn, 3, 1), req
        assert req["expiry_tick"] != far and req["una_psn"] == una, req
        assert req["rnr_retry_left"] == 1
    assert env.counts[("got", CNT_ACK_DROPS)] == 0

    admit(env, waiting, 5)
    env.pulses.append((env.cycle + 2, 5, 70))
    env.expect(70, waiting.held_event(5))
    await wait_idle(env)
    env.compare()
    assert [(c["wqe_idx"], c["status"]) for c in env.out[70]["cqe"]] == [(0, 0), (1, ST_REM_OP)]
    assert env.out[70]["err"] == [ERR_REMOTE_NAK]


@cocotb.test()
async def long_timeouts(dut):
    """Timeout code 15 fires after its full 2^15 ticks, not at 2^14. A QP with code 30 keeps its
    expiry 2^30 + 1 ticks after its send, in the context's coarse form, and does not time out
    within the run."""
    tick, lead = 2, 1
    env = await start(dut, tick=tick, lead=lead)
    bound = 40
    a = env.add_qp(RefQp(50, 5, una=0x300, nxt=0x301, timeout=15, retry=2,
                         wqes=[(0, SEND, 1, 1, 0x300)]))
    b = env.add_qp(RefQp(51, 6, una=0x400, nxt=0x401, timeout=30, retry=2,
                         wqes=[(0, SEND, 1, 1, 0x400)]))
    start_cycle = 20
    env.notes.append((start_cycle, note(5, 50, 15)))
    env.notes.append((start_cycle + 1, note(6, 51, 30)))
    env.expect(50, a.timeout())
    n = (start_cycle - 1) // tick
    expected = (n + timeout_ticks(15) + 1) * tick - lead
    await run_until(env, (n + timeout_ticks(14) + 2) * tick)
    assert not [r for r in env.out[50]["retire"] if r["kind"] == KIND_TIMEOUT], "cut to code 14"
    await run_until(env, expected + bound + 2)
    got = [r["cycle"] for r in env.out[50]["retire"] if r["kind"] == KIND_TIMEOUT]
    assert len(got) == 1 and expected <= got[0] <= expected + bound, (got, expected)
    assert not env.out[51]["retire"], "code 30 timed out"
    n = start_cycle // tick
    assert env.ctx[51]["req"]["timer_armed"] == 1
    assert env.ctx[51]["req"]["expiry_tick"] == expiry_pack(n + timeout_ticks(30) + 1, True), \
        hex(env.ctx[51]["req"]["expiry_tick"])



@cocotb.test()
async def rnr_long_delays(dut):
    """RNR NAKs with codes 0, 28 and 31 wait their full table delays, 160,000, 40,000 and 120,000
    ticks, beyond the 32,767 ticks that a 16-bit tick could hold."""
    env = await start(dut)
    env.add_qp(RefQp(52, 7, una=0x500, nxt=0x508, rnr_retry=7,
                     wqes=[(0, SEND, 1, 10, 0x501), (1, SEND, 1, 10, 0x507)]))
    for i, code in enumerate((0, 28, 31)):
        env.respond(52, 0x500, RNR << 5 | code, pkt=60 + i)
    await wait_idle(env)
    env.compare()
    waits = [r["wake_tick"] for r in env.out[52]["retire"] if r["park"]]
    assert waits == [160_000, 40_000, 120_000], waits


@cocotb.test()
async def ack_rate(dut):
    """Sustained rate: ACKs of 64 QPs, one WQE each, with the cache's hit timing and a scheduler
    that answers in three cycles. One ACK per 13 cycles is 25 Mpps at 333 MHz."""
    env = await start(dut, ready=(1.0, 1.0, 1.0))
    per_qp = 4
    for q in range(64):
        env.add_qp(RefQp(100 + q, q, una=0x1000, nxt=0x1000 + per_qp,
                         wqes=[(i, SEND, 1, 64, 0x1000 + i) for i in range(per_qp)]))
    for i in range(per_qp):
        for q in range(64):
            env.respond(100 + q, 0x1000 + i, ack(), pkt=(q + i) % 64)
    await wait_idle(env, limit=20000)
    env.compare()
    window = env.ack_cycles[len(env.ack_cycles) // 4:]
    rate = (window[-1] - window[0]) / (len(window) - 1)
    dut._log.info("%.2f cycles per ACK in steady state", rate)
    assert rate <= 13.0, f"{rate:.2f} cycles per ACK"


@cocotb.test()
async def nak_latency(dut):
    """A sequence-error NAK on an idle unit reaches the scheduler as a rewind within the cycles
    that the design's recovery budget gives this unit."""
    env = await start(dut, ready=(1.0, 1.0, 1.0))
    env.add_qp(RefQp(60, 3, una=0x500, nxt=0x520, wqes=[(0, WRITE, 1, 8192, 0x51F)]))
    await run_until(env, 20)
    env.respond(60, 0x508, NAK << 5, pkt=3)
    await wait_idle(env)
    env.compare()
    rewind = env.out[60]["retire"][0]
    latency = rewind["cycle"] - env.ack_cycles[-1]
    dut._log.info("NAK taken to rewind offered: %d cycles", latency)
    assert rewind["rewind"] and latency <= 12, latency


@cocotb.test()
async def acks_pass_read_wait(dut):
    """A READ's last response waits for its writes' answers, a host write latency of about 1 us,
    outside the shared stage: ACKs of other QPs that come behind it are retired long before. An
    atomic ACK of a third QP behind the ACKs waits for the READ's retirement, because its write
    would join the writes the READ waits for, and then for its own answer."""
    env = await start(dut, ready=(1.0, 1.0, 1.0), wr_latency=(320, 340))
    keys = {K1: (0x10000, 0x30000, 0x8000_0000)}
    env.add_qp(RefQp(80, 8, una=0x200, nxt=0x202, mtu=1, keys=keys, wqes=[
        Wqe(0, READ, 1, 512, 0x201, laddr=0x10000, lkey=K1)]))
    env.add_qp(RefQp(81, 9, una=0x300, nxt=0x301, keys=keys, wqes=[
        Wqe(0, FETCH_ADD, 1, 8, 0x300, laddr=0x20010, lkey=K1)]))
    for q in range(4):
        env.add_qp(RefQp(90 + q, 10 + q, una=0x400, nxt=0x402,
                         wqes=[(0, SEND, 1, 64, 0x400), (1, WRITE, 1, 64, 0x401)]))
    env.read_resp(80, 0x200, OP_READ_FIRST, pkt=1, payload=payload(256, 4))
    env.read_resp(80, 0x201, OP_READ_LAST, pkt=2, payload=payload(256, 5))
    for i in range(2):
        for q in range(4):
            env.respond(90 + q, 0x400 + i, ack(), pkt=4 + 4 * i + q)
    env.read_resp(81, 0x300, OP_ATOMIC_ACK, pkt=3, orig=0x1122_3344_5566_7788)
    await wait_idle(env, limit=5000)
    env.compare()
    answers = {qpn: [r["cycle"] for r in env.out[qpn]["retire"] if r["answer"]] for qpn in (80, 81)}
    assert all(len(a) == 1 for a in answers.values()), answers
    acks = [r["cycle"] for q in range(4) for r in env.out[90 + q]["retire"]]
    dut._log.info("last ACK retired at %d, READ at %d, atomic at %d, write answers at %s",
                  max(acks), answers[80][0], answers[81][0], env.answer_cycles)
    assert max(acks) < answers[80][0], "ACKs of other QPs waited behind the READ's write answers"
    # Both writes of the READ are answered before its retirement, and the atomic's before its own
    assert len(env.answer_cycles) == 3, env.answer_cycles
    assert env.answer_cycles[1] < answers[80][0] < env.answer_cycles[2] < answers[81][0], \
        (env.answer_cycles, answers)


@cocotb.test()
async def nak_behind_acks(dut):
    """A sequence-error NAK right behind three ACKs of its QP, as a responder sends them after a
    held link. The lane keeps the QP's lock from one event to the next, so the four events take
    one lock, and the NAK's rewind is offered within the budget of design.rst from the cycle the
    NAK is taken: the event of its QP ahead of it in the lane (an ACK of one WQE, 9 cycles), the
    hand-over and its own grant, lookup and decision (5 cycles)."""
    env = await start(dut, ready=(1.0, 1.0, 1.0))
    env.add_qp(RefQp(66, 6, una=0x700, nxt=0x708,
                     wqes=[(i, WRITE, 1, 900, 0x700 + i) for i in range(8)]))
    await run_until(env, 20)
    for i in range(3):
        env.respond(66, 0x700 + i, ack(), pkt=10 + i)
    env.respond(66, 0x703, NAK << 5, pkt=13)
    await wait_idle(env)
    env.compare()
    rewind = [r for r in env.out[66]["retire"] if r["rewind"]]
    assert len(rewind) == 1, env.out[66]["retire"]
    latency = rewind[0]["cycle"] - env.ack_cycles[3]
    dut._log.info("NAK taken to rewind offered: %d cycles, %d locks", latency, len(env.holds))
    assert len(env.holds) == 1, f"{len(env.holds)} locks for four events of one QP"
    assert latency <= 14, latency


@cocotb.test()
async def chains_end(dut):
    """Other clients wait for a QP's line while a lane keeps its lock, so a chain ends after eight
    events, and a READ response or atomic ACK, which can wait for host memory, is never chained:
    ten back-to-back ACKs of one QP take two locks, and two atomic ACKs of another take two."""
    env = await start(dut, ready=(1.0, 1.0, 1.0))
    keys = {K1: (0x10000, 0x30000, 0x8000_0000)}
    env.add_qp(RefQp(67, 7, una=0x800, nxt=0x80A,
                     wqes=[(i, SEND, 1, 64, 0x800 + i) for i in range(10)]))
    env.add_qp(RefQp(68, 8, una=0x900, nxt=0x902, keys=keys, wqes=[
        Wqe(0, FETCH_ADD, 1, 8, 0x900, laddr=0x20020, lkey=K1),
        Wqe(1, CMP_SWAP, 1, 8, 0x901, laddr=0x20028, lkey=K1)]))
    await run_until(env, 20)
    for i in range(10):
        env.respond(67, 0x800 + i, ack(), pkt=i)
    await wait_idle(env)
    locks_acks = len(env.holds)
    env.read_resp(68, 0x900, OP_ATOMIC_ACK, pkt=20, orig=0x55)
    env.read_resp(68, 0x901, OP_ATOMIC_ACK, pkt=21, orig=0x66)
    await wait_idle(env)
    env.compare()
    assert (locks_acks, len(env.holds) - locks_acks) == (2, 2), (locks_acks, env.holds)


@cocotb.test()
async def mixed_rate(dut):
    """The ACK rate holds while UC completions for other QPs come in at half the ACK rate."""
    env = await start(dut, ready=(1.0, 1.0, 1.0))
    per_qp = 4
    for q in range(64):
        env.add_qp(RefQp(100 + q, q, una=0x1000, nxt=0x1000 + per_qp,
                         wqes=[(i, SEND, 1, 64, 0x1000 + i) for i in range(per_qp)]))
    for q in range(32):
        env.add_qp(RefQp(300 + q, 64 + q, una=0, nxt=0, svc=UC))
    for i in range(per_qp):
        for q in range(64):
            env.respond(100 + q, 0x1000 + i, ack(), pkt=(q + i) % 64)
            if q % 2:
                env.complete(300 + q // 2, i, SEND, 1, 64)
    await wait_idle(env, limit=20000)
    env.compare()
    window = env.ack_cycles[len(env.ack_cycles) // 4:]
    rate = (window[-1] - window[0]) / (len(window) - 1)
    dut._log.info("%.2f cycles per ACK with completions beside them", rate)
    assert rate <= 13.0, f"{rate:.2f} cycles per ACK"


@cocotb.test()
async def random_responses(dut):
    """Random ACKs, NAKs and RNR NAKs in and out of range on eight QPs, with a slow and uneven
    context cache and scheduler, against the model."""
    env = await start(dut, seed=7, lock_latency=11, rec_latency=5, ready=(0.5, 0.5, 0.4))
    rng = random.Random(11)
    qps = []
    for q in range(8):
        una = rng.choice([0, 0xFFFFF0, rng.randrange(1 << 24)])
        wqes, psn = [], una
        for i in range(40):
            psn = (psn + rng.randrange(1, 4)) & M
            wqes.append((i, rng.choice([SEND, WRITE]), rng.randrange(2), rng.randrange(4096), psn))
        nxt = (psn + 1) & M
        qps.append(env.add_qp(RefQp(200 + q, 20 + q, una=una, nxt=nxt, wqes=wqes, sig_all=q % 3 == 0,
                                    retry=rng.randrange(8), rnr_retry=rng.choice([1, 3, 7]),
                                    timeout=0)))
    syndromes = [ack()] * 10 + [NAK << 5] * 4 + [RNR << 5 | c for c in (1, 5, 17)] + \
        [NAK << 5 | 1, NAK << 5 | 2, 0x45]
    for i in range(400):
        qp = rng.choice(qps)
        span = (qp.live_next - qp.req["una_psn"]) & M
        psn = (qp.req["una_psn"] + rng.randrange(-2, min(span, 5) + 2)) & M
        env.respond(qp.qpn, psn, rng.choice(syndromes), pkt=i % 64)
        if i % 50 == 49:
            await wait_idle(env, limit=20000)
    await wait_idle(env, limit=20000)
    env.compare()
    assert len(env.freed) == 400
    got = {bit: env.counts[("got", bit)] for bit in (CNT_ACK_DROPS, CNT_REWINDS, CNT_RNR_WAITS)}
    errors = sum(len(o["err"]) for o in env.out.values())
    cqes = sum(len(o["cqe"]) for o in env.out.values())
    dut._log.info("counts %s, %d errors, %d CQEs", got, errors, cqes)
    assert all(got.values()) and errors and cqes, "the mix missed a kind of outcome"
