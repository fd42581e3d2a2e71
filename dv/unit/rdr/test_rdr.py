"""Unit tests of the read and atomic responder against host, translation, payload and builder models."""

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from runner import RTL, read_filelist, run  # noqa: E402
from rdr_ref import (ACK_SYNDROME, ATOMIC_ACK, ACKNOWLEDGE, COMPARE_SWAP, FETCH_ADD, NAK,  # noqa: E402
                     NAK_INVALID_REQUEST, NAK_REMOTE_ACCESS, NAK_REMOTE_OPERATIONAL, PSN_MOD, READ_REQUEST, RESP_LAST,
                     AtomicMemory, must_send, read_packets)

SEED_OFFSET = int(os.environ.get("CPS_SEED", "0"))
# Host reads on different AXI IDs pass each other only in the run that asks for it
REORDER_READS = os.environ.get("CPS_RDR_REORDER_READS", "") == "1"

PAGE = 4096
PHYS_PAGES = 512
CLIENT_RDR = 10
PAY_TICKETS = 128
KEY_OK, KEY_ERR_INDEX, KEY_ERR_PD, KEY_ERR_RIGHTS, KEY_ERR_BOUNDS = 0, 1, 3, 4, 5
REMOTE_READ, REMOTE_ATOMIC = 4, 8
REPLAY = 16
WINDOW = 32
LOCK_ENTRIES = 8
SLOT_BYTES = 32
# Resource rings sit in the last 16 pages of the host memory
RING_BASE = (PHYS_PAGES - 16) * PAGE
RESOURCES = int(os.environ.get("CPS_RESP_RESOURCES", "16"))
# The deferred request ring sits past the physical pages and the resource rings of QPNs up to 255,
# 128 B an entry
SPILL_BASE = (PHYS_PAGES + 64) * PAGE
SPILL_ENTRY = 128
SPILL_LOG = 6
SLOT_PENDING, SLOT_DONE = 1, 2


class Layout:
    """A packed struct, fields listed most significant first."""

    def __init__(self, *fields):
        self.fields = []
        for name, width in fields:
            if isinstance(width, Layout):
                self.fields += [(f"{name}_{sub}", w) for sub, w in width.fields]
            else:
                self.fields.append((name, width))
        self.width = sum(w for _, w in self.fields)

    def pack(self, values):
        word = 0
        for name, width in self.fields:
            value = values.get(name, 0)
            assert 0 <= value < (1 << width), f"{name}={value:#x} does not fit {width} bits"
            word = (word << width) | value
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


PATH = Layout(("dlid", 16), ("src_path_bits", 7), ("sl", 4), ("grh", 1), ("sgid_index", 4),
              ("dgid", 128), ("flow_label", 20), ("tclass", 8), ("hop_limit", 8))
RETH = Layout(("va", 64), ("rkey", 32), ("len", 32))
ATOMIC_ETH = Layout(("va", 64), ("rkey", 32), ("swap_add", 64), ("compare", 64))
REQ = Layout(("qpn", 16), ("epoch", 8), ("psn", 24), ("opcode", 5), ("duplicate", 1), ("resource_slot", 4),
             ("syndrome", 8), ("msn", 24),
             ("mtu", 3), ("pkey_index", 4), ("remote_qpn", 24), ("pd", 16), ("path", PATH), ("reth", RETH),
             ("atomic", ATOMIC_ETH))
JOB = Layout(("qpn", 16), ("epoch", 8), ("path", PATH), ("opcode", 8), ("se", 1), ("pkey_index", 4),
             ("dest_qp", 24), ("ack_req", 1), ("psn", 24), ("reth", 128), ("deth", 64), ("atomic_eth", 224),
             ("syndrome", 8), ("msn", 24), ("atomic_orig", 64), ("imm_ieth", 32), ("pay_src", 2),
             ("pay_ticket", 7), ("pay_offset", 6), ("pay_len", 13), ("cpl_valid", 1), ("cpl", 78))
MTT_REQ = Layout(("key", 32), ("va", 64), ("len", 13), ("pd", 16), ("need", 4), ("remote", 1),
                  ("check", 1), ("len_high", 19))
MTT_RSP = Layout(("status", 3), ("seg0_addr", 64), ("seg0_len", 13), ("seg1_addr", 64), ("seg1_len", 13))
PAY_REQ = Layout(("seg0_addr", 64), ("seg0_len", 13), ("seg1_addr", 64), ("seg1_len", 13), ("retx", 1))
RD_REQ = Layout(("addr", 64), ("len", 13), ("cookie", 12), ("land_odd", 1))
RD_RSP = Layout(("client", 4), ("cookie", 12), ("beat", 6), ("last", 1), ("ticket_valid", 1), ("ticket", 7),
                ("data", 512), ("error", 1))
WR_REQ = Layout(("addr", 64), ("len", 13), ("src_off", 6), ("fence", 1), ("cookie", 12))
WR_BEAT = Layout(("data", 512), ("last", 1))
SLOT = Layout(("rsvd", 72), ("nak_code", 5), ("atomic", 1), ("state", 2), ("psn", 24), ("msn", 24),
              ("va_orig", 64), ("rkey", 32), ("len", 32))
RETIRE = Layout(("qpn", 16), ("psn", 24), ("duplicate", 1), ("error", 1), ("nak_code", 5))
ERR = Layout(("qpn", 16), ("cause", 4), ("msg_open", 1))
HOST_BUS_ERROR = 10


def sig(handle):
    return int(handle.value)


def ring_request(image):
    """The request that a deferred request ring entry holds, lower beat first."""
    return REQ.unpack(int.from_bytes(image, "little") & ((1 << REQ.width) - 1))


class Host:
    """Physical memory, registered regions with scattered pages, and the translation rules."""

    def __init__(self, rng):
        self.rng = rng
        self.mem = bytearray(rng.randbytes(PHYS_PAGES * PAGE)) + bytearray(SPILL_BASE - PHYS_PAGES * PAGE
                                                                             + (SPILL_ENTRY << 16))
        self.regions = {}
        self.next_page = 0

    def register(self, rkey, base, length, pd, rights):
        """Regions get disjoint, shuffled physical pages; a huge one reuses its last 32."""
        count = min((base % PAGE + length + PAGE - 1) // PAGE, 32)
        assert self.next_page + count <= PHYS_PAGES - 16, "test regions use more than the host memory"
        pages = list(range(self.next_page, self.next_page + count))
        self.next_page += count
        self.rng.shuffle(pages)
        self.regions[rkey] = {"base": base, "length": length, "pd": pd, "rights": rights, "pages": pages}

    def phys(self, rkey, va):
        region = self.regions[rkey]
        page = (va // PAGE) - (region["base"] // PAGE)
        return region["pages"][page % len(region["pages"])] * PAGE + va % PAGE

    def read_virtual(self, rkey, va, size):
        data = bytearray()
        while size:
            chunk = min(size, PAGE - va % PAGE)
            addr = self.phys(rkey, va)
            data += self.mem[addr:addr + chunk]
            va += chunk
            size -= chunk
        return bytes(data)

    def check(self, req):
        region = self.regions.get(req["key"])
        if region is None:
            return KEY_ERR_INDEX, []
        if region["pd"] != req["pd"]:
            return KEY_ERR_PD, []
        if req["need"] & ~region["rights"]:
            return KEY_ERR_RIGHTS, []
        if req["va"] < region["base"] or req["va"] + req["len"] > region["base"] + region["length"]:
            return KEY_ERR_BOUNDS, []
        segments = []
        va, size = req["va"], req["len"]
        while size:
            chunk = min(size, PAGE - va % PAGE)
            segments.append((self.phys(req["key"], va), chunk))
            va += chunk
            size -= chunk
        return KEY_OK, segments

    def word(self, addr):
        return int.from_bytes(self.mem[addr:addr + 8], "little")

    def set_word(self, addr, value):
        self.mem[addr:addr + 8] = value.to_bytes(8, "little")


class Tb:
    """Models of every port around cps_rdr, each with its own random backpressure."""

    def __init__(self, dut, seed, busy=0.3, spill_log=SPILL_LOG):
        self.dut = dut
        self.spill_log = spill_log
        self.spill_writes = 0
        self.spill_reads = 0
        self.rng = random.Random(seed + SEED_OFFSET)
        self.read_rng = random.Random(f"reads-{seed + SEED_OFFSET}")
        self.busy = busy
        self.host = Host(self.rng)
        self.cycle = 0
        self.hold_reads = False
        self.reorder_reads = REORDER_READS
        self.read_errors = set()
        # Deferred request ring entries to fail once, by the (QPN, PSN) of the request they hold
        self.fail_ring_writes = set()
        self.fail_ring_reads = set()
        self.ring_images = {}
        self.failed_read_indices = []
        self.qp_errors = []
        self.ring_events = []
        self.ring_reads = 0
        self.slot_reads = 0
        self.outstanding = {}
        self.jobs = []
        self.popped = 0
        self.retires = []
        self.dup_drops = 0
        self.dup_misses = 0
        self.atomic_done = []
        self.tickets = {}
        self.reset_models()
        for layout, name in ((REQ, "rsp_rdr_req_i"), (JOB, "rdr_txb_rd_job_o"), (MTT_REQ, "rdr_mtt_req_o"),
                             (MTT_RSP, "mtt_rdr_rsp_i"), (PAY_REQ, "rdr_dma_pay_req_o"), (RD_REQ, "rdr_dma_rd_req_o"),
                             (RD_RSP, "dma_rd_rsp_i"), (WR_REQ, "rdr_dma_wr_req_o"), (WR_BEAT, "rdr_dma_wr_beat_o"),
                             (RETIRE, "rdr_rsp_retire_o")):
            assert len(getattr(dut, name)) == layout.width, f"{name} is {len(getattr(dut, name))} bits"
        for name in ("rsp_rdr_req_valid_i", "rsp_rdr_req_i", "rdr_mtt_req_ready_i", "mtt_rdr_rsp_valid_i",
                     "mtt_rdr_rsp_i", "rdr_dma_pay_req_ready_i", "dma_rdr_pay_ticket_i", "rdr_dma_rd_req_ready_i",
                     "dma_rd_rsp_valid_i", "dma_rd_rsp_i", "rdr_dma_wr_req_ready_i", "rdr_dma_wr_beat_ready_i",
                     "dma_rdr_wr_done_i", "dma_rdr_wr_done_error_i", "dma_rdr_wr_done_cookie_i",
                     "rdr_txb_rd_ready_i", "txb_rdr_rd_pop_i", "rsp_rdr_busy_qpn_i", "dbc_epoch_note_valid_i",
                     "dbc_epoch_note_i",
                     "rdr_dbc_err_ready_i", "rdr_cqe_ring_err_ready_i"):
            getattr(dut, name).value = 0
        dut.cfg_resp_ring_base_i.value = RING_BASE
        dut.cfg_defer_read_base_i.value = SPILL_BASE
        dut.cfg_defer_read_log_size_i.value = spill_log

    def reset_models(self):
        self.mtt_pending = []
        self.rd_pending = []
        self.wr_reqs = []
        self.wr_beats = []
        self.wr_pending = []
        self.locked = {}
        self.next_ticket = 0

    async def start(self):
        Clock(self.dut.clk, 3, unit="ns").start()
        self.dut.rst_n.value = 0
        for _ in range(5):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.tasks = [cocotb.start_soon(task()) for task in
                      (self._clock, self._readies, self._mtt, self._pay, self._reads, self._writes, self._builder,
                       self._notes)]

    def watchdog(self, cycles):
        async def run():
            for _ in range(cycles):
                await RisingEdge(self.dut.clk)
            assert False, f"watchdog: still running after {cycles} cycles"
        return cocotb.start_soon(run())

    async def _clock(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    def ready(self):
        return int(self.rng.random() >= self.busy)

    async def _readies(self):
        dut = self.dut
        while True:
            for name in ("rdr_mtt_req_ready_i", "rdr_dma_pay_req_ready_i", "rdr_dma_rd_req_ready_i",
                         "rdr_dma_wr_req_ready_i", "rdr_dma_wr_beat_ready_i", "rdr_txb_rd_ready_i",
                         "rdr_dbc_err_ready_i", "rdr_cqe_ring_err_ready_i"):
                getattr(dut, name).value = self.ready()
            if self.stall_builder:
                dut.rdr_txb_rd_ready_i.value = 0
            await RisingEdge(dut.clk)

    stall_builder = False

    async def _mtt(self):
        dut = self.dut
        presented = None
        while True:
            await FallingEdge(dut.clk)
            live = sig(dut.rst_n)
            rsp_fire = live and presented is not None and sig(dut.mtt_rdr_rsp_ready_o)
            req = None
            if live and sig(dut.rdr_mtt_req_valid_o) and sig(dut.rdr_mtt_req_ready_i):
                req = MTT_REQ.unpack(sig(dut.rdr_mtt_req_o))
            await RisingEdge(dut.clk)
            if not live:
                presented = None
                dut.mtt_rdr_rsp_valid_i.value = 0
                continue
            if rsp_fire:
                self.mtt_pending.pop(0)
                presented = None
            if req is not None:
                assert req["remote"] == 1
                status, segments = self.host.check(req)
                rsp = {"status": status}
                for index, (addr, length) in enumerate(segments):
                    rsp[f"seg{index}_addr"] = addr
                    rsp[f"seg{index}_len"] = length
                self.mtt_pending.append((self.cycle + self.rng.randint(2, 6), rsp))
            if (presented is None and self.mtt_pending and self.mtt_pending[0][0] <= self.cycle
                    and self.rng.random() >= self.busy):
                presented = self.mtt_pending[0][1]
            if presented is not None:
                dut.mtt_rdr_rsp_i.value = MTT_RSP.pack(presented)
            dut.mtt_rdr_rsp_valid_i.value = int(presented is not None)

    async def _pay(self):
        dut = self.dut
        while True:
            dut.dma_rdr_pay_ticket_i.value = self.next_ticket
            await FallingEdge(dut.clk)
            req = None
            if sig(dut.rst_n) and sig(dut.rdr_dma_pay_req_valid_o) and sig(dut.rdr_dma_pay_req_ready_i):
                req = PAY_REQ.unpack(sig(dut.rdr_dma_pay_req_o))
            await RisingEdge(dut.clk)
            if req is not None:
                assert req["retx"] == 0
                data = bytes(self.host.mem[req["seg0_addr"]:req["seg0_addr"] + req["seg0_len"]])
                data += bytes(self.host.mem[req["seg1_addr"]:req["seg1_addr"] + req["seg1_len"]])
                for addr in self.locked.values():
                    for seg in (0, 1):
                        start, length = req[f"seg{seg}_addr"], req[f"seg{seg}_len"]
                        assert not (length and start < addr + 8 and addr < start + length), \
                            f"payload read over {addr:#x} while an atomic holds it"
                assert self.next_ticket not in self.tickets, "ticket reused before the builder took it"
                self.tickets[self.next_ticket] = (req["seg0_addr"] % 64, data)
                self.next_ticket = (self.next_ticket + 1) % PAY_TICKETS

    async def _reads(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            live = sig(dut.rst_n)
            req = None
            if live and sig(dut.rdr_dma_rd_req_valid_o) and sig(dut.rdr_dma_rd_req_ready_i):
                req = RD_REQ.unpack(sig(dut.rdr_dma_rd_req_o))
            await RisingEdge(dut.clk)
            dut.dma_rd_rsp_valid_i.value = 0
            if not live:
                continue
            if req is not None and req["cookie"] & 0xC00 == 0x400:
                # A deferred request ring entry, two beats, once both its beats are taken
                assert req["len"] == SPILL_ENTRY and (req["addr"] - SPILL_BASE) % SPILL_ENTRY == 0
                assert req["addr"] < SPILL_BASE + (SPILL_ENTRY << self.spill_log)
                assert not any(r["addr"] == req["addr"] for r in self.wr_reqs), \
                    f"ring entry {req['addr']:#x} read before its write was taken"
                self.spill_reads += 1
                held = ring_request(self.host.mem[req["addr"]:req["addr"] + SPILL_ENTRY])
                fail = (held["qpn"], held["psn"]) in self.fail_ring_reads
                if fail:
                    self.fail_ring_reads.discard((held["qpn"], held["psn"]))
                    self.failed_read_indices.append((req["addr"] - SPILL_BASE) // SPILL_ENTRY)
                due = self.cycle + self.rng.randint(4, 60)
                for beat in range(2):
                    self.rd_pending.append((due, req | {"line": req["addr"] + 64 * beat, "last": beat == 1,
                                                        "fail": fail}))
            elif req is not None and req["cookie"] & 0xC00 == 0xC00:
                # A deferred READ's slot read back, once its write is done
                assert req["len"] == SLOT_BYTES and (req["addr"] - RING_BASE) % SLOT_BYTES == 0
                assert not any(r["addr"] == req["addr"] for r in self.wr_reqs), \
                    f"slot {req['addr']:#x} read before its write was taken"
                self.slot_reads += 1
                self.rd_pending.append((self.cycle + self.rng.randint(4, 30),
                                        req | {"line": req["addr"] & ~63, "last": True}))
            elif req is not None and req["cookie"] & 0x800:
                # A ring read: the QP's whole ring, one beat a cycle
                assert req["len"] == RESOURCES * SLOT_BYTES and (req["addr"] - RING_BASE) % req["len"] == 0
                self.ring_reads += 1
                due = self.cycle + self.rng.randint(4, 30)
                beats = (req["len"] + 63) // 64
                for beat in range(beats):
                    self.rd_pending.append((due, req | {"line": req["addr"] + 64 * beat, "last": beat == beats - 1}))
            elif req is not None:
                assert req["len"] == 8 and req["addr"] % 8 == 0
                assert req["addr"] not in self.locked.values(), \
                    f"atomic read of {req['addr']:#x} while another atomic holds it"
                self.locked[req["cookie"]] = req["addr"]
                self.rd_pending.append((self.cycle + self.rng.randint(4, 30),
                                        req | {"line": req["addr"] & ~63, "last": True}))
            pick = self._pick_read()
            if pick is not None:
                _, req = self.rd_pending.pop(pick)
                line = req["line"]
                data = int.from_bytes(self.host.mem[line:line + 64], "little")
                error = int(req["addr"] in self.read_errors or req.get("fail", False))
                dut.dma_rd_rsp_i.value = RD_RSP.pack({"client": CLIENT_RDR, "cookie": req["cookie"],
                                                       "last": int(req["last"]), "data": data, "error": error})
                dut.dma_rd_rsp_valid_i.value = 1

    def _pick_read(self):
        """The pending beat answered this cycle, if any. Each ring entry read has an AXI ID of its own,
        so those reads may pass each other and their beats may interleave, while every other read
        keeps its place unless the test asks for every read to be reordered. A held host still answers
        ring entry reads, which only wait for their own writes."""
        ready, seen, other = [], set(), False
        for index, (due, req) in enumerate(self.rd_pending):
            free = req["cookie"] & 0xC00 == 0x400 or (self.reorder_reads and not self.hold_reads)
            if not free:
                if not other and not self.hold_reads and due <= self.cycle:
                    ready.append(index)
                other = True
            elif req["addr"] not in seen:
                seen.add(req["addr"])
                if due <= self.cycle:
                    ready.append(index)
        return self.read_rng.choice(ready) if ready else None

    async def _writes(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            live = sig(dut.rst_n)
            req = beat = None
            if live and sig(dut.rdr_dma_wr_req_valid_o) and sig(dut.rdr_dma_wr_req_ready_i):
                req = WR_REQ.unpack(sig(dut.rdr_dma_wr_req_o))
            if live and sig(dut.rdr_dma_wr_beat_valid_o) and sig(dut.rdr_dma_wr_beat_ready_i):
                beat = WR_BEAT.unpack(sig(dut.rdr_dma_wr_beat_o))
            await RisingEdge(dut.clk)
            dut.dma_rdr_wr_done_i.value = 0
            if not live:
                continue
            if req is not None:
                self.wr_reqs.append(req)
            if beat is not None:
                self.wr_beats.append(beat)
            while self.wr_reqs and self.wr_beats:
                req = self.wr_reqs[0]
                count = (req["src_off"] + req["len"] + 63) // 64
                if len(self.wr_beats) < count:
                    break
                self.wr_reqs.pop(0)
                beats = [self.wr_beats.pop(0) for _ in range(count)]
                assert [b["last"] for b in beats] == [0] * (count - 1) + [1]
                data = b"".join(b["data"].to_bytes(64, "little") for b in beats)
                data = data[req["src_off"]:req["src_off"] + req["len"]]
                error = False
                if req["cookie"] & 0xC00 == 0x400:
                    held = ring_request(data)
                    error = (held["qpn"], held["psn"]) in self.fail_ring_writes
                    if error:
                        # The host keeps an older entry of the same QP and epoch there, if it has one
                        self.fail_ring_writes.discard((held["qpn"], held["psn"]))
                        data = self.ring_images.get(held["qpn"], self.host.mem[req["addr"]:req["addr"] + req["len"]])
                    else:
                        self.ring_images[held["qpn"]] = data
                self.host.mem[req["addr"]:req["addr"] + req["len"]] = data
                self.spill_writes += int(req["cookie"] & 0xC00 == 0x400)
                self.wr_pending.append((self.cycle + self.rng.randint(3, 20), req | {"error": error}))
            if self.wr_pending and self.wr_pending[0][0] <= self.cycle:
                _, req = self.wr_pending.pop(0)
                if req["cookie"] & 0x800:
                    assert req["len"] == SLOT_BYTES and req["addr"] >= RING_BASE
                elif req["cookie"] & 0x400:
                    assert req["len"] == SPILL_ENTRY and SPILL_BASE <= req["addr"] < \
                        SPILL_BASE + (SPILL_ENTRY << self.spill_log)
                else:
                    assert self.locked.pop(req["cookie"]) == req["addr"]
                dut.dma_rdr_wr_done_cookie_i.value = req["cookie"]
                dut.dma_rdr_wr_done_error_i.value = int(req["error"])
                dut.dma_rdr_wr_done_i.value = 1

    async def _builder(self):
        """The builder's queue: each job taken is popped some cycles later, in order."""
        dut = self.dut
        queued = []
        while True:
            await FallingEdge(dut.clk)
            dut.txb_rdr_rd_pop_i.value = 0
            # The builder is reset with the read responder, and its queue with it
            if not sig(dut.rst_n):
                queued.clear()
                self.popped = len(self.jobs)
            if sig(dut.rst_n) and queued and queued[0] <= self.cycle and not self.stall_builder:
                queued.pop(0)
                dut.txb_rdr_rd_pop_i.value = 1
                self.popped += 1
            if sig(dut.rst_n) and sig(dut.rdr_txb_rd_valid_o) and sig(dut.rdr_txb_rd_ready_i):
                queued.append(max([self.cycle + self.rng.randint(1, 30)] + queued[-1:]))
                job = JOB.unpack(sig(dut.rdr_txb_rd_job_o))
                job["cycle"] = self.cycle
                job["payload"] = b""
                if job["pay_src"] == 1:
                    offset, data = self.tickets.pop(job["pay_ticket"])
                    assert job["pay_offset"] == offset
                    job["payload"] = data
                self.jobs.append(job)

    async def _notes(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if not sig(dut.rst_n):
                continue
            if sig(dut.rdr_rsp_retire_valid_o):
                note = RETIRE.unpack(sig(dut.rdr_rsp_retire_o))
                # The first job of the note's entry, the latest one at its PSN, must have left
                first = [i for i, job in enumerate(self.jobs)
                         if job["qpn"] == note["qpn"] and job["psn"] == note["psn"]]
                assert not first or self.popped > first[-1], \
                    f"retire note of QP {note['qpn']} PSN {note['psn']} before the builder took its job"
                self.retires.append(note)
                if not note["duplicate"]:
                    self.outstanding[note["qpn"]] -= 1
            if sig(dut.rdr_dbc_err_valid_o) and sig(dut.rdr_dbc_err_ready_i):
                self.qp_errors.append(ERR.unpack(sig(dut.rdr_dbc_err_o)) | {"cycle": self.cycle})
            if sig(dut.rdr_cqe_ring_err_valid_o) and sig(dut.rdr_cqe_ring_err_ready_i):
                self.ring_events.append({"index": sig(dut.rdr_cqe_ring_err_o), "cycle": self.cycle})
            self.dup_drops += sig(dut.rdr_rsp_dup_drop_o)
            self.dup_misses += sig(dut.rdr_rsp_dup_miss_o)
            if sig(dut.rdr_rsp_atomic_done_valid_o):
                self.atomic_done.append(sig(dut.rdr_rsp_atomic_done_qpn_o))

    async def send(self, req, gap=True):
        """Offer a request after a rising edge and hold it until the edge that takes it."""
        dut = self.dut
        while gap and self.rng.random() < self.busy:
            await RisingEdge(dut.clk)
        # The responder hands out at most RESP_RESOURCES new requests of a QP at once
        new = not req.get("duplicate")
        while new and self.outstanding.get(req["qpn"], 0) >= RESOURCES:
            await RisingEdge(dut.clk)
        dut.rsp_rdr_req_i.value = REQ.pack(req)
        dut.rsp_rdr_req_valid_i.value = 1
        while True:
            await FallingEdge(dut.clk)
            taken = sig(dut.rsp_rdr_req_ready_o)
            await RisingEdge(dut.clk)
            if taken:
                break
        dut.rsp_rdr_req_valid_i.value = 0
        if new:
            self.outstanding[req["qpn"]] = self.outstanding.get(req["qpn"], 0) + 1
        return self.cycle

    async def settle(self, idle=200):
        """Wait until nothing has moved for a while."""
        quiet = 0
        seen = (len(self.jobs), len(self.retires))
        while quiet < idle:
            await RisingEdge(self.dut.clk)
            now = (len(self.jobs), len(self.retires))
            quiet = quiet + 1 if now == seen else 0
            seen = now


class Scoreboard:
    """Requests as sent, per QP, and what each one is owed by the rules."""

    def __init__(self, tb):
        self.tb = tb
        self.requests = {}
        self.qps = {}
        self.shadow = {}
        self.folded = 0
        self.atomics = AtomicMemory(self.word, self._write_word)

    def _write_word(self, addr, value):
        self.shadow[addr] = value

    def word(self, addr):
        return self.shadow.get(addr, self.tb.host.word(addr))

    def read_virtual(self, rkey, va, size):
        """Host bytes with the atomics sent so far applied; READs here follow those atomics."""
        data = bytearray(self.tb.host.read_virtual(rkey, va, size))
        done = 0
        while done < size:
            chunk = min(size - done, PAGE - (va + done) % PAGE)
            start = self.tb.host.phys(rkey, va + done)
            for word, value in self.shadow.items():
                for byte in range(8):
                    if start <= word + byte < start + chunk:
                        data[done + word + byte - start] = value.to_bytes(8, "little")[byte]
            done += chunk
        return bytes(data)

    def qp(self, qpn, mtu=3, psn=0):
        rng = self.tb.rng
        state = {"qpn": qpn, "epoch": rng.randrange(256), "mtu": mtu, "psn": psn, "msn": rng.randrange(1 << 24),
                 "pkey_index": rng.randrange(16), "remote_qpn": rng.randrange(1 << 24), "pd": rng.randrange(1 << 16),
                 "path_dlid": rng.randrange(1 << 16), "path_sl": rng.randrange(16), "path_grh": 1,
                 "path_dgid": rng.randrange(1 << 128), "path_hop_limit": rng.randrange(256), "resource_slot": 0}
        self.qps[qpn] = state
        self.requests[qpn] = []
        return state

    def base(self, qp):
        return {k: v for k, v in qp.items() if k not in ("psn", "msn")} | {"psn": qp["psn"], "msn": qp["msn"]}

    def read(self, qp, rkey, va, length, duplicate_of=None, psn=None):
        """A READ; a duplicate gives its own PSN and RETH."""
        req = self.base(qp) | {"opcode": READ_REQUEST, "reth_va": va, "reth_rkey": rkey, "reth_len": length}
        region = self.tb.host.regions.get(rkey)
        if duplicate_of is not None:
            req["psn"] = psn
            req["duplicate"] = 1
            req["msn"] = duplicate_of["msn"]
        ok = (region is not None and region["pd"] == qp["pd"] and region["rights"] & REMOTE_READ
              and va >= region["base"] and va + length <= region["base"] + region["length"])
        if ok or length == 0:
            # Payloads of a READ too long to simulate whole are left unchecked
            packets = read_packets({"mtu": qp["mtu"], "len": length, "psn": req["psn"], "va": va, "rkey": rkey},
                                   self.read_virtual if length <= (1 << 20) else None)
        else:
            packets = [(req["psn"], ACKNOWLEDGE, b"", NAK | NAK_REMOTE_ACCESS)]
        self._add(qp, req, packets, span=max(1, -(-length // (128 << qp["mtu"]))), duplicate=duplicate_of)
        return req

    def atomic(self, qp, rkey, va, opcode, swap_add, compare=0, duplicate_of=None, outcome=None,
               host_error=False, lost=False):
        req = self.base(qp) | {"opcode": opcode, "atomic_va": va, "atomic_rkey": rkey,
                               "atomic_swap_add": swap_add, "atomic_compare": compare}
        region = self.tb.host.regions.get(rkey)
        if duplicate_of is not None:
            req["psn"] = duplicate_of["psn"]
            req["msn"] = duplicate_of["msn"]
            req["duplicate"] = 1
            # outcome: "pending" (dropped), "done" (answered from the cache), "miss" (dropped)
            packets = [] if outcome in ("pending", "miss") else list(duplicate_of["packets"])
        elif lost:
            packets = []
        elif (region is None or region["pd"] != qp["pd"] or not region["rights"] & REMOTE_ATOMIC
              or va < region["base"] or va + 8 > region["base"] + region["length"]):
            packets = [(req["psn"], ACKNOWLEDGE, b"", NAK | NAK_REMOTE_ACCESS)]
        elif host_error:
            packets = [(req["psn"], ACKNOWLEDGE, b"", NAK | NAK_REMOTE_OPERATIONAL)]
        else:
            orig = self.atomics.execute(opcode, self.tb.host.phys(rkey, va), swap_add, compare)
            packets = [(req["psn"], ATOMIC_ACK, orig, ACK_SYNDROME)]
        req["packets"] = packets
        if packets:
            self.replace_owed(qp)
        self._add(qp, req, packets, span=1, duplicate=duplicate_of, retire=bool(packets))
        return req

    def ack(self, qp, syndrome=ACK_SYNDROME):
        """An ACK or NAK owed behind the QP's pending responses, for a WRITE at the QP's next PSN."""
        req = self.base(qp) | {"opcode": ACKNOWLEDGE, "duplicate": 1, "syndrome": syndrome}
        packets = [(req["psn"], ACKNOWLEDGE, b"", syndrome)]
        req["packets"] = packets
        self.replace_owed(qp)
        self.requests[qp["qpn"]].append({"req": req, "packets": packets, "later_dups": [], "retire": True,
                                         "new": False})
        qp["psn"] = (qp["psn"] + 1) % PSN_MOD
        qp["msn"] = (qp["msn"] + 1) % (1 << 24)
        return req

    def lose(self, req):
        """A request whose deferred request ring entry is dropped: it is owed nothing, and its resource
        ring slot keeps the request before it."""
        for entry in self.requests[req["qpn"]]:
            if entry["req"] is req:
                entry.update(packets=[], retire=False, new=False)
                self.tb.outstanding[req["qpn"]] -= int(not req.get("duplicate"))
                return
        raise AssertionError(f"QP {req['qpn']} has no request at PSN {req['psn']:#x}")

    def replace_owed(self, qp):
        """A plain ACK still owed may be replaced by the QP's next ACK, NAK or atomic answer,
        because the responses between them acknowledge everything before them. A NAK or an atomic
        answer is never replaced."""
        for earlier in reversed(self.requests[qp["qpn"]]):
            if earlier["req"]["opcode"] != READ_REQUEST:
                first = earlier["packets"][0] if earlier["packets"] else None
                if first is not None and first[1] == ACKNOWLEDGE and first[3] & 0xE0 == ACK_SYNDROME & 0xE0:
                    earlier["optional"] = True
                break

    def _add(self, qp, req, packets, span, duplicate, retire=True):
        entry = {"req": req, "packets": packets, "later_dups": [], "retire": retire, "new": duplicate is None}
        if duplicate is not None and req["opcode"] == READ_REQUEST:
            for earlier in self.requests[qp["qpn"]]:
                if earlier["req"]["opcode"] == READ_REQUEST:
                    earlier["later_dups"].append(req["psn"])
                elif (earlier["req"]["opcode"] == ACKNOWLEDGE and earlier["packets"][0][3] & 0xE0 == 0
                      and (earlier["req"]["psn"] - req["psn"]) % PSN_MOD < PSN_MOD // 2):
                    # A plain ACK at or after the duplicate's PSN may be killed with the cut,
                    # and then its retire note still comes
                    earlier["optional"] = True
                    earlier["killable"] = True
        self.requests[qp["qpn"]].append(entry)
        req["packets"] = packets
        if duplicate is None:
            qp["psn"] = (qp["psn"] + span) % PSN_MOD
            qp["msn"] = (qp["msn"] + 1) % (1 << 24)
            qp["resource_slot"] = (qp["resource_slot"] + 1) % RESOURCES

    def check(self, since=0):
        """Compare the builder's jobs and the retire notes with what every request is owed."""
        jobs = {}
        for job in self.tb.jobs[since:]:
            jobs.setdefault(job["qpn"], []).append(job)
        retires = {}
        for note in self.tb.retires:
            retires.setdefault(note["qpn"], []).append(note)
        checked = 0
        for qpn, entries in self.requests.items():
            qp = self.qps[qpn]
            seen = jobs.pop(qpn, [])
            at = 0
            sent = []
            for entry in entries:
                req = entry["req"]
                owed = 0 if entry.get("optional") else must_send(entry["packets"], entry["later_dups"])
                went = False
                for index, expected in enumerate(entry["packets"]):
                    if at < len(seen) and self.matches(seen[at], expected, req, qp):
                        at += 1
                        checked += 1
                        went = True
                        continue
                    assert index >= owed, (f"QP {qpn} request at PSN {req['psn']:#x}: packet {index} "
                                           f"{self.describe(expected)} missing, got "
                                           f"{self.describe_job(seen[at]) if at < len(seen) else 'nothing'}")
                    break
                if went or not entry.get("optional"):
                    sent.append(entry)
                elif entry.get("killable"):
                    sent.append(entry | {"note_optional": True})
                else:
                    self.folded += 1
            assert at == len(seen), f"QP {qpn}: unexpected {self.describe_job(seen[at])}"
            notes = retires.pop(qpn, [])
            owed_notes = []
            taken = 0
            for e in sent:
                if not e["retire"]:
                    continue
                if e.get("note_optional"):
                    if taken < len(notes) and notes[taken]["psn"] == e["req"]["psn"] and notes[taken]["duplicate"]:
                        owed_notes.append(e["req"])
                        taken += 1
                    continue
                owed_notes.append(e["req"])
                taken += 1
            assert len(notes) == len(owed_notes), f"QP {qpn}: {len(notes)} retire notes for {len(owed_notes)}"
            for note, req in zip(notes, owed_notes):
                assert note["psn"] == req["psn"] and note["duplicate"] == req.get("duplicate", 0)
                nak = (req["packets"] and req["packets"][0][1] == ACKNOWLEDGE
                       and req["packets"][0][3] & 0xE0 == NAK)
                assert note["error"] == int(bool(nak))
            self.check_ring(qpn, entries)
        assert not jobs, f"jobs for unknown QPs {list(jobs)}"
        assert not retires, f"retire notes for unknown QPs {list(retires)}"
        return checked

    def check_ring(self, qpn, entries):
        """The last request written to each slot of the QP's resource ring, as the slot layout says."""
        last = {}
        for entry in entries:
            req = entry["req"]
            if entry["new"]:
                last[req["resource_slot"]] = entry
        for index, entry in last.items():
            req = entry["req"]
            addr = RING_BASE + (qpn * RESOURCES + index) * SLOT_BYTES
            slot = SLOT.unpack(int.from_bytes(self.tb.host.mem[addr:addr + SLOT_BYTES], "little"))
            assert slot["psn"] == req["psn"] and slot["msn"] == req["msn"], f"QP {qpn} slot {index}: {slot}"
            if req["opcode"] == READ_REQUEST:
                assert slot["atomic"] == 0 and slot["state"] == SLOT_PENDING
                assert (slot["va_orig"], slot["rkey"], slot["len"]) == (req["reth_va"], req["reth_rkey"],
                                                                        req["reth_len"])
            else:
                psn, opcode, orig, syndrome = entry["packets"][0]
                assert slot["atomic"] == 1 and slot["state"] == SLOT_DONE, f"QP {qpn} slot {index}: {slot}"
                if opcode == ATOMIC_ACK:
                    assert slot["va_orig"] == orig and slot["nak_code"] == 0
                else:
                    assert slot["nak_code"] == syndrome & 0x1F

    @staticmethod
    def describe(expected):
        psn, opcode, payload, syndrome = expected
        return f"(psn {psn:#x} op {opcode:#x})"

    @staticmethod
    def describe_job(job):
        return f"(psn {job['psn']:#x} op {job['opcode']:#x} len {job['pay_len']})"

    @staticmethod
    def matches(job, expected, req, qp):
        psn, opcode, payload, syndrome = expected
        if job["psn"] != psn or job["opcode"] != opcode:
            return False
        assert job["epoch"] == qp["epoch"] and job["dest_qp"] == qp["remote_qpn"]
        assert job["pkey_index"] == qp["pkey_index"] and job["path_dlid"] == qp["path_dlid"]
        assert job["path_dgid"] == qp["path_dgid"] and job["path_grh"] == 1
        assert job["ack_req"] == 0 and job["se"] == 0
        if syndrome is not None:
            assert job["syndrome"] == syndrome, f"syndrome {job['syndrome']:#x} for {syndrome:#x}"
            # A READ or atomic that fails here was counted, so every answer, its NAK included,
            # carries the MSN of its request
            assert job["msn"] == req["msn"], f"MSN {job['msn']:#x} for {req['msn']:#x}"

        if opcode == ATOMIC_ACK:
            assert job["atomic_orig"] == payload, f"orig {job['atomic_orig']:#x} for {payload:#x}"
            assert job["pay_src"] == 0
        elif opcode == ACKNOWLEDGE:
            assert job["pay_src"] == 0
        elif payload is not None:
            assert job["pay_len"] == len(payload) and job["payload"] == payload, f"payload of PSN {psn:#x}"
            assert job["pay_src"] == int(len(payload) > 0)
        return True


def qp_region(tb, sb, qp, size=16 * PAGE, rights=REMOTE_READ | REMOTE_ATOMIC):
    rkey = 0x1000 + qp["qpn"]
    base = 0x10_0000_0000 + qp["qpn"] * (size << 2) + tb.rng.randrange(PAGE)
    tb.host.register(rkey, base, size, qp["pd"], rights)
    return rkey, base


@cocotb.test()
async def test_read_segmentation(dut):
    """READs of 0 to several MTUs at every MTU, on QPs that cross the PSN wrap, with backpressure everywhere."""
    tb = Tb(dut, seed=1)
    await tb.start()
    tb.watchdog(60000)
    sb = Scoreboard(tb)
    for mtu in range(1, 6):
        for lane in range(2):
            qpn = mtu * 8 + lane
            qp = sb.qp(qpn, mtu=mtu, psn=(PSN_MOD - 3) if lane else tb.rng.randrange(PSN_MOD))
            rkey, base = qp_region(tb, sb, qp)
            size = 128 << mtu
            for length in (0, 1, size - 1, size, size + 1, 2 * size, 3 * size + 7, 5 * size):
                await tb.send(sb.read(qp, rkey, base + tb.rng.randrange(4 * PAGE), length))
    await tb.settle()
    checked = sb.check()
    wrapped = [job for job in tb.jobs if job["psn"] < 8]
    assert wrapped, "no response crossed the PSN wrap"
    dut._log.info("%d response packets checked", checked)


@cocotb.test()
async def test_packet_rate(dut):
    """With nothing held back, a READ leaves at one packet a cycle; also measures the latency to its first job."""
    tb = Tb(dut, seed=12, busy=0.0)
    await tb.start()
    tb.watchdog(20000)
    sb = Scoreboard(tb)
    qp = sb.qp(3, mtu=1)
    rkey, base = qp_region(tb, sb, qp)
    packets = 64
    taken = await tb.send(sb.read(qp, rkey, base, packets * 256), gap=False)
    await tb.settle()
    sb.check()
    first, last = tb.jobs[0]["cycle"], tb.jobs[-1]["cycle"]
    dut._log.info("first job %d cycles after the request, %d packets in %d cycles", first - taken, packets,
                  last - first + 1)
    assert last - first + 1 <= packets + 4, "the READ did not stream at one packet a cycle"


@cocotb.test()
async def test_bad_key_read(dut):
    """A READ that fails its key check is answered with one remote access NAK; the next READ is served."""
    tb = Tb(dut, seed=2)
    await tb.start()
    tb.watchdog(20000)
    sb = Scoreboard(tb)
    qp = sb.qp(5, mtu=2)
    rkey, base = qp_region(tb, sb, qp, size=8 * PAGE, rights=REMOTE_ATOMIC)
    other = sb.qp(6, mtu=2)
    good, good_base = qp_region(tb, sb, other)
    await tb.send(sb.read(qp, rkey, base, 3000))
    await tb.send(sb.read(other, good, good_base, 1500))
    await tb.send(sb.read(qp, 0x77, base, 100))
    await tb.settle()
    sb.check()


@cocotb.test()
async def test_bad_key_read_copy(dut):
    """A READ whose key fails here (its region was invalidated after the responder's check) draws
    its NAK and retires, and then a copy of it and an ACK arrive. The READ was counted, so its NAK
    and the copy's carry the MSN that it counted, and the ACK its own, none of them corrected."""
    tb = Tb(dut, seed=13)
    await tb.start()
    tb.watchdog(20000)
    sb = Scoreboard(tb)
    qp = sb.qp(7, mtu=1)
    _, base = qp_region(tb, sb, qp)
    original = sb.read(qp, 0x77, base, 300)
    await tb.send(original, gap=False)
    while not tb.retires:
        await RisingEdge(dut.clk)
    await tb.send(sb.read(qp, 0x77, base, 300, duplicate_of=original, psn=original["psn"]), gap=False)
    ack = sb.ack(qp)
    await tb.send(ack, gap=False)
    await tb.settle()
    sb.check()
    msns = [job["msn"] for job in tb.jobs]
    counted = original["msn"]
    assert msns == [counted, counted, ack["msn"]], f"MSNs {msns} after MSN {counted:#x}"


@cocotb.test()
async def test_failed_reads_in_turn(dut):
    """New READs of QPs 0x60 and 0x61 fail their key checks here, back to back, and a copy of
    0x60's follows once both NAKs are out. Every NAK, the copy's included, carries the MSN that
    its READ counted."""
    tb = Tb(dut, seed=14)
    await tb.start()
    tb.watchdog(20000)
    sb = Scoreboard(tb)
    qps = [sb.qp(0x60, mtu=2), sb.qp(0x61, mtu=2)]
    bases = [qp_region(tb, sb, qp)[1] for qp in qps]
    originals = [sb.read(qp, 0x77, base, 3000) for qp, base in zip(qps, bases)]
    for original in originals:
        await tb.send(original, gap=False)
    while len(tb.jobs) < 2:
        await RisingEdge(dut.clk)
    await tb.send(sb.read(qps[0], 0x77, bases[0], 3000, duplicate_of=originals[0], psn=originals[0]["psn"]),
                  gap=False)
    await tb.settle()
    sb.check()
    naks = [(job["qpn"], job["msn"]) for job in tb.jobs if job["syndrome"] == NAK | NAK_REMOTE_ACCESS]
    want = {0x60: originals[0]["msn"], 0x61: originals[1]["msn"]}
    assert len(naks) == 3 and all(msn == want[qpn] for qpn, msn in naks), f"NAKs (qpn, msn) {naks}, counted {want}"


@cocotb.test()
async def test_request_after_failed_read(dut):
    """A new READ of a QP fails its key check here and retires, and the QP's next READ, counted
    after the failure and before the QP enters ERR, keeps the MSN that it counted."""
    tb = Tb(dut, seed=15)
    await tb.start()
    tb.watchdog(20000)
    sb = Scoreboard(tb)
    qp = sb.qp(9, mtu=1)
    rkey, base = qp_region(tb, sb, qp)
    await tb.send(sb.read(qp, 0x77, base, 300), gap=False)
    while not tb.retires:
        await RisingEdge(dut.clk)
    later = sb.read(qp, rkey, base, 300)
    await tb.send(later)
    await tb.settle()
    sb.check()
    msns = [job["msn"] for job in tb.jobs if job["psn"] == later["psn"]]
    assert msns == [later["msn"]], f"MSNs {msns} of the later READ, counted {later['msn']:#x}"


@cocotb.test(skip=RESOURCES < 2)
async def test_duplicate_read_mid_response(dut):
    """A duplicate READ at a PSN inside an earlier response restarts there and cuts the old one short."""
    tb = Tb(dut, seed=3, busy=0.2)
    await tb.start()
    tb.watchdog(40000)
    sb = Scoreboard(tb)
    qp = sb.qp(9, mtu=1, psn=PSN_MOD - 6)
    rkey, base = qp_region(tb, sb, qp)
    other = sb.qp(10, mtu=1)
    okey, obase = qp_region(tb, sb, other)
    first = sb.read(qp, rkey, base, 40 * 256)
    tb.stall_builder = True
    await tb.send(first)
    later = sb.read(qp, rkey, base + 0x8000, 3 * 256)
    await tb.send(later)
    await tb.send(sb.read(other, okey, obase, 600))
    for _ in range(60):
        await RisingEdge(dut.clk)
    tb.stall_builder = False
    for _ in range(8):
        await RisingEdge(dut.clk)
    # The requester resends from packet 20 of the first READ, and then the later READ again
    offset = 20 * 256
    await tb.send(sb.read(qp, rkey, base + offset, 40 * 256 - offset, duplicate_of=first,
                          psn=(first["psn"] + 20) % PSN_MOD))
    await tb.send(sb.read(qp, rkey, base + 0x8000, 3 * 256, duplicate_of=later, psn=later["psn"]))
    await tb.settle()
    sb.check()
    restarted = [job for job in tb.jobs if job["qpn"] == 9 and job["psn"] == (first["psn"] + 20) % PSN_MOD]
    assert len(restarted) in (1, 2) and restarted[-1]["opcode"] == 0x0D
    # The cut must have taken effect: the first response stopped short and the later READ went out once
    mine = [job for job in tb.jobs if job["qpn"] == 9]
    first_psns = {(first["psn"] + index) % PSN_MOD for index in range(40)}
    assert sum(job["psn"] in first_psns for job in mine) < 40 + 20, "the first response was not cut"
    assert sum(job["psn"] == later["psn"] for job in mine) == 1, "the older copy of the later READ was not killed"


@cocotb.test(skip=RESOURCES < 2)
async def test_interleave_with_duplicate(dut):
    """Two QPs' long READs interleave packet by packet, and a duplicate READ of one of them cuts
    only its own READ. An ACK and an atomic of a third QP leave before either READ ends."""
    tb = Tb(dut, seed=21, busy=0.1)
    await tb.start()
    tb.watchdog(40000)
    sb = Scoreboard(tb)
    qp_a = sb.qp(40, mtu=1, psn=PSN_MOD - 10)
    key_a, base_a = qp_region(tb, sb, qp_a)
    qp_b = sb.qp(41, mtu=1)
    key_b, base_b = qp_region(tb, sb, qp_b)
    qp_c = sb.qp(42, mtu=1)
    key_c, base_c = qp_region(tb, sb, qp_c)
    tb.stall_builder = True
    read_a = sb.read(qp_a, key_a, base_a, 40 * 256)
    await tb.send(read_a)
    later_a = sb.read(qp_a, key_a, base_a + 0x8000, 3 * 256)
    await tb.send(later_a)
    read_b = sb.read(qp_b, key_b, base_b, 40 * 256)
    await tb.send(read_b)
    for _ in range(40):
        await RisingEdge(dut.clk)
    tb.stall_builder = False
    for _ in range(8):
        await RisingEdge(dut.clk)
    await tb.send(sb.ack(qp_c), gap=False)
    await tb.send(sb.atomic(qp_c, key_c, (base_c + 0x47) & ~7, FETCH_ADD, 5), gap=False)
    # The requester of A resends from packet 20 of its first READ, then the later READ again
    offset = 20 * 256
    await tb.send(sb.read(qp_a, key_a, base_a + offset, 40 * 256 - offset, duplicate_of=read_a,
                          psn=(read_a["psn"] + 20) % PSN_MOD))
    await tb.send(sb.read(qp_a, key_a, base_a + 0x8000, 3 * 256, duplicate_of=later_a, psn=later_a["psn"]))
    await tb.settle()
    sb.check()

    jobs_a = [(index, job) for index, job in enumerate(tb.jobs) if job["qpn"] == 40]
    jobs_b = [(index, job) for index, job in enumerate(tb.jobs) if job["qpn"] == 41]
    jobs_c = [(index, job) for index, job in enumerate(tb.jobs) if job["qpn"] == 42]
    first_psns = {(read_a["psn"] + index) % PSN_MOD for index in range(40)}
    first_a = [index for index, job in jobs_a if job["psn"] in first_psns]
    # B's READ is whole, once, and in PSN order
    psns_b = [job["psn"] for _, job in jobs_b]
    assert psns_b == [(read_b["psn"] + index) % PSN_MOD for index in range(40)], f"B sent {psns_b}"
    # A's first READ was cut by its own duplicate, and its later READ went out once
    assert sum(job["psn"] in first_psns for _, job in jobs_a) < 40 + 20, "A's first READ was not cut"
    assert sum(job["psn"] == later_a["psn"] for _, job in jobs_a) == 1, "A's later READ was not killed"
    # The two READs interleave, and the third QP's answers pass both
    assert jobs_b[0][0] < first_a[-1] and first_a[0] < jobs_b[-1][0], "the READs of A and B did not interleave"
    both = [job["qpn"] for job in tb.jobs if job["qpn"] in (40, 41)]
    switches = sum(1 for one, two in zip(both, both[1:]) if one != two)
    assert switches >= 20, f"only {switches} changes of QP between packets"
    atomic_c = [index for index, job in jobs_c if job["opcode"] == ATOMIC_ACK]
    assert len(atomic_c) == 1 and atomic_c[0] < jobs_b[-1][0], (
        f"the third QP's answers waited for B's READ: {[(index, job['opcode']) for index, job in jobs_c]}, "
        f"B's last packet at {jobs_b[-1][0]}")


@cocotb.test()
async def test_atomics(dut):
    """Compare-and-swap and fetch-and-add on several QPs, and one with a bad key."""
    tb = Tb(dut, seed=4)
    await tb.start()
    tb.watchdog(40000)
    sb = Scoreboard(tb)
    qps = [sb.qp(20 + index) for index in range(4)]
    keys = [qp_region(tb, sb, qp, size=8 * PAGE) for qp in qps]
    for round_ in range(6):
        for qp, (rkey, base) in zip(qps, keys):
            va = (base & ~7) + 8 * tb.rng.randrange(4)
            if va < base:
                va += 8
            if tb.rng.random() < 0.5:
                current = sb.word(tb.host.phys(rkey, va))
                compare = current if tb.rng.random() < 0.5 else tb.rng.randrange(1 << 64)
                await tb.send(sb.atomic(qp, rkey, va, COMPARE_SWAP, tb.rng.randrange(1 << 64), compare))
            else:
                await tb.send(sb.atomic(qp, rkey, va, FETCH_ADD, tb.rng.randrange(1 << 64)))
            if round_ == 2:
                await tb.send(sb.read(qp, rkey, base + 64, 700))
    rkey, base = keys[0]
    await tb.send(sb.atomic(qps[1], 0x99, (base + 7) & ~7, FETCH_ADD, 1))
    await tb.settle()
    sb.check()
    for addr, value in sb.shadow.items():
        assert tb.host.word(addr) == value, f"word {addr:#x} is {tb.host.word(addr):#x}, expected {value:#x}"
    assert len(tb.atomic_done) == 4 * 6 + 1


@cocotb.test()
async def test_address_lock(dut):
    """Atomics of many QPs on one address run one at a time and in arrival order."""
    tb = Tb(dut, seed=5, busy=0.1)
    await tb.start()
    tb.watchdog(40000)
    sb = Scoreboard(tb)
    qps = [sb.qp(40 + index) for index in range(6)]
    shared_pd = qps[0]["pd"]
    for qp in qps:
        qp["pd"] = shared_pd
    rkey, base = qp_region(tb, sb, qps[0], size=4 * PAGE)
    counter = (base + 63) & ~63
    tb.host.set_word(tb.host.phys(rkey, counter), 0)
    waits = 0

    async def watch():
        nonlocal waits
        while True:
            await FallingEdge(dut.clk)
            waits += int(sig(dut.u_atomic.xl_have_q) and sig(dut.u_atomic.lock_hit) != 0)
    watcher = cocotb.start_soon(watch())
    for step in range(24):
        qp = qps[step % len(qps)]
        addr = counter if step % 3 else counter + 8 * (1 + step % 5)
        await tb.send(sb.atomic(qp, rkey, addr, FETCH_ADD, step + 1), gap=False)
    await tb.settle()
    watcher.cancel()
    assert waits > 0, "no atomic ever waited on the address lock"
    sb.check()
    expected = sum(step + 1 for step in range(24) if step % 3)
    assert tb.host.word(tb.host.phys(rkey, counter)) == expected

    # Nine atomics on different words while the host holds every read: eight take the lock
    tb.hold_reads = True
    qps += [sb.qp(46 + index) for index in range(LOCK_ENTRIES + 1 - len(qps))]
    for qp in qps:
        qp["pd"] = shared_pd
    for step in range(LOCK_ENTRIES + 1):
        qp = qps[step]
        await tb.send(sb.atomic(qp, rkey, counter + 64 + 8 * step, FETCH_ADD, 7), gap=False)
    # Atomics behind a full execution queue may come through the deferred request ring
    for _ in range(400):
        await RisingEdge(dut.clk)
    assert len(tb.locked) == LOCK_ENTRIES
    tb.hold_reads = False
    await tb.settle()
    sb.check()


@cocotb.test(skip=RESOURCES < 16)
async def test_atomics_two_qps_one_line(dut):
    """Two QPs send sixteen fetch-and-adds each back to back, each QP on a word of its own in one
    host line, so the later ones pass through the deferred request ring. Every atomic returns the
    running sum of its QP's adds before it, in PSN order."""
    tb = Tb(dut, seed=21, busy=0.2)
    tb.reorder_reads = REORDER_READS
    await tb.start()
    tb.watchdog(60000)
    sb = Scoreboard(tb)
    qps = [sb.qp(360), sb.qp(362)]
    qps[1]["pd"] = qps[0]["pd"]
    rkey, base = qp_region(tb, sb, qps[0], size=4 * PAGE)
    line = (base + 63) & ~63
    for offset in (0, 8):
        tb.host.set_word(tb.host.phys(rkey, line + offset), 0)
    order = [0] * 16 + [1] * 16
    tb.rng.shuffle(order)
    sent = [0, 0]
    for index in order:
        sent[index] += 1
        await tb.send(sb.atomic(qps[index], rkey, line + 8 * index, FETCH_ADD, sent[index]), gap=False)
    await tb.settle()
    assert tb.spill_reads > 0, "no atomic went through the deferred request ring"
    sb.check()
    for index in range(2):
        assert tb.host.word(tb.host.phys(rkey, line + 8 * index)) == 16 * 17 // 2


@cocotb.test()
async def test_atomic_host_error(dut):
    """An atomic whose host read fails is answered with a remote operational NAK and writes nothing."""
    tb = Tb(dut, seed=11)
    await tb.start()
    tb.watchdog(20000)
    sb = Scoreboard(tb)
    qp = sb.qp(30)
    rkey, base = qp_region(tb, sb, qp, size=PAGE)
    bad = (base + 15) & ~7
    tb.read_errors.add(tb.host.phys(rkey, bad))
    before = tb.host.word(tb.host.phys(rkey, bad))
    await tb.send(sb.atomic(qp, rkey, bad, FETCH_ADD, 1, host_error=True))
    await tb.send(sb.atomic(qp, rkey, bad + 8, FETCH_ADD, 1))
    await tb.settle()
    sb.check()
    assert tb.host.word(tb.host.phys(rkey, bad)) == before


@cocotb.test()
async def test_duplicate_failed_atomic(dut):
    """Copies of an atomic with a bad key and of one whose host read fails: one close behind its
    original is dropped, and later ones, from the replay cache and then from the ring, replay the
    original NAK with the MSN that the atomic counted."""
    tb = Tb(dut, seed=12)
    await tb.start()
    tb.watchdog(40000)
    sb = Scoreboard(tb)
    # One QP each, so that the ring keeps both slots on the build with one resource
    qps = [sb.qp(31), sb.qp(33)]
    rkey, base = qp_region(tb, sb, qps[1], size=PAGE)
    bad = (base + 15) & ~7
    tb.read_errors.add(tb.host.phys(rkey, bad))
    failed = [sb.atomic(qps[0], 0x99, bad, FETCH_ADD, 1), sb.atomic(qps[1], rkey, bad, FETCH_ADD, 1, host_error=True)]
    for qp, original in zip(qps, failed):
        await tb.send(original, gap=False)
        await tb.send(sb.atomic(qp, rkey, bad, FETCH_ADD, 1, duplicate_of=original, outcome="pending"), gap=False)
    await tb.settle()
    assert tb.dup_drops == 2
    for qp, original in zip(qps, failed):
        await tb.send(sb.atomic(qp, rkey, bad, FETCH_ADD, 1, duplicate_of=original, outcome="done"))
    await tb.settle()

    # Sixteen atomics of another QP push both out of the cache
    other = sb.qp(32)
    okey, obase = qp_region(tb, sb, other, size=4 * PAGE)
    for step in range(REPLAY):
        await tb.send(sb.atomic(other, okey, ((obase + 7) & ~7) + 8 * (step % 4), FETCH_ADD, step))
    await tb.settle()
    reads = tb.ring_reads
    for qp, original in zip(qps, failed):
        await tb.send(sb.atomic(qp, rkey, bad, FETCH_ADD, 1, duplicate_of=original, outcome="done"))
    await tb.settle()
    assert tb.ring_reads == reads + 2
    sb.check()


@cocotb.test()
async def test_read_waits_on_lock(dut):
    """A READ packet that covers a word an atomic holds waits for the atomic's write, then reads the new value."""
    tb = Tb(dut, seed=10, busy=0.1)
    await tb.start()
    tb.watchdog(20000)
    sb = Scoreboard(tb)
    owner, reader = sb.qp(50), sb.qp(51, mtu=1)
    reader["pd"] = owner["pd"]
    rkey, base = qp_region(tb, sb, owner, size=8 * PAGE)
    start = (base + 63) & ~63
    word = start + 12 * 256 + 64

    # The READ goes into the window first and waits behind a stalled builder
    tb.stall_builder = True
    tb.hold_reads = True
    read = sb.read(reader, rkey, start, 20 * 256)
    await tb.send(read)
    await tb.send(sb.atomic(owner, rkey, word, FETCH_ADD, 1 << 40))
    # The atomic went in after the READ, but executes first; the READ's packet 12 must see its sum
    sb.requests[51][0]["packets"] = read_packets(
        {"mtu": 1, "len": 20 * 256, "psn": read["psn"], "va": start, "rkey": rkey}, sb.read_virtual)
    for _ in range(40):
        await RisingEdge(dut.clk)
    assert tb.locked, "the atomic did not take the lock"
    tb.stall_builder = False
    for _ in range(60):
        await RisingEdge(dut.clk)
    sent = [job["psn"] for job in tb.jobs if job["qpn"] == 51]
    assert sent and (read["psn"] + 12) % PSN_MOD not in sent, "the READ went ahead over the locked word"
    tb.hold_reads = False
    await tb.settle()
    sb.check()


@cocotb.test()
async def test_duplicate_atomic(dut):
    """A duplicate of a pending atomic is dropped, one of a done atomic is answered from the replay cache."""
    tb = Tb(dut, seed=6)
    await tb.start()
    tb.watchdog(40000)
    sb = Scoreboard(tb)
    qp = sb.qp(60)
    rkey, base = qp_region(tb, sb, qp, size=4 * PAGE)
    va = (base + 7) & ~7

    # Pending: hold the host read so the original cannot finish
    tb.hold_reads = True
    original = sb.atomic(qp, rkey, va, FETCH_ADD, 5)
    await tb.send(original)
    for _ in range(40):
        await RisingEdge(dut.clk)
    await tb.send(sb.atomic(qp, rkey, va, FETCH_ADD, 5, duplicate_of=original, outcome="pending"))
    for _ in range(20):
        await RisingEdge(dut.clk)
    assert tb.dup_drops == 1
    tb.hold_reads = False
    await tb.settle()
    count = len(tb.jobs)

    # Done: the original's ACK has gone, so the duplicate is answered without executing again
    before = tb.host.word(tb.host.phys(rkey, va))
    await tb.send(sb.atomic(qp, rkey, va, FETCH_ADD, 5, duplicate_of=original, outcome="done"))
    await tb.settle()
    assert len(tb.jobs) == count + 1
    assert tb.host.word(tb.host.phys(rkey, va)) == before

    # Sixteen atomics of another QP push it out of the cache, and the ring answers it
    other = sb.qp(61)
    okey, obase = qp_region(tb, sb, other, size=4 * PAGE)
    for step in range(REPLAY):
        await tb.send(sb.atomic(other, okey, ((obase + 7) & ~7) + 8 * (step % 4), FETCH_ADD, step))
    await tb.settle()
    reads = tb.ring_reads
    await tb.send(sb.atomic(qp, rkey, va, FETCH_ADD, 5, duplicate_of=original, outcome="done"))
    await tb.settle()
    assert tb.ring_reads == reads + 1 and len(tb.jobs) == count + 1 + REPLAY + 1

    # Once the QP's ring has moved past its slot, a duplicate finds nothing; it is dropped and counted
    for step in range(RESOURCES):
        await tb.send(sb.read(qp, rkey, base + 64 * step, 64))
    await tb.settle()
    await tb.send(sb.atomic(qp, rkey, va, FETCH_ADD, 5, duplicate_of=original, outcome="miss"))
    await tb.settle()
    assert tb.dup_misses == 1 and tb.ring_reads == reads + 2
    assert tb.host.word(tb.host.phys(rkey, va)) == before
    sb.check()


@cocotb.test()
async def test_mixed_traffic(dut):
    """READs and atomics of eight QPs at random, every port held back half the time."""
    tb = Tb(dut, seed=9, busy=0.5)
    await tb.start()
    tb.watchdog(120000)
    sb = Scoreboard(tb)
    qps = [sb.qp(90 + index, mtu=tb.rng.randint(1, 5), psn=tb.rng.choice([0, PSN_MOD - 4, 1 << 23]))
           for index in range(8)]
    keys = [qp_region(tb, sb, qp) for qp in qps]
    for _ in range(150):
        index = tb.rng.randrange(len(qps))
        qp, (rkey, base) = qps[index], keys[index]
        if tb.rng.random() < 0.6:
            await tb.send(sb.read(qp, rkey, base + tb.rng.randrange(2 * PAGE), tb.rng.randrange(4 * PAGE)))
        else:
            va = ((base + 7) & ~7) + 8 * tb.rng.randrange(8) + 12 * PAGE
            await tb.send(sb.atomic(qp, rkey, va, tb.rng.choice([COMPARE_SWAP, FETCH_ADD]),
                                    tb.rng.randrange(1 << 64), tb.rng.randrange(4)))
    await tb.settle(400)
    sb.check()
    for addr, value in sb.shadow.items():
        assert tb.host.word(addr) == value


@cocotb.test()
async def test_window_full(dut):
    """More READs than the window holds, with a stalled builder. The READs past the window wait in their
    ring slots and intake takes every request while the builder stays stalled. Then atomics and READs of
    the same QPs follow their deferred READs."""
    tb = Tb(dut, seed=7, busy=0.2)
    await tb.start()
    tb.watchdog(120000)
    sb = Scoreboard(tb)
    qps = [sb.qp(70 + index, mtu=tb.rng.randint(1, 5), psn=tb.rng.choice([0, PSN_MOD - 9]))
           for index in range(5)]
    keys = [qp_region(tb, sb, qp) for qp in qps]
    tb.stall_builder = True
    count = 4 * RESOURCES
    for step in range(count):
        index = step % 4
        rkey, base = keys[index]
        # The last READ of each QP follows an ACK owed behind the earlier ones
        if step >= count - 4:
            await tb.send(sb.ack(qps[index]), gap=False)
        await tb.send(sb.read(qps[index], rkey, base + tb.rng.randrange(PAGE), tb.rng.randrange(3 * PAGE)),
                      gap=False)
    assert not tb.jobs, "the builder took a job while stalled"
    if count > WINDOW:
        for _ in range(100):
            await RisingEdge(dut.clk)
        assert tb.slot_reads == 0, "a deferred READ was read back with the window full"
    tb.stall_builder = False
    for step in range(12):
        index = step % 5
        qp, (rkey, base) = qps[index], keys[index]
        if step % 3 == 0:
            va = ((base + 7) & ~7) + 8 * tb.rng.randrange(8) + 12 * PAGE
            await tb.send(sb.atomic(qp, rkey, va, FETCH_ADD, tb.rng.randrange(1 << 64)))
        else:
            await tb.send(sb.read(qp, rkey, base + tb.rng.randrange(PAGE), tb.rng.randrange(2 * PAGE)))
    await tb.settle()
    if count > WINDOW:
        assert tb.slot_reads > 0
    sb.check()
    for addr, value in sb.shadow.items():
        assert tb.host.word(addr) == value


@cocotb.test()
async def test_busy_query(dut):
    """The responder asks whether a QP has responses still to leave. A duplicate READ holds no
    resource, but its QP is busy from the cycle after intake takes it until the builder has taken
    its last response, and another QP is not. A requester rewind moves the QP's epoch and leaves it
    busy, and only an epoch note of the command unit clears it, as for a QP created again."""
    tb = Tb(dut, seed=12, busy=0.2)
    await tb.start()
    tb.watchdog(20000)
    sb = Scoreboard(tb)
    qp = sb.qp(33, mtu=1)
    other = sb.qp(34, mtu=1)
    rkey, base = qp_region(tb, sb, qp)
    # A READ answered before this test began, which the requester asks for again
    orig = {"psn": qp["psn"], "msn": qp["msn"]}
    dut.rsp_rdr_busy_qpn_i.value = qp["qpn"]
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert sig(dut.rdr_rsp_busy_o) == 0, "a QP with nothing sent is busy"
    tb.stall_builder = True
    await RisingEdge(dut.clk)
    await tb.send(sb.read(qp, rkey, base, 3 * 256, duplicate_of=orig, psn=orig["psn"]), gap=False)
    for _ in range(80):
        await FallingEdge(dut.clk)
        assert sig(dut.rdr_rsp_busy_o) == 1, "the QP of a waiting duplicate READ is not busy"
    dut.rsp_rdr_busy_qpn_i.value = other["qpn"]
    await FallingEdge(dut.clk)
    assert sig(dut.rdr_rsp_busy_o) == 0, "another QP is busy"
    dut.rsp_rdr_busy_qpn_i.value = qp["qpn"]

    # A requester rewind moves the QP's epoch, and the QP's next ACK must still find it busy.
    # That ACK shares the READ's header entry, so its job carries the READ's epoch.
    epoch = qp["epoch"]
    await FallingEdge(dut.clk)
    assert sig(dut.rdr_rsp_busy_o) == 1, "the QP is not busy for a job after a requester rewind"
    qp["epoch"] = (epoch + 1) % 256
    qp["psn"] = (orig["psn"] + 3) % PSN_MOD
    ack = sb.ack(qp)
    qp["epoch"] = epoch
    await RisingEdge(dut.clk)
    await tb.send(ack, gap=False)
    for _ in range(20):
        await FallingEdge(dut.clk)
        assert sig(dut.rdr_rsp_busy_o) == 1, "a requester rewind cleared the QP's busy state"

    # The command unit's note marks the QP's entry stale
    dut.dbc_epoch_note_i.value = (qp["qpn"] << 8) | ((qp["epoch"] + 2) % 256)
    dut.dbc_epoch_note_valid_i.value = 1
    await FallingEdge(dut.clk)
    dut.dbc_epoch_note_valid_i.value = 0
    await FallingEdge(dut.clk)
    assert sig(dut.rdr_rsp_busy_o) == 0, "a QP moved by the command unit is still busy"
    tb.stall_builder = False
    while True:
        await FallingEdge(dut.clk)
        if not sig(dut.rdr_rsp_busy_o):
            break
    await tb.settle()
    assert tb.popped == len(tb.jobs) == 4, f"{tb.popped} of {len(tb.jobs)} jobs taken"
    assert sig(dut.rdr_rsp_busy_o) == 0
    sb.check()


@cocotb.test(skip=RESOURCES < 2)
async def test_ack_fold(dut):
    """ACKs owed behind a READ whose responses wait. A plain ACK that is still the newest entry of its
    QP is replaced by the QP's next plain ACK, and a NAK is never replaced."""
    tb = Tb(dut, seed=13, busy=0.2)
    await tb.start()
    tb.watchdog(40000)
    sb = Scoreboard(tb)
    qp = sb.qp(40, mtu=2)
    rkey, base = qp_region(tb, sb, qp)
    tb.stall_builder = True
    # Long enough that the segmenter is still on it when every ACK has come
    await tb.send(sb.read(qp, rkey, base, 30 * 512), gap=False)
    for syndrome in (ACK_SYNDROME, ACK_SYNDROME, ACK_SYNDROME, NAK, ACK_SYNDROME, ACK_SYNDROME):
        await tb.send(sb.ack(qp, syndrome), gap=False)
    await tb.send(sb.read(qp, rkey, base + PAGE, 700), gap=False)
    await tb.send(sb.ack(qp), gap=False)
    for _ in range(50):
        await RisingEdge(dut.clk)
    tb.stall_builder = False
    await tb.settle()
    sb.check()
    assert sb.folded == 3, f"{sb.folded} ACKs folded, expected 3"


@cocotb.test(skip=RESOURCES < 11)
async def test_ack_window_full(dut):
    """An ACK of a QP without deferred READs that finds the window full is owed in its QP's header
    entry instead of holding intake. The QP's next plain ACK replaces it there, and an atomic then
    replaces that, executes and is answered once the window drains."""
    tb = Tb(dut, seed=14, busy=0.2)
    await tb.start()
    tb.watchdog(120000)
    sb = Scoreboard(tb)
    qps = [sb.qp(80 + index, mtu=tb.rng.randint(1, 3)) for index in range(5)]
    keys = [qp_region(tb, sb, qp) for qp in qps]
    tb.stall_builder = True
    await tb.send(sb.read(qps[4], keys[4][0], keys[4][1], 900), gap=False)
    # The segmenter empties a few entries into the stalled output, so send more than the window
    for step in range(WINDOW + 12):
        index = step % 4
        rkey, base = keys[index]
        await tb.send(sb.read(qps[index], rkey, base + tb.rng.randrange(PAGE), tb.rng.randrange(2 * PAGE)),
                      gap=False)
    start = tb.cycle
    await tb.send(sb.ack(qps[4]), gap=False)
    await tb.send(sb.ack(qps[4]), gap=False)
    va = ((keys[4][1] + 7) & ~7) + 12 * PAGE
    await tb.send(sb.atomic(qps[4], keys[4][0], va, FETCH_ADD, 9), gap=False)
    assert tb.cycle - start < 60, f"two ACKs and an atomic took {tb.cycle - start} cycles with the window full"
    assert not tb.jobs, "the builder took a job while stalled"
    for _ in range(50):
        await RisingEdge(dut.clk)
    tb.stall_builder = False
    await tb.settle()
    sb.check()
    assert sb.folded == 2, f"{sb.folded} ACKs replaced, expected 2"
    for addr, value in sb.shadow.items():
        assert tb.host.word(addr) == value


@cocotb.test(skip=RESOURCES < 2)
async def test_duplicate_read_behind_ack(dut):
    """A duplicate READ cuts an older READ of its QP even with a plain ACK behind it in the window,
    and kills the ACK, whose request the requester sends again. A NAK behind a READ still keeps the
    READ whole."""
    tb = Tb(dut, seed=16, busy=0.2)
    await tb.start()
    tb.watchdog(40000)
    sb = Scoreboard(tb)
    qp = sb.qp(77, mtu=1, psn=PSN_MOD - 3)
    rkey, base = qp_region(tb, sb, qp)
    tb.stall_builder = True
    first = sb.read(qp, rkey, base, 100)
    await tb.send(first, gap=False)
    second = sb.read(qp, rkey, base + 0x4000, 20 * 256)
    await tb.send(second, gap=False)
    ack = sb.ack(qp)
    await tb.send(ack, gap=False)
    for _ in range(40):
        await RisingEdge(dut.clk)
    await tb.send(sb.read(qp, rkey, base, 100, duplicate_of=first, psn=first["psn"]), gap=False)
    for _ in range(20):
        await RisingEdge(dut.clk)
    tb.stall_builder = False
    await tb.settle()
    mine = [(job["psn"], job["opcode"]) for job in tb.jobs if job["qpn"] == 77]
    assert (ack["psn"], ACKNOWLEDGE) not in mine, f"the ACK behind the cut READ was sent: {mine}"
    second_psns = {(second["psn"] + index) % PSN_MOD for index in range(20)}
    assert sum(psn in second_psns for psn, _ in mine) < 20, "the READ with an ACK behind it was not cut"

    # A NAK behind a READ keeps it whole
    other = sb.qp(78, mtu=1)
    okey, obase = qp_region(tb, sb, other)
    tb.stall_builder = True
    older = sb.read(other, okey, obase, 20 * 256)
    await tb.send(older, gap=False)
    nak = sb.ack(other, NAK)
    await tb.send(nak, gap=False)
    for _ in range(40):
        await RisingEdge(dut.clk)
    await tb.send(sb.read(other, okey, obase + 5 * 256, 15 * 256, duplicate_of=older,
                          psn=(older["psn"] + 5) % PSN_MOD), gap=False)
    tb.stall_builder = False
    await tb.settle()
    sb.check()
    theirs = [(job["psn"], job["opcode"]) for job in tb.jobs if job["qpn"] == 78]
    last = ((older["psn"] + 19) % PSN_MOD, RESP_LAST)
    answer = (nak["psn"], ACKNOWLEDGE)
    assert last in theirs and answer in theirs, f"jobs of the QP: {theirs}"
    assert theirs.index(last) < theirs.index(answer), "the NAK left before the READ's last response"


@cocotb.test(skip=RESOURCES < 11)
async def test_duplicate_read_window_full(dut):
    """A duplicate READ that finds the window full is owed in its QP's header entry instead of
    holding intake. It goes to the window once there is room, cuts the QP's older READ at its PSN,
    and the QP's next READ follows it."""
    tb = Tb(dut, seed=15, busy=0.2)
    await tb.start()
    tb.watchdog(150000)
    sb = Scoreboard(tb)
    qps = [sb.qp(70 + index, mtu=tb.rng.randint(1, 3)) for index in range(4)]
    keys = [qp_region(tb, sb, qp) for qp in qps]
    qy = sb.qp(75, mtu=1, psn=PSN_MOD - 9)
    ykey, ybase = qp_region(tb, sb, qy)
    tb.stall_builder = True
    first = sb.read(qy, ykey, ybase, 40 * 256)
    await tb.send(first, gap=False)
    for step in range(WINDOW + 12):
        index = step % 4
        rkey, base = keys[index]
        await tb.send(sb.read(qps[index], rkey, base + tb.rng.randrange(PAGE), tb.rng.randrange(2 * PAGE)),
                      gap=False)
    start = tb.cycle
    offset = 20 * 256
    await tb.send(sb.read(qy, ykey, ybase + offset, 40 * 256 - offset, duplicate_of=first,
                          psn=(first["psn"] + 20) % PSN_MOD), gap=False)
    await tb.send(sb.read(qy, ykey, ybase + 0x8000, 3 * 256), gap=False)
    assert tb.cycle - start < 40, f"a duplicate READ and a READ took {tb.cycle - start} cycles with the window full"
    assert not tb.jobs, "the builder took a job while stalled"
    for _ in range(50):
        await RisingEdge(dut.clk)
    tb.stall_builder = False
    await tb.settle()
    sb.check()
    restarted = [job for job in tb.jobs if job["qpn"] == 75 and job["psn"] == (first["psn"] + 20) % PSN_MOD]
    assert restarted and restarted[-1]["opcode"] == 0x0D, "the duplicate did not restart with a First"


@cocotb.test(skip=RESOURCES < 2)
async def test_deferred_random(dut):
    """READs, duplicate READs and atomics of eight QPs while the builder stalls in bursts, so that the
    window fills and empties again and again."""
    tb = Tb(dut, seed=11, busy=0.3)
    await tb.start()
    tb.watchdog(400000)
    sb = Scoreboard(tb)
    qps = [sb.qp(100 + index, mtu=tb.rng.randint(1, 3), psn=tb.rng.choice([0, PSN_MOD - 6]))
           for index in range(8)]
    keys = [qp_region(tb, sb, qp) for qp in qps]
    last_read = {}

    async def bursts():
        while True:
            tb.stall_builder = True
            for _ in range(tb.rng.randint(100, 600)):
                await RisingEdge(dut.clk)
            tb.stall_builder = False
            for _ in range(tb.rng.randint(50, 300)):
                await RisingEdge(dut.clk)
    stalls = cocotb.start_soon(bursts())
    for _ in range(300):
        index = tb.rng.randrange(len(qps))
        qp, (rkey, base) = qps[index], keys[index]
        pick = tb.rng.random()
        mtu = 128 << qp["mtu"]
        if pick < 0.05:
            await tb.send(sb.ack(qp))
        elif pick < 0.1 and index in last_read and last_read[index]["reth_len"] > mtu:
            # Restart inside the response, once per READ, so that no two notes share a PSN with
            # a later job and the model can tell which job each note follows
            orig = last_read.pop(index)
            skip = tb.rng.randrange(1, -(-orig["reth_len"] // mtu))
            await tb.send(sb.read(qp, rkey, orig["reth_va"] + skip * mtu, orig["reth_len"] - skip * mtu,
                                  duplicate_of=orig, psn=(orig["psn"] + skip) % PSN_MOD))
        elif pick < 0.8:
            req = sb.read(qp, rkey, base + tb.rng.randrange(2 * PAGE), tb.rng.randrange(3 * PAGE))
            last_read[index] = req
            await tb.send(req)
        else:
            va = ((base + 7) & ~7) + 8 * tb.rng.randrange(8) + 12 * PAGE
            await tb.send(sb.atomic(qp, rkey, va, tb.rng.choice([COMPARE_SWAP, FETCH_ADD]),
                                    tb.rng.randrange(1 << 64), tb.rng.randrange(4)))
    stalls.kill()
    tb.stall_builder = False
    await tb.settle(400)
    assert tb.slot_reads > 0
    sb.check()
    for addr, value in sb.shadow.items():
        assert tb.host.word(addr) == value


async def _fill_headers(tb, sb, first_qpn):
    """Eight QPs, each with a READ that waits behind the stalled builder, so that they hold all eight
    header entries."""
    tb.stall_builder = True
    for index in range(8):
        qp = sb.qp(first_qpn + index, mtu=1)
        rkey, base = qp_region(tb, sb, qp)
        await tb.send(sb.read(qp, rkey, base, 6 * 256), gap=False)


async def _fill_window(tb, sb, first_qpn, qps=4):
    """READs of a few QPs that fill the window while the builder is stalled."""
    tb.stall_builder = True
    fill = [sb.qp(first_qpn + index, mtu=1) for index in range(qps)]
    keys = [qp_region(tb, sb, qp) for qp in fill]
    for step in range(WINDOW + 12):
        index = step % qps
        rkey, base = keys[index]
        await tb.send(sb.read(fill[index], rkey, base + tb.rng.randrange(PAGE), 256 + tb.rng.randrange(PAGE)),
                      gap=False)


async def _followers(tb, sb, first_qpn, count=6):
    """One READ each of a few more QPs, which come behind the case's request."""
    for index in range(count):
        qp = sb.qp(first_qpn + index, mtu=1)
        rkey, base = qp_region(tb, sb, qp, size=PAGE)
        await tb.send(sb.read(qp, rkey, base, 300), gap=False)


async def _ninth_qp(dut, seed, spill_log, bound):
    tb = Tb(dut, seed=seed, busy=0.2, spill_log=spill_log)
    await tb.start()
    tb.watchdog(150000)
    sb = Scoreboard(tb)
    await _fill_headers(tb, sb, 130)
    start = tb.cycle

    # A full ring makes intake wait, so with a small one the builder must run again meanwhile
    async def release():
        for _ in range(2000):
            await RisingEdge(dut.clk)
        tb.stall_builder = False
    if bound is None:
        cocotb.start_soon(release())
    ninth = sb.qp(140, mtu=2)
    rkey, base = qp_region(tb, sb, ninth)
    for step in range(min(4, RESOURCES)):
        await tb.send(sb.read(ninth, rkey, base + step * 1024, 1000), gap=False)
    await _followers(tb, sb, 150)
    took = tb.cycle - start
    if bound is not None:
        assert not tb.jobs, "the builder took a job while stalled"
        assert took < bound, f"requests behind a ninth QP's READ took {took} cycles"
    for _ in range(100):
        await RisingEdge(dut.clk)
    assert tb.spill_writes > 0, "nothing went to the deferred request ring"
    tb.stall_builder = False
    await tb.settle(400)
    sb.check()
    assert tb.spill_reads == tb.spill_writes
    return tb


@cocotb.test()
async def test_ninth_qp(dut):
    """With all eight header entries held behind the stalled builder, a ninth QP's READs and READs of
    six more QPs are all taken within 300 cycles. The ones behind the first go through the deferred
    request ring, and every response comes once the builder runs."""
    await _ninth_qp(dut, seed=21, spill_log=SPILL_LOG, bound=300)


@cocotb.test()
async def test_ring_small(dut):
    """The same with a ring of two entries, which fills and wraps many times. Intake waits while it
    is full, and every response still comes in order."""
    tb = await _ninth_qp(dut, seed=22, spill_log=1, bound=None)
    assert tb.spill_writes > 2, "the ring did not wrap"


@cocotb.test(skip=RESOURCES < 11)
async def test_duplicate_atomic_waits(dut):
    """A duplicate of a done atomic that finds the window full, and one of a QP whose READs are deferred,
    do not hold intake. Both are answered from the replay cache behind their QP's earlier responses."""
    tb = Tb(dut, seed=23, busy=0.2)
    await tb.start()
    tb.watchdog(200000)
    sb = Scoreboard(tb)
    qd = sb.qp(160, mtu=1)
    dkey, dbase = qp_region(tb, sb, qd, size=4 * PAGE)
    qc = sb.qp(165, mtu=1)
    ckey, cbase = qp_region(tb, sb, qc, size=16 * PAGE)
    done = sb.atomic(qd, dkey, (dbase + 7) & ~7, FETCH_ADD, 3)
    await tb.send(done)
    earlier = sb.atomic(qc, ckey, ((cbase + 7) & ~7) + 12 * PAGE, FETCH_ADD, 5)
    await tb.send(earlier)
    await tb.settle()
    answered = len(tb.jobs)
    await _fill_window(tb, sb, 170)
    for step in range(2):
        await tb.send(sb.read(qc, ckey, cbase + step * 8 * 256, 8 * 256), gap=False)
    for _ in range(50):
        await RisingEdge(dut.clk)
    start = tb.cycle
    await tb.send(sb.atomic(qd, dkey, (dbase + 7) & ~7, FETCH_ADD, 3, duplicate_of=done, outcome="done"),
                  gap=False)
    await tb.send(sb.atomic(qc, ckey, ((cbase + 7) & ~7) + 12 * PAGE, FETCH_ADD, 5, duplicate_of=earlier,
                            outcome="done"), gap=False)
    await tb.send(sb.read(qc, ckey, cbase + 2 * 8 * 256, 600), gap=False)
    await _followers(tb, sb, 180)
    took = tb.cycle - start
    assert took < 300, f"two duplicate atomics and the requests behind them took {took} cycles"
    assert len(tb.jobs) == answered, "the builder took a job while stalled"
    assert tb.spill_writes > 0, "nothing went to the deferred request ring"
    before = len(tb.atomic_done)
    tb.stall_builder = False
    await tb.settle(400)
    sb.check()
    assert len(tb.atomic_done) == before, "a duplicate atomic was executed again"
    for addr, value in sb.shadow.items():
        assert tb.host.word(addr) == value


@cocotb.test(skip=RESOURCES < 11)
async def test_second_owed(dut):
    """Behind deferred READs of a QP, a NAK is owed, and a second NAK, an atomic and a duplicate READ
    come after it. None of them holds intake, and they leave in PSN order once the builder runs."""
    tb = Tb(dut, seed=24, busy=0.2)
    await tb.start()
    tb.watchdog(200000)
    sb = Scoreboard(tb)
    qy = sb.qp(190, mtu=1)
    ykey, ybase = qp_region(tb, sb, qy, size=16 * PAGE)
    first = sb.read(qy, ykey, ybase, 10 * 256)
    await tb.send(first, gap=False)
    await _fill_window(tb, sb, 200)
    start = tb.cycle
    await tb.send(sb.read(qy, ykey, ybase + 4 * PAGE, 3 * 256), gap=False)
    await tb.send(sb.ack(qy, NAK), gap=False)
    await tb.send(sb.ack(qy, NAK), gap=False)
    await tb.send(sb.atomic(qy, ykey, ((ybase + 7) & ~7) + 12 * PAGE, FETCH_ADD, 11), gap=False)
    await tb.send(sb.read(qy, ykey, ybase + 5 * 256, 5 * 256, duplicate_of=first,
                          psn=(first["psn"] + 5) % PSN_MOD), gap=False)
    await _followers(tb, sb, 210)
    took = tb.cycle - start
    assert took < 300, f"the requests owed behind a NAK took {took} cycles"
    assert not tb.jobs, "the builder took a job while stalled"
    assert tb.spill_writes > 0, "nothing went to the deferred request ring"
    tb.stall_builder = False
    await tb.settle(400)
    sb.check()
    for addr, value in sb.shadow.items():
        assert tb.host.word(addr) == value


@cocotb.test(skip=RESOURCES < 11)
async def test_ack_behind_owed_duplicate(dut):
    """Plain ACKs behind a duplicate READ owed with the window full are merged into one second owed
    answer at once, without the deferred request ring, and the last of them follows the duplicate's
    responses."""
    tb = Tb(dut, seed=25, busy=0.2)
    await tb.start()
    tb.watchdog(200000)
    sb = Scoreboard(tb)
    qy = sb.qp(220, mtu=1)
    ykey, ybase = qp_region(tb, sb, qy)
    first = sb.read(qy, ykey, ybase, 12 * 256)
    tb.stall_builder = True
    await tb.send(first, gap=False)
    await _fill_window(tb, sb, 230)
    start = tb.cycle
    dup = sb.read(qy, ykey, ybase + 4 * 256, 8 * 256, duplicate_of=first, psn=(first["psn"] + 4) % PSN_MOD)
    await tb.send(dup, gap=False)
    acks = [sb.ack(qy) for _ in range(3)]
    for ack in acks:
        await tb.send(ack, gap=False)
    took = tb.cycle - start
    assert took < 40, f"a duplicate READ and three ACKs took {took} cycles with the window full"
    for _ in range(100):
        await RisingEdge(dut.clk)
    assert tb.spill_writes == 0, "an ACK went to the deferred request ring"
    tb.stall_builder = False
    await tb.settle(400)
    sb.check()
    assert sb.folded == 2, f"{sb.folded} ACKs merged, expected 2"
    mine = [(job["psn"], job["opcode"]) for job in tb.jobs if job["qpn"] == 220]
    last = ((dup["psn"] + 7) % PSN_MOD, RESP_LAST)
    assert (acks[-1]["psn"], ACKNOWLEDGE) in mine and last in mine, f"jobs of the QP: {mine}"
    assert mine.index(last) < mine.index((acks[-1]["psn"], ACKNOWLEDGE)), "the ACK passed the duplicate"


async def _lost_entries(dut, seed, kinds, fail):
    """Eight QPs hold the header entries behind the stalled builder and a ninth QP's READ waits, so
    the requests of the QPs behind it go through the deferred request ring. kinds gives each of those
    QPs' requests in order ("read" or "atomic"), after three QPs with a READ each that may still find
    room in the intake register, and fail names the (QP, request) pairs whose ring access fails."""
    tb = Tb(dut, seed=seed, busy=0.2)
    await tb.start()
    tb.watchdog(200000)
    sb = Scoreboard(tb)
    await _fill_headers(tb, sb, 240)
    ninth = sb.qp(250, mtu=2)
    nkey, nbase = qp_region(tb, sb, ninth)
    await tb.send(sb.read(ninth, nkey, nbase, 1000), gap=False)
    await _followers(tb, sb, 251, count=3)
    requests, lost, words = [], [], {}
    for index, kind in enumerate(kinds):
        qp = sb.qp(260 + index, mtu=1)
        rkey, base = qp_region(tb, sb, qp, size=PAGE)
        for step, what in enumerate(kind):
            gone = (index, step) in fail
            if what == "read":
                req = sb.read(qp, rkey, base + 300 * step, 300)
            else:
                va = ((base + 7) & ~7) + 8 * step
                req = sb.atomic(qp, rkey, va, FETCH_ADD, 3 + step, lost=gone)
                addr = tb.host.phys(rkey, va)
                words[addr] = tb.host.word(addr)
            requests.append(req)
            if gone:
                lost.append(req)
    return tb, sb, requests, lost, words


async def _send_all(tb, sb, requests, lost):
    for req in requests:
        await tb.send(req, gap=False)
        if any(req is gone for gone in lost):
            sb.lose(req)
    for _ in range(100):
        await RisingEdge(tb.dut.clk)
    assert tb.spill_writes > 0, "nothing went to the deferred request ring"
    tb.stall_builder = False
    await tb.settle(600)


@cocotb.test(skip=RESOURCES < 2)
async def test_ring_write_error(dut):
    """Two ring entry writes in a row fail, each holding the second READ of its QP, and the host keeps
    the QP's first entry (same QP and epoch) at those addresses. Both QPs get an error request with
    cause 10, neither failed READ is answered, no older entry is executed again, and every other
    request is answered."""
    tb, sb, requests, lost, _ = await _lost_entries(dut, 31, [["read", "read"]] * 4, {(1, 1), (2, 1)})
    tb.fail_ring_writes = {(req["qpn"], req["psn"]) for req in lost}
    await _send_all(tb, sb, requests, lost)
    assert not tb.fail_ring_writes, f"writes never failed: {tb.fail_ring_writes}"
    sb.check()
    got = sorted((e["qpn"], e["cause"], e["msg_open"]) for e in tb.qp_errors)
    assert got == sorted((req["qpn"], HOST_BUS_ERROR, 0) for req in lost), f"error requests {tb.qp_errors}"
    assert not tb.ring_events, f"events {tb.ring_events} for failed writes"
    assert tb.spill_reads == tb.spill_writes


@cocotb.test()
async def test_ring_read_error(dut):
    """The reads of two ring entries in a row fail: a new READ of one QP and a new fetch-and-add of
    the next. Each raises its event with its ring index, in ring order, the atomic's QP then gets an
    error request with cause 10, neither is answered nor executed, and the entries around them are."""
    kinds = [["read"], ["read"], ["atomic"], ["atomic"], ["read"]]
    tb, sb, requests, lost, words = await _lost_entries(dut, 32, kinds, {(1, 0), (2, 0)})
    tb.fail_ring_reads = {(req["qpn"], req["psn"]) for req in lost}
    await _send_all(tb, sb, requests, lost)
    assert not tb.fail_ring_reads, f"reads never failed: {tb.fail_ring_reads}"
    sb.check()
    assert len(tb.failed_read_indices) == 2
    assert [e["index"] for e in tb.ring_events] == tb.failed_read_indices, \
        f"events {tb.ring_events}, failed reads at {tb.failed_read_indices}"
    assert [(e["qpn"], e["cause"], e["msg_open"]) for e in tb.qp_errors] == [(lost[1]["qpn"], HOST_BUS_ERROR, 0)], \
        f"error requests {tb.qp_errors}"
    assert tb.qp_errors[0]["cycle"] > tb.ring_events[1]["cycle"], "the atomic's error came before its event"
    for addr, value in words.items():
        assert tb.host.word(addr) == sb.shadow.get(addr, value), f"atomic word {addr:#x}"
    assert tb.spill_reads == tb.spill_writes


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset during READs and atomics: nothing moves in reset, and a request in the first cycle after works."""
    tb = Tb(dut, seed=8)
    await tb.start()
    tb.watchdog(60000)
    sb = Scoreboard(tb)
    qp = sb.qp(80, mtu=5)
    rkey, base = qp_region(tb, sb, qp, size=1 << 31)
    # A READ of 2^31 bytes, cut off by the reset
    await tb.send(sb.read(qp, rkey, base, 1 << 31))
    side = sb.qp(82)
    skey, sbase = qp_region(tb, sb, side, size=PAGE)
    await tb.send(sb.atomic(side, skey, (sbase + 8) & ~7, FETCH_ADD, 3))
    for _ in range(300):
        await RisingEdge(dut.clk)
    assert len(tb.jobs) > 4
    first = tb.jobs[0]
    assert first["opcode"] == 0x0D and first["pay_len"] == 4096
    for job in tb.jobs[1:4]:
        assert job["opcode"] == 0x0E and job["pay_len"] == 4096

    dut.rst_n.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
        for name in ("rsp_rdr_req_ready_o", "rdr_txb_rd_valid_o", "rdr_mtt_req_valid_o", "mtt_rdr_rsp_ready_o",
                     "rdr_dma_pay_req_valid_o", "rdr_dma_rd_req_valid_o", "rdr_dma_wr_req_valid_o",
                     "rdr_dma_wr_beat_valid_o", "rdr_rsp_retire_valid_o", "rdr_rsp_atomic_done_valid_o",
                     "rdr_dbc_err_valid_o", "rdr_cqe_ring_err_valid_o"):
            assert sig(getattr(dut, name)) == 0, f"{name} high in reset"
    # The models forget their work only once they have seen the reset
    tb.reset_models()
    tb.tickets.clear()
    tb.outstanding.clear()
    since = len(tb.jobs)
    tb.retires.clear()
    tb.atomic_done.clear()
    sb = Scoreboard(tb)
    qp = sb.qp(81, mtu=3, psn=PSN_MOD - 1)
    rkey, base = qp_region(tb, sb, qp)
    dut.rst_n.value = 1
    await tb.send(sb.read(qp, rkey, base + 100, 2500), gap=False)
    await tb.send(sb.atomic(qp, rkey, (base + 64) & ~7, COMPARE_SWAP, 9, 0))
    await tb.settle()
    sb.check(since)


def run_rdr(resources, build_name=None):
    # The unit is not in the engine yet, so its checker is not in the shared checker list
    sources = read_filelist("rdr/rdr.f") + [RTL / "chk" / "cps_rdr_chk.sv"]
    os.environ["CPS_RESP_RESOURCES"] = str(resources)
    run(toplevel="cps_rdr", sources=sources, test_module="test_rdr", test_dir=Path(__file__).resolve().parent,
        parameters={"RESP_RESOURCES": resources}, build_name=build_name or f"rdr_r{resources}")


def test_rdr():
    run_rdr(16)


def test_rdr_one_resource():
    run_rdr(1)


# Every host read may pass the others here, as reads on different AXI IDs may, so the deferred
# request ring and the deferred READ refill must put what lands back in issue order
def test_rdr_reads_reordered():
    saved = {name: os.environ.get(name) for name in ("CPS_RDR_REORDER_READS",)}
    os.environ["CPS_RDR_REORDER_READS"] = "1"
    try:
        run_rdr(16, build_name="rdr_r16_reorder")
    finally:
        for name, value in saved.items():
            if value is None:
                os.environ.pop(name, None)
            else:
                os.environ[name] = value
