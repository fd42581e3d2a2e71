"""Host memory, DMA port model and struct packing for the context-cache tests."""

import random

# Packed struct layouts, first field most significant
CTX_REQ = [("op", 4), ("kind", 2), ("num", 16), ("line", 10), ("wr_banks", 3), ("wdata", 768)]
CTX_RSP = [("status", 2), ("line", 10), ("rdata", 768)]
DMA_RD_REQ = [("addr", 64), ("len", 13), ("cookie", 12), ("land_odd", 1)]
DMA_RD_RSP = [("client", 4), ("cookie", 12), ("beat", 6), ("last", 1), ("ticket_valid", 1),
              ("ticket", 7), ("data", 512), ("error", 1)]
DMA_WR_REQ = [("addr", 64), ("len", 13), ("src_off", 6), ("fence", 1), ("cookie", 12)]
DMA_WR_BEAT = [("data", 512), ("last", 1)]
CFG = [("lid", 16), ("lmc", 3), ("qp_limit", 17), ("timer_tick", 16), ("recovery_lead", 16),
       ("qpc_base", 64), ("cqc_base", 64), ("srqc_base", 64), ("ah_base", 64), ("key_base", 64),
       ("resp_ring_base", 64), ("defer_send_base", 64), ("defer_read_base", 64),
       ("defer_read_log_size", 5), ("enable", 1)]
AH_REQ = [("ahn", 16)]
AH_RSP = [("bad", 1), ("ah", 256)]
CQE_REQ = [("cqn", 16), ("qpn", 16), ("wqe_idx", 16), ("opcode", 8), ("status", 8),
           ("byte_len", 32), ("imm_inv", 32), ("imm_valid", 1), ("inv_valid", 1), ("is_recv", 1),
           ("solicited", 1), ("grh", 1), ("src_qp", 24), ("slid", 16), ("sl", 4), ("pkey_index", 4),
           ("place_tag", 8)]
CQC = [("rsvd", 133), ("eqn", 8), ("arm", 2), ("in_error", 1), ("disc_count", 16), ("ci", 16),
       ("pi", 16), ("log_size", 5), ("base", 59)]
CQE = [("owner", 1), ("rsvd0", 7), ("rsvd1", 64), ("place_tag", 8), ("rsvd2", 4), ("pkey_index", 4), ("sl", 4),
       ("rsvd3", 4), ("slid", 16), ("src_qp", 24), ("imm_inv", 32), ("byte_len", 32),
       ("wqe_idx", 16), ("qpn", 16), ("rsvd4", 3), ("grh", 1), ("solicited", 1), ("is_recv", 1),
       ("inv_valid", 1), ("imm_valid", 1), ("status", 8), ("opcode", 8)]
QP_ERR = [("qpn", 16), ("cause", 4), ("msg_open", 1)]
QP_FLUSH = [("qpn", 16), ("fatal", 1), ("cause", 4), ("sq_from", 16), ("sq_to", 16),
            ("send_cqn", 16), ("rq_from", 16), ("rq_to", 16), ("recv_cqn", 16), ("recv_failed", 1),
            ("last_wqe", 1),
            ("ring_error", 1)]

DMA_CLIENT_CTX = 0


def width(layout):
    return sum(w for _, w in layout)


def pack(layout, values):
    word = 0
    for name, w in layout:
        v = values.get(name, 0)
        assert 0 <= v < (1 << w), f"{name}={v:#x} does not fit {w} bits"
        word = (word << w) | v
    return word


def unpack(layout, word):
    out = {}
    for name, w in reversed(layout):
        out[name] = word & ((1 << w) - 1)
        word >>= w
    return out


def fold(num, bits):
    """Xor of the bits-wide slices of a 16-bit number."""
    s = 0
    for base in range(0, 16, bits):
        s ^= (num >> base) & ((1 << bits) - 1)
    return s


def qp_set(qpn, sets):
    return fold(qpn, sets.bit_length() - 1)


class HostMemory:
    """Sparse byte memory; lines never written hold seeded random bytes."""

    def __init__(self, seed):
        self.seed = seed
        self.lines = {}

    def line(self, addr):
        base = addr & ~63
        if base not in self.lines:
            self.lines[base] = bytearray(random.Random(base * 7919 + self.seed).randbytes(64))
        return self.lines[base]

    def read(self, addr, length):
        return bytes(self.line(a)[a & 63] for a in range(addr, addr + length))

    def write(self, addr, data):
        for i, b in enumerate(data):
            self.line(addr + i)[(addr + i) & 63] = b


class DmaModel:
    """The context cache's DMA read and write ports, with random latency and stalls."""

    def __init__(self, mem, rng, check_read, check_write, prefix="ctx", rd_client=DMA_CLIENT_CTX):
        self.mem = mem
        self.rng = rng
        self.check_read = check_read
        self.check_write = check_write
        self.prefix = prefix
        self.rd_client = rd_client
        self.errors = []
        self.reads_pending = []
        self.stream = []
        self.writes_pending = []  # requests waiting for beats
        self.outstanding = []  # (start, end, done_time, cookie)
        self.rd_ready = 0
        self.wr_req_ready = 0
        self.wr_beat_ready = 0
        self.reads = 0
        self.writes = 0
        self.max_outstanding_reads = 0
        self.write_log = []
        # The host answers reads and writes of these addresses with an error
        self.fail_read = lambda addr: False
        self.fail_write = lambda addr: False

    def busy(self):
        return bool(self.reads_pending or self.stream or self.writes_pending or self.outstanding)

    def overlaps(self, addr, length):
        first, last = addr & ~63, (addr + length - 1) & ~63
        for start, end, _, _ in self.outstanding:
            if start <= last and first <= end:
                return True
        return False

    def drive(self, dut, now):
        """Inputs for this cycle: response beats, done pulses and ready levels."""
        p = self.prefix
        rng = self.rng
        for r in self.reads_pending:
            if r["snap"] is None and not self.overlaps(r["req"]["addr"], r["req"]["len"]):
                a = r["req"]["addr"]
                first = a & ~63
                count = ((a & 63) + r["req"]["len"] + 63) // 64
                r["snap"] = [self.mem.read(first + 64 * i, 64) for i in range(count)]
        if not self.stream:
            ready = [r for r in self.reads_pending if r["snap"] is not None and r["ready"] <= now]
            if ready:
                r = min(ready, key=lambda x: x["ready"])
                self.reads_pending.remove(r)
                n = len(r["snap"])
                error = int(self.fail_read(r["req"]["addr"]))
                for i, data in enumerate(r["snap"]):
                    self.stream.append(dict(client=self.rd_client, cookie=r["req"]["cookie"],
                                            beat=i, last=int(i == n - 1), error=error,
                                            data=int.from_bytes(data, "little")))
        if self.stream and rng.random() < 0.85:
            beat = self.stream.pop(0)
            dut.dma_rd_rsp_valid_i.value = 1
            dut.dma_rd_rsp_i.value = pack(DMA_RD_RSP, beat)
        elif rng.random() < 0.1:
            # Another client's beat on the shared bus
            dut.dma_rd_rsp_valid_i.value = 1
            dut.dma_rd_rsp_i.value = pack(DMA_RD_RSP, dict(client=3, cookie=rng.getrandbits(12),
                                                           last=1, data=rng.getrandbits(512)))
        else:
            dut.dma_rd_rsp_valid_i.value = 0
        self.rd_ready = int(rng.random() < 0.7)
        getattr(dut, f"{p}_dma_rd_req_ready_i").value = self.rd_ready

        self.wr_req_ready = int(rng.random() < 0.6)
        self.wr_beat_ready = int(bool(self.writes_pending) and rng.random() < 0.7)
        getattr(dut, f"{p}_dma_wr_req_ready_i").value = self.wr_req_ready
        getattr(dut, f"{p}_dma_wr_beat_ready_i").value = self.wr_beat_ready

        done = [o for o in self.outstanding if o[2] is not None and o[2] <= now]
        if done:
            o = done[0]
            self.outstanding.remove(o)
            getattr(dut, f"dma_{p}_wr_done_i").value = 1
            getattr(dut, f"dma_{p}_wr_done_cookie_i").value = o[3]
            getattr(dut, f"dma_{p}_wr_done_error_i").value = int(self.fail_write(o[0]))
        else:
            getattr(dut, f"dma_{p}_wr_done_i").value = 0
            getattr(dut, f"dma_{p}_wr_done_error_i").value = 0

    def sample(self, dut, now):
        """Transfers that the coming rising edge completes."""
        p = self.prefix
        rng = self.rng
        if self.rd_ready and int(getattr(dut, f"{p}_dma_rd_req_valid_o").value):
            req = unpack(DMA_RD_REQ, int(getattr(dut, f"{p}_dma_rd_req_o").value))
            self.check_read(req["addr"], req["len"])
            self.reads += 1
            self.reads_pending.append(dict(req=req, snap=None,
                                           ready=now + rng.randrange(8, 90)))
            self.max_outstanding_reads = max(self.max_outstanding_reads, len(self.reads_pending))
        if self.wr_beat_ready and int(getattr(dut, f"{p}_dma_wr_beat_valid_o").value):
            beat = unpack(DMA_WR_BEAT, int(getattr(dut, f"{p}_dma_wr_beat_o").value))
            waiting = [w for w in self.writes_pending if len(w["beats"]) < w["need"]]
            if not waiting:
                self.errors.append(f"cycle {now}: write beat without a request")
            else:
                w = waiting[0]
                w["beats"].append(beat)
                if beat["last"] != int(len(w["beats"]) == w["need"]):
                    self.errors.append(f"cycle {now}: write beat last flag wrong")
                if len(w["beats"]) == w["need"]:
                    raw = b"".join(b["data"].to_bytes(64, "little") for b in w["beats"])
                    data = raw[w["src_off"]:w["src_off"] + w["len"]]
                    self.check_write(w["addr"], w["len"], w["cookie"])
                    self.write_log.append((now, w["addr"], data, w["fence"]))
                    self.mem.write(w["addr"], data)
                    self.writes += 1
                    self.writes_pending.remove(w)
                    for o in self.outstanding:
                        if o[2] is None and o[0] == w["addr"] & ~63:
                            o[2] = now + rng.randrange(3, 40)
                            break
        if self.wr_req_ready and int(getattr(dut, f"{p}_dma_wr_req_valid_o").value):
            req = unpack(DMA_WR_REQ, int(getattr(dut, f"{p}_dma_wr_req_o").value))
            req["beats"] = []
            req["need"] = (req["src_off"] + req["len"] + 63) // 64
            req["accepted"] = now
            self.writes_pending.append(req)
            self.outstanding.append([req["addr"] & ~63, (req["addr"] + req["len"] - 1) & ~63,
                                     None, req["cookie"]])
