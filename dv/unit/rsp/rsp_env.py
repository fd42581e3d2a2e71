"""Models around the responder: parser, context cache, translation, DMA and the sinks."""

import random
from collections import deque

from memory import SparseMem
from pkgdefs import PKG_DEFS as P

S = P.struct
RX_DESC = S("rx_desc_t")
CTX_REQ = S("ctx_req_t")
CTX_RSP = S("ctx_rsp_t")
QPC = S("qpc_t")
SRQC = S("srqc_t")
AH = S("ah_t")
AH_RSP = S("ah_rsp_t")
DMA_RD_REQ = S("dma_rd_req_t")
DMA_RD_RSP = S("dma_rd_rsp_t")
DMA_WR_REQ = S("dma_wr_req_t")
DMA_WR_BEAT = S("dma_wr_beat_t")
MTT_REQ = S("mtt_req_t")
MTT_RSP = S("mtt_rsp_t")
MTT_INV_REQ = S("mtt_inv_req_t")
TX_JOB = S("tx_job_t")
CQE_REQ = S("cqe_req_t")
QP_ERR = S("qp_err_req_t")
RDR_REQ = S("rsp_rdr_req_t")
RETIRE = S("rdr_rsp_retire_t")

BANK = 256
BANK_MASK = (1 << BANK) - 1
RX_WORDS = P.RxBufWords
RX_SLOTS = P.RxPktSlots
PAGE = 4096


def bits(value):
    return int(value)


class Knobs:
    """Latency and backpressure settings, changed per test phase."""

    def __init__(self, stress=True):
        self.set(stress)

    def set(self, stress):
        self.stress = stress
        self.ready = 0.7 if stress else 1.0
        self.ctx_latency = (1, 5) if stress else (2, 2)
        self.mtt_latency = (1, 6) if stress else (3, 3)
        self.ah_latency = (1, 4) if stress else (2, 2)
        self.rd_latency = (20, 90) if stress else (330, 340)
        self.wr_done_latency = (5, 40)
        self.noise = 0.1 if stress else 0.0


class Keys:
    """Memory regions for the translation model and the reference."""

    def __init__(self, rng):
        self.regions = {}
        self.rng = rng

    def add(self, key, pd, base_va, length, phys_base, local_write=False, remote_write=False,
            remote_read=False, remote_atomic=False, shuffle=True):
        pages = (length + PAGE - 1) // PAGE
        order = list(range(pages))
        if shuffle:
            self.rng.shuffle(order)
        self.regions[key] = dict(pd=pd, base=base_va, length=length, lw=local_write, rw=remote_write,
                                 rr=remote_read, ra=remote_atomic, frames=[phys_base + o * PAGE for o in order])

    def phys(self, key, va):
        r = self.regions[key]
        page, off = divmod(va - r["base"], PAGE)
        return r["frames"][page] + off

    def may_invalidate(self, key, pd):
        """A SEND with Invalidate needs a known region of the QP's PD with a remote right."""
        r = self.regions.get(key)
        return r is not None and r["pd"] == pd and r["rw"]

    def translate(self, key, va, length, pd, remote_write, right=None):
        r = self.regions.get(key)
        if r is None or r["pd"] != pd:
            return False, []
        if right is None:
            right = "rw" if remote_write else "lw"
        if not r[right]:
            return False, []
        if va < r["base"] or va + length > r["base"] + r["length"]:
            return False, []
        if length == 0:
            return True, []
        first = min(length, PAGE - (va % PAGE))
        segs = [(self.phys(key, va), first)]
        if first < length:
            segs.append((self.phys(key, va + first), length - first))
        return True, segs


class Bench:
    """Drives every port of cps_rsp once per clock, at the falling edge."""

    def __init__(self, dut, rng, keys, mem, knobs):
        self.dut = dut
        self.rng = rng
        self.keys = keys
        self.mem = mem
        self.knobs = knobs
        self.cycle = 0
        self.errors = []

        # Parser side
        self.pending = deque()
        self.outstanding = deque()
        self.rx_words = [0] * RX_WORDS
        self.rx_alloc = 0
        self.free_slots = deque(range(RX_SLOTS))
        self.desc_cur = None
        self.rd_pipe = deque([None, None])
        self.accepted = 0
        self.first_accept = None

        # Context cache
        self.qpc = {}
        self.srqc = {}
        self.ah = {}
        self.ctx_busy = None
        self.srq_busy = None
        self.ctx_lock_qp = None
        self.ctx_lock_srq = None
        self.ctx_stats = dict(lock=0, peek=0, peek_while_locked=0, write=0, srq=0)

        # Address handles and translation
        self.ah_busy = None
        self.mtt_queue = deque()
        self.mtt_count = 0
        self.mtt_log = []
        self.mtt_most = 0
        # Invalidations by SEND with Invalidate, answered by the rule of the interface
        self.inv_due = None
        self.inv_ok = False
        self.inv_requests = []
        # The translation unit takes no invalidation while this is set
        self.inv_hold = False
        self.mtt_held = 0

        # DMA
        self.rd_reqs = []
        self.rd_count = 0
        self.rings = []
        self.wr_reqs = deque()
        self.wr_cur = None
        self.wr_done = []
        self.writes = []
        self.noise_beat = 0
        # While set, the host answers every placement write with an error
        self.fail_writes = False
        # While set, the completion unit takes no CQE, or the read responder no request
        self.cqe_hold = False
        self.rdr_hold = False

        # Read responder: requests taken, and notes to send back one a cycle. With rdr_echo
        # set, an ACK or NAK sent there is taken as sent on the link at once: it joins acks,
        # and an error NAK gets its retire note.
        self.rdr_reqs = []
        self.rdr_echo = True
        self.retires = deque()
        self.atomic_dones = deque()

        # Sinks
        self.acks = []
        self.cqes = []
        self.cqe_times = []
        self.errs = []
        self.srq_events = []
        self.counters = {}
        self.frees = 0
        self.cqe_check = None
        self.last_activity = 0

    # ------------------------------------------------------------------
    # Helpers
    # ------------------------------------------------------------------
    def fail(self, msg):
        self.errors.append(f"cycle {self.cycle}: {msg}")

    def lat(self, span):
        return self.cycle + self.rng.randint(*span)

    def rdy(self):
        return 1 if self.rng.random() < self.knobs.ready else 0

    def line_of(self, kind, num):
        return (num * 7 + kind * 300) % 1000

    def qpc_get(self, qpn):
        return QPC.unpack(self.qpc[qpn])

    def qpc_set_fields(self, qpn, **fields):
        self.qpc[qpn] = self.qpc[qpn] | 0  # keep int
        word = self.qpc[qpn]
        for name, value in fields.items():
            bank, fname = name.split("__")
            pos, width, sub = QPC.fields[bank]
            bank_word = (word >> pos) & ((1 << width) - 1)
            fpos, fwidth, _ = sub.fields[fname]
            bank_word &= ~(((1 << fwidth) - 1) << fpos)
            bank_word |= (value & ((1 << fwidth) - 1)) << fpos
            word &= ~(((1 << width) - 1) << pos)
            word |= bank_word << pos
        self.qpc[qpn] = word

    def srq_set_fields(self, srqn, **fields):
        d = SRQC.unpack(self.srqc[srqn])
        d.update(fields)
        self.srqc[srqn] = SRQC.pack(**d)

    def idle(self):
        return (not self.pending and not self.outstanding and self.desc_cur is None and not self.retires
                and self.ctx_lock_qp is None and self.wr_cur is None and not self.wr_reqs
                and self.inv_due is None and not bits(self.dut.rsp_mtt_inv_req_valid_o.value)
                and not bits(self.dut.rsp_cqe_req_valid_o.value)
                and self.cycle - self.last_activity > 30)

    # ------------------------------------------------------------------
    # Parser: descriptors, receive buffer and frees
    # ------------------------------------------------------------------
    def queue_packet(self, pkt):
        self.pending.append(pkt)

    def _rx_used(self):
        return sum(p["nwords"] for p in self.outstanding)

    def _place_packet(self, pkt):
        pay = pkt["payload"]
        off = pkt.get("pay_off", self.rng.randrange(64))
        nwords = max(1, (off + len(pay) + 63) // 64)
        if not self.free_slots or self._rx_used() + nwords > RX_WORDS:
            return None
        slot = self.free_slots.popleft()
        word = self.rx_alloc
        self.rx_alloc = (self.rx_alloc + nwords) % RX_WORDS
        data = bytearray(self.rng.randbytes(nwords * 64))
        data[off:off + len(pay)] = pay
        for i in range(nwords):
            self.rx_words[(word + i) % RX_WORDS] = int.from_bytes(data[i * 64:(i + 1) * 64], "little")
        pkt = dict(pkt, slot=slot, word=word, nwords=nwords, pay_off=off, freed=False,
                   words=set((word + i) % RX_WORDS for i in range(nwords)))
        desc = RX_DESC.pack(
            pkt=slot, word=word, pay_off=off, pay_len=len(pay), qpn=pkt["qpn"],
            slid=pkt["slid"], sl=pkt.get("sl", 0), pkey_index=pkt.get("pkey_index", 0),
            imm_ieth=pkt.get("imm", 0),
            bth=dict(opcode=pkt["opcode"], se=pkt["se"], ack_req=pkt["ack_req"], psn=pkt["psn"],
                     dest_qp=pkt["qpn"], pad_cnt=(-len(pay)) % 4),
            reth=dict(va=pkt.get("va", 0), rkey=pkt.get("rkey", 0), dma_len=pkt.get("dma_len", 0)),
            deth=dict(src_qp=pkt.get("src_qp", 0), qkey=pkt.get("qkey", 0)),
            atomic_eth=pkt.get("atomic_eth", dict(va=0)))
        pkt["desc"] = desc
        return pkt

    def step_parser(self):
        dut = self.dut
        # Descriptor channel: what is driven now is taken at the next rising
        # edge if the responder's ready, which depends only on its state, is high
        if self.desc_cur is None and self.pending:
            placed = self._place_packet(self.pending[0])
            if placed is not None:
                self.pending.popleft()
                self.desc_cur = placed
                self.outstanding.append(placed)
        if self.desc_cur is not None:
            dut.rxp_rsp_desc_valid_i.value = 1
            dut.rxp_rsp_desc_i.value = self.desc_cur["desc"]
            if bits(dut.rxp_rsp_desc_ready_o.value):
                self.accepted += 1
                if self.first_accept is None:
                    self.first_accept = self.cycle
                self.desc_cur = None
                self.last_activity = self.cycle
        else:
            dut.rxp_rsp_desc_valid_i.value = 0

        # Read data two cycles after acceptance
        data_word = self.rd_pipe.popleft()
        if data_word is not None:
            dut.rxp_rsp_rd_data_i.value = self.rx_words[data_word]
        else:
            dut.rxp_rsp_rd_data_i.value = self.rng.getrandbits(512)
        ready = self.rdy()
        dut.rsp_rxp_rd_ready_i.value = ready
        nxt = None
        if bits(dut.rsp_rxp_rd_valid_o.value) and ready:
            word = bits(dut.rsp_rxp_rd_o.value)
            owner = [p for p in self.outstanding if word in p["words"] and not p["freed"]]
            if not owner:
                self.fail(f"read of receive buffer word {word} outside a live packet")
            nxt = word
        self.rd_pipe.append(nxt)

        # Frees
        if bits(dut.rsp_rxp_free_valid_o.value):
            slot = bits(dut.rsp_rxp_free_pkt_o.value)
            live = [p for p in self.outstanding if not p["freed"] and p["slot"] == slot]
            if not live:
                self.fail(f"free of packet slot {slot} that is not held")
            else:
                # Packets of other QPs may pass a SEND or WRITE held behind an atomic, but
                # those of one QP are freed in arrival order
                p = live[0]
                first = next(q for q in self.outstanding if not q["freed"] and q["qpn"] == p["qpn"])
                if p is not first:
                    self.fail(f"packet slot {slot} of QP {p['qpn']} freed out of order")
                p["freed"] = True
                self.frees += 1
                self.last_activity = self.cycle
            while self.outstanding and self.outstanding[0]["freed"]:
                done = self.outstanding.popleft()
                self.free_slots.append(done["slot"])

    # ------------------------------------------------------------------
    # Context cache: the responder's client for QP lines and peeks, and its
    # client for SRQ lines, which is asked while the QP line is held
    # ------------------------------------------------------------------
    def step_ctx(self):
        self.ctx_busy = self._step_ctx_port("rsp_ctx_req", "ctx_rsp_rsp", self.ctx_busy, srq=False)
        self.srq_busy = self._step_ctx_port("rsp_ctx_srq_req", "ctx_rsp_srq_rsp", self.srq_busy,
                                            srq=True)

    def _step_ctx_port(self, req_name, rsp_name, busy, srq):
        dut = self.dut
        if busy is not None and self.cycle >= busy[0]:
            getattr(dut, rsp_name + "_valid_i").value = 1
            getattr(dut, rsp_name + "_i").value = busy[1]
            busy = None
        else:
            getattr(dut, rsp_name + "_valid_i").value = 0
        ready = self.rdy()
        getattr(dut, req_name + "_ready_i").value = ready
        if bits(getattr(dut, req_name + "_valid_o").value) and ready:
            if busy is not None:
                self.fail(f"second request on {req_name} while one is outstanding")
            req = CTX_REQ.unpack(bits(getattr(dut, req_name + "_o").value))
            if (req["kind"] == P.CtxKindSrq) != srq:
                self.fail(f"context kind {req['kind']} on {req_name}")
            rsp = self._ctx_apply(req)
            busy = (self.lat(self.knobs.ctx_latency), CTX_RSP.pack(**rsp))
            self.last_activity = self.cycle
        return busy

    def _check_unused_fields(self, req):
        """A peek carries its kind and number alone, and an SRQ write is zero above its one bank."""
        if req["op"] == P.CtxOpPeek and (req["line"] or req["wr_banks"] or req["wdata"]):
            self.fail(f"peek with line {req['line']:#x}, banks {req['wr_banks']:#x} or data set")
        if req["op"] == P.CtxOpWriteUnlock and req["kind"] != P.CtxKindQp and req["wdata"] >> BANK:
            self.fail(f"context op {req['op']} kind {req['kind']} with data above the first bank")

    def _ctx_apply(self, req):
        op, kind, num, line = req["op"], req["kind"], req["num"], req["line"]
        self._check_unused_fields(req)
        ok = dict(status=P.CtxRspOk, line=0, rdata=0)
        if op == P.CtxOpPeek:
            self.ctx_stats["peek"] += 1
            if self.ctx_lock_qp is not None:
                self.ctx_stats["peek_while_locked"] += 1
                self.fail("peek while the responder holds a QP lock")
            if kind != P.CtxKindQp or num not in self.qpc:
                return dict(status=P.CtxRspBadNum, line=0, rdata=0)
            return dict(ok, line=self.line_of(kind, num), rdata=self.qpc[num])
        if op == P.CtxOpLock:
            if kind == P.CtxKindQp:
                self.ctx_stats["lock"] += 1
                if self.ctx_lock_qp is not None:
                    self.fail("QP lock while holding one")
                if num not in self.qpc:
                    return dict(status=P.CtxRspBadNum, line=0, rdata=0)
                self.ctx_lock_qp = num
                return dict(ok, line=self.line_of(kind, num), rdata=self.qpc[num])
            if kind == P.CtxKindSrq:
                self.ctx_stats["srq"] += 1
                if self.ctx_lock_qp is None:
                    self.fail("SRQ lock without the QP lock")
                if self.ctx_lock_srq is not None:
                    self.fail("second SRQ lock")
                if num not in self.srqc:
                    return dict(status=P.CtxRspBadNum, line=0, rdata=0)
                self.ctx_lock_srq = num
                return dict(ok, line=self.line_of(kind, num), rdata=self.srqc[num])
            self.fail(f"lock of kind {kind}")
            return ok
        if op in (P.CtxOpWriteUnlock, P.CtxOpUnlock):
            if kind == P.CtxKindQp:
                if self.ctx_lock_qp != num or line != self.line_of(kind, num):
                    self.fail(f"unlock of QP {num} line {line} not held")
                if self.ctx_lock_srq is not None:
                    self.fail("QP unlocked before its SRQ")
                if op == P.CtxOpWriteUnlock:
                    self.ctx_stats["write"] += 1
                    word = self.qpc[num]
                    for bank in range(3):
                        if (req["wr_banks"] >> bank) & 1:
                            word &= ~(BANK_MASK << (BANK * bank))
                            word |= ((req["wdata"] >> (BANK * bank)) & BANK_MASK) << (BANK * bank)
                    self.qpc[num] = word
                self.ctx_lock_qp = None
            elif kind == P.CtxKindSrq:
                if self.ctx_lock_srq != num or line != self.line_of(kind, num):
                    self.fail(f"unlock of SRQ {num} not held")
                if op == P.CtxOpWriteUnlock:
                    if req["wr_banks"] != 1:
                        self.fail("SRQ write of banks other than 0")
                    self.srqc[num] = req["wdata"] & BANK_MASK
                self.ctx_lock_srq = None
            return ok
        self.fail(f"unexpected context op {op}")
        return ok

    def step_ah(self):
        dut = self.dut
        if self.ah_busy is not None and self.cycle >= self.ah_busy[0]:
            dut.ctx_rsp_ah_rsp_valid_i.value = 1
            dut.ctx_rsp_ah_rsp_i.value = self.ah_busy[1]
            self.ah_busy = None
        else:
            dut.ctx_rsp_ah_rsp_valid_i.value = 0
        ready = self.rdy() if self.ah_busy is None else 0
        dut.rsp_ctx_ah_req_ready_i.value = ready
        if bits(dut.rsp_ctx_ah_req_valid_o.value) and ready:
            ahn = bits(dut.rsp_ctx_ah_req_o.value)
            if ahn in self.ah:
                rsp = AH_RSP.pack(bad=0, ah=self.ah[ahn])
            else:
                rsp = AH_RSP.pack(bad=1)
            self.ah_busy = (self.lat(self.knobs.ah_latency), rsp)

    # ------------------------------------------------------------------
    # Translation
    # ------------------------------------------------------------------
    def step_mtt(self):
        dut = self.dut
        if self.mtt_queue and self.cycle >= self.mtt_queue[0][0]:
            dut.mtt_rsp_rsp_valid_i.value = 1
            dut.mtt_rsp_rsp_i.value = self.mtt_queue[0][1]
            if bits(dut.mtt_rsp_rsp_ready_o.value):
                self.mtt_queue.popleft()
        else:
            dut.mtt_rsp_rsp_valid_i.value = 0
        ready = self.rdy()
        dut.rsp_mtt_req_ready_i.value = ready
        if bits(dut.rsp_mtt_req_valid_o.value) and ready:
            word = bits(dut.rsp_mtt_req_o.value)
            req = MTT_REQ.unpack(word)
            self.mtt_count += 1
            remote = bool(req["remote"])
            need = MTT_REQ.get(word, "need")
            rights = {0b0001: "lw", 0b0010: "rw", 0b0100: "rr", 0b1000: "ra"}
            if need not in rights or (need == 0b0001) == remote:
                self.fail(f"{'remote' if remote else 'local'} lookup asks for rights {need:#x}")
            # A key check alone covers len_high:len bytes and is answered without a frame
            check = bool(req["check"])
            length = (req["len_high"] << P.PktLenW) | req["len"] if check else req["len"]
            ok, segs = self.keys.translate(req["key"], req["va"], length, req["pd"], remote,
                                           right=rights.get(need))
            self.mtt_log.append(dict(key=req["key"], va=req["va"], len=length, need=need, ok=ok,
                                     check=check))
            fields = dict(status=P.KeyOk if ok else P.KeyErrBounds)
            if ok and segs and not check:
                fields.update(seg0_addr=segs[0][0], seg0_len=segs[0][1])
                if len(segs) > 1:
                    fields.update(seg1_addr=segs[1][0], seg1_len=segs[1][1])
            # Translations go one at a time, while key checks alone may overlap
            if any(not entry[3] for entry in self.mtt_queue) or (self.mtt_queue and not check):
                self.fail(f"{'key check' if check else 'translation'} of {req['key']:#x} sent beside "
                          f"a translation")
            self.mtt_queue.append([self.lat(self.knobs.mtt_latency), MTT_RSP.pack(**fields), False, check])
            self.mtt_most = max(self.mtt_most, len(self.mtt_queue))

    def step_inv(self):
        dut = self.dut
        dut.mtt_rsp_inv_rsp_valid_i.value = 0
        if self.inv_due is not None and self.cycle >= self.inv_due:
            dut.mtt_rsp_inv_rsp_valid_i.value = 1
            dut.mtt_rsp_inv_rsp_i.value = int(self.inv_ok)
            self.inv_due = None
            self.last_activity = self.cycle
        ready = int(self.inv_due is None and not self.inv_hold and self.rdy())
        dut.rsp_mtt_inv_req_ready_i.value = ready
        dut.mtt_rsp_inv_accept_i.value = 0
        if bits(dut.rsp_mtt_inv_req_valid_o.value) and ready:
            req = MTT_INV_REQ.unpack(bits(dut.rsp_mtt_inv_req_o.value))
            dut.mtt_rsp_inv_accept_i.value = 1
            dut.mtt_rsp_inv_idx_i.value = req["key"] >> 8
            if not req["check_pd"]:
                self.fail(f"invalidation of {req['key']:#x} without the PD check")
            self.inv_requests.append((req["key"], req["pd"]))
            self.inv_ok = self.keys.may_invalidate(req["key"], req["pd"])
            self.inv_due = self.lat(self.knobs.mtt_latency) + 20

    def count_translations(self):
        """Every translation with segments is handed to the DMA or dropped, once."""
        dut = self.dut
        if not bits(dut.rst_n.value):
            self.mtt_held = 0
            return
        self.mtt_held += bits(dut.rsp_mtt_keep_o.value)
        self.mtt_held -= bits(dut.rsp_mtt_used_o.value) + bits(dut.rsp_mtt_drop_o.value)
        if self.mtt_held < 0:
            self.fail("more translations given back than were taken")

    # ------------------------------------------------------------------
    # DMA reads (receive WQEs) and writes (placement)
    # ------------------------------------------------------------------
    def step_dma_rd(self):
        dut = self.dut
        ready = self.rdy()
        dut.rsp_dma_rd_req_ready_i.value = ready
        if bits(dut.rsp_dma_rd_req_valid_o.value) and ready:
            req = DMA_RD_REQ.unpack(bits(dut.rsp_dma_rd_req_o.value))
            first = req["addr"] // 64
            last = (req["addr"] + req["len"] - 1) // 64
            beats = [self.mem.read(line * 64, 64) for line in range(first, last + 1)]
            self.rd_reqs.append(dict(time=self.lat(self.knobs.rd_latency), cookie=req["cookie"],
                                     beats=beats, next=0))
            self.rd_count += 1
            if req["len"] not in (32, 64) or req["addr"] % 32:
                self.fail(f"receive WQE read of {req['len']} B at {req['addr']:#x}")
            # Every read stays inside one receive ring that software allocated
            end = req["addr"] + req["len"]
            if not any(base <= req["addr"] and end <= base + size for base, size in self.rings):
                self.fail(f"receive WQE read of {req['len']} B at {req['addr']:#x} outside every ring")
        due = [r for r in self.rd_reqs if self.cycle >= r["time"]]
        if due and self.rng.random() >= self.knobs.noise:
            r = self.rng.choice(due)
            i = r["next"]
            beat = DMA_RD_RSP.pack(client=P.DmaClientRwqe, cookie=r["cookie"], beat=i,
                                   last=int(i == len(r["beats"]) - 1),
                                   data=int.from_bytes(r["beats"][i], "little"))
            r["next"] += 1
            if r["next"] == len(r["beats"]):
                self.rd_reqs.remove(r)
            dut.dma_rd_rsp_valid_i.value = 1
            dut.dma_rd_rsp_i.value = beat
        elif self.knobs.noise and self.rng.random() < self.knobs.noise:
            dut.dma_rd_rsp_valid_i.value = 1
            dut.dma_rd_rsp_i.value = DMA_RD_RSP.pack(client=P.DmaClientWqe, cookie=1, beat=0,
                                                     last=1, data=self.rng.getrandbits(512))
        else:
            dut.dma_rd_rsp_valid_i.value = 0

    def step_dma_wr(self):
        dut = self.dut
        ready = self.rdy()
        dut.rsp_dma_wr_req_ready_i.value = ready
        if bits(dut.rsp_dma_wr_req_valid_o.value) and ready:
            req = DMA_WR_REQ.unpack(bits(dut.rsp_dma_wr_req_o.value))
            if req["fence"]:
                self.fail("placement write with fence")
            if not 1 <= req["len"] <= 4096:
                self.fail(f"placement write of {req['len']} B")
            nbeats = (req["src_off"] + req["len"] + 63) // 64
            self.wr_reqs.append(dict(req, nbeats=nbeats, data=bytearray()))
            self.last_activity = self.cycle
        ready = self.rdy()
        dut.rsp_dma_wr_beat_ready_i.value = ready
        if bits(dut.rsp_dma_wr_beat_valid_o.value) and ready:
            beat = DMA_WR_BEAT.unpack(bits(dut.rsp_dma_wr_beat_o.value))
            if self.wr_cur is None:
                if not self.wr_reqs:
                    self.fail("write beat without a request")
                    return
                self.wr_cur = self.wr_reqs.popleft()
            cur = self.wr_cur
            cur["data"] += beat["data"].to_bytes(64, "little")
            done = len(cur["data"]) // 64 == cur["nbeats"]
            if beat["last"] != int(done):
                self.fail(f"write beat last={beat['last']} at beat {len(cur['data']) // 64}")
            if done:
                body = bytes(cur["data"][cur["src_off"]:cur["src_off"] + cur["len"]])
                self.mem.write(cur["addr"], body)
                self.writes.append((cur["addr"], body))
                self.wr_done.append((self.lat(self.knobs.wr_done_latency), cur["cookie"], self.fail_writes))
                self.wr_cur = None
        due = [d for d in self.wr_done if self.cycle >= d[0]]
        if due:
            self.wr_done.remove(due[0])
            dut.dma_rsp_wr_done_i.value = 1
            dut.dma_rsp_wr_done_cookie_i.value = due[0][1]
            dut.dma_rsp_wr_done_error_i.value = int(due[0][2])
        else:
            dut.dma_rsp_wr_done_i.value = 0
            dut.dma_rsp_wr_done_error_i.value = 0

    # ------------------------------------------------------------------
    # Sinks
    # ------------------------------------------------------------------
    def _echo_ack(self, req):
        syndrome = req["syndrome"]
        self.acks.append(dict(qpn=req["qpn"], epoch=req["epoch"], psn=req["psn"], dest_qp=req["remote_qpn"],
                              pkey_index=req["pkey_index"], aeth=dict(syndrome=syndrome, msn=req["msn"]),
                              opcode=P.OpAcknowledge, dlid=req["path"]["dlid"], sl=req["path"]["sl"],
                              pay_src=P.PaySrcNone, ack_req=0, via_rdr=True))
        code = syndrome & 0x1F
        if syndrome >> 5 == P.AethNak and code != P.NakPsnSeqError:
            self.retires.append(dict(qpn=req["qpn"], psn=req["psn"], duplicate=req["duplicate"], error=1,
                                     nak_code=code))

    def step_sinks(self):
        dut = self.dut
        if bits(dut.rsp_txb_ack_valid_o.value):
            self.acks.append(TX_JOB.unpack(bits(dut.rsp_txb_ack_job_o.value)))
            self.last_activity = self.cycle
        ready = int(self.rdy() and not self.rdr_hold)
        dut.rsp_rdr_req_ready_i.value = ready
        if bits(dut.rsp_rdr_req_valid_o.value) and ready:
            req = RDR_REQ.unpack(bits(dut.rsp_rdr_req_o.value))
            self.rdr_reqs.append(req)
            if self.rdr_echo and req["opcode"] == P.OpAcknowledge:
                self._echo_ack(req)
            self.last_activity = self.cycle
        dut.rdr_rsp_retire_valid_i.value = 0
        if self.retires:
            dut.rdr_rsp_retire_valid_i.value = 1
            dut.rdr_rsp_retire_i.value = RETIRE.pack(**self.retires.popleft())
            self.last_activity = self.cycle
        dut.rdr_rsp_atomic_done_valid_i.value = 0
        if self.atomic_dones:
            dut.rdr_rsp_atomic_done_valid_i.value = 1
            dut.rdr_rsp_atomic_done_qpn_i.value = self.atomic_dones.popleft()
            self.last_activity = self.cycle
        ready = int(self.rdy() and not self.cqe_hold)
        dut.rsp_cqe_req_ready_i.value = ready
        if bits(dut.rsp_cqe_req_valid_o.value) and ready:
            cqe = CQE_REQ.unpack(bits(dut.rsp_cqe_req_o.value))
            if self.cqe_check is not None:
                self.cqe_check(cqe)
            self.cqes.append(cqe)
            self.cqe_times.append(self.cycle)
            self.last_activity = self.cycle
        ready = self.rdy()
        dut.rsp_dbc_err_ready_i.value = ready
        if bits(dut.rsp_dbc_err_valid_o.value) and ready:
            self.errs.append(QP_ERR.unpack(bits(dut.rsp_dbc_err_o.value)))
        ready = self.rdy()
        dut.rsp_cqe_srq_ready_i.value = ready
        if bits(dut.rsp_cqe_srq_valid_o.value) and ready:
            self.srq_events.append(bits(dut.rsp_cqe_srq_o.value))
        cnt = bits(dut.rsp_cnt_inc_o.value)
        for i in range(P.NumCounters):
            if (cnt >> i) & 1:
                self.counters[i] = self.counters.get(i, 0) + 1

    def step(self):
        self.cycle += 1
        self.step_parser()
        self.step_ctx()
        self.step_ah()
        self.step_mtt()
        self.step_inv()
        self.step_dma_rd()
        self.step_dma_wr()
        self.step_sinks()

    def reset_inputs(self):
        dut = self.dut
        for name in ("rxp_rsp_desc_valid_i", "rsp_rxp_rd_ready_i", "rsp_ctx_req_ready_i",
                     "ctx_rsp_rsp_valid_i", "rsp_ctx_srq_req_ready_i", "ctx_rsp_srq_rsp_valid_i", "rsp_ctx_ah_req_ready_i", "ctx_rsp_ah_rsp_valid_i",
                     "rsp_dma_rd_req_ready_i", "dma_rd_rsp_valid_i", "rsp_dma_wr_req_ready_i",
                     "rsp_dma_wr_beat_ready_i", "dma_rsp_wr_done_i", "dma_rsp_wr_done_error_i",
                     "rsp_mtt_req_ready_i", "mtt_rsp_rsp_valid_i", "rsp_cqe_req_ready_i",
                     "rsp_dbc_err_ready_i", "rsp_cqe_srq_ready_i", "rsp_mtt_inv_req_ready_i",
                     "mtt_rsp_inv_rsp_valid_i", "rsp_rdr_req_ready_i", "rdr_rsp_retire_valid_i",
                     "rdr_rsp_atomic_done_valid_i", "dbc_epoch_note_valid_i", "rqc_epoch_note_valid_i",
                     "dbc_rsp_srq_gone_valid_i", "rdr_rsp_busy_i", "mtt_rsp_inv_accept_i"):
            getattr(dut, name).value = 0
        for name in ("rxp_rsp_desc_i", "rxp_rsp_rd_data_i", "ctx_rsp_rsp_i", "ctx_rsp_srq_rsp_i", "ctx_rsp_ah_rsp_i",
                     "dma_rd_rsp_i", "dma_rsp_wr_done_cookie_i", "mtt_rsp_rsp_i", "mtt_rsp_inv_rsp_i",
                     "rdr_rsp_retire_i", "rdr_rsp_atomic_done_qpn_i", "dbc_epoch_note_i", "rqc_epoch_note_i",
                     "dbc_rsp_srq_gone_i", "mtt_rsp_inv_idx_i"):
            getattr(dut, name).value = 0
