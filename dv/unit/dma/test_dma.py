"""Unit tests of the DMA engine and the translation unit on an AXI host memory model."""

import itertools
import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiBus, AxiRam

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
from runner import RTL, read_filelist, run  # noqa: E402

LINE = 64
SLVERR = 2
PAGE = 4096
MEM_SIZE = 1 << 24

# dma_client_e
CLIENT_CTX, CLIENT_WQE, CLIENT_PAY, CLIENT_RWQE, CLIENT_KEY, CLIENT_CMD = range(6)
READ_PORTS = {"ctx": CLIENT_CTX, "sch": CLIENT_WQE, "rsp": CLIENT_RWQE, "dbc": CLIENT_CMD}
WRITE_PORTS = ["ctx", "rsp", "cqe", "dbc"]

# key_status_e and key_state_e
KEY_OK, KEY_ERR_INDEX, KEY_ERR_STATE, KEY_ERR_PD, KEY_ERR_RIGHTS, KEY_ERR_BOUNDS, KEY_ERR_KEY_BYTE = range(7)
STATE_FREE, STATE_VALID, STATE_INVALID = range(3)
# access_t bits
LOCAL_WRITE, REMOTE_WRITE, REMOTE_READ, REMOTE_ATOMIC = 1, 2, 4, 8

LANDING_SLOTS = 384
READ_TAGS = 32
PARK_ENTRIES = 32
# Plain writes on these ports are placement; fenced writes wait only for them
DATA_PORTS = ("rsp", "cqe")

# Every test runs on its own fixed seed; CPS_SEED shifts them all for soak runs
SEED_OFFSET = int(os.environ.get("CPS_SEED", "0"))


def lines_of(addr, length):
    """First line address and line count that a byte range touches."""
    if length == 0:
        return addr // LINE, 0
    first = addr // LINE
    return first, (addr + length - 1) // LINE - first + 1


def bursts_of(addr, length):
    """AXI bursts a range is cut into: at most 64 lines, never across 4 KB."""
    line, count = lines_of(addr, length)
    bursts = []
    while count:
        beats = min(count, 64 - line % 64)
        bursts.append((line * LINE, beats))
        line += beats
        count -= beats
    return bursts


def sig(handle):
    return int(handle.value)


def random_pause(rng, busy):
    while True:
        yield rng.random() < busy


class HostMemory:
    """AxiRam with a random read and B latency, interleaved read data and random backpressure."""

    @classmethod
    def attach(cls, env, latency=(50, 200), busy=0.2):
        host = cls(env)
        host.start(env, latency, busy)
        return host

    def __init__(self, env):
        dut = env.dut
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n,
                          reset_active_level=False, size=MEM_SIZE)
        self.rd = self.ram.read_if
        self.wr = self.ram.write_if
        self.rd._process_read = self._accept_reads
        self.wr._process_write = self._accept_writes
        # The model starts its own handlers when it is built, so restart both to run ours
        for port in (self.rd, self.wr):
            port._handle_reset(True)
            port._handle_reset(False)

    def start(self, env, latency, busy):
        self.env = env
        self.rng = env.rng
        self.latency = latency
        self.busy = busy
        self.bursts = []
        self.b_due = []
        self.b_last = {}
        # Lines whose reads answer SLVERR, and whose writes get a SLVERR B
        self.error_lines = set()
        self.rd.ar_channel.set_pause_generator(random_pause(self.rng, busy))
        self.wr.aw_channel.set_pause_generator(random_pause(self.rng, busy))
        self.wr.w_channel.set_pause_generator(random_pause(self.rng, busy))
        cocotb.start_soon(self._send_reads())
        cocotb.start_soon(self._send_bs())

    def read(self, addr, length):
        return bytes(self.ram.read(addr % MEM_SIZE, length))

    def write(self, addr, data):
        self.ram.write(addr % MEM_SIZE, bytes(data))

    async def _accept_reads(self):
        while True:
            ar = await self.rd.ar_channel.recv()
            addr = int(ar.araddr)
            beats = int(ar.arlen) + 1
            assert (addr % PAGE) + beats * LINE <= PAGE, f"read burst {addr:#x}+{beats} crosses 4 KB"
            data = [self.read(addr + LINE * n, LINE) for n in range(beats)]
            errors = [(addr // LINE + n) in self.error_lines for n in range(beats)]
            due = self.env.cycle + self.rng.randint(*self.latency)
            self.bursts.append({"id": int(ar.arid), "data": data, "errors": errors, "due": due})

    async def _send_reads(self):
        while True:
            await RisingEdge(self.env.dut.clk)
            if not sig(self.env.dut.rst_n):
                self.bursts.clear()
                continue
            if self.rd.r_channel.count() >= 2 or self.rng.random() < self.busy:
                continue
            # Bursts of one ID stay in order; different IDs interleave freely
            seen = set()
            ready = []
            for burst in self.bursts:
                if burst["id"] not in seen and burst["due"] <= self.env.cycle:
                    ready.append(burst)
                seen.add(burst["id"])
            if not ready:
                continue
            burst = self.rng.choice(ready)
            beat = self.rd.r_channel._transaction_obj()
            beat.rid = burst["id"]
            beat.rdata = int.from_bytes(burst["data"].pop(0), "little")
            beat.rlast = int(not burst["data"])
            beat.rresp = SLVERR if burst["errors"].pop(0) else 0
            self.rd.r_channel.send_nowait(beat)
            if not burst["data"]:
                self.bursts.remove(burst)

    async def _accept_writes(self):
        while True:
            aw = await self.wr.aw_channel.recv()
            addr = int(aw.awaddr)
            beats = int(aw.awlen) + 1
            assert (addr % PAGE) + beats * LINE <= PAGE, f"write burst {addr:#x}+{beats} crosses 4 KB"
            for n in range(beats):
                w = await self.wr.w_channel.recv()
                data = int(w.wdata).to_bytes(LINE, "little")
                strb = int(w.wstrb)
                for byte in range(LINE):
                    if strb >> byte & 1:
                        self.write(addr + n * LINE + byte, data[byte:byte + 1])
                assert int(w.wlast) == (n == beats - 1), "WLAST on the wrong beat"
            awid = int(aw.awid)
            failed = any((addr // LINE + n) in self.error_lines for n in range(beats))
            due = max(self.env.cycle + self.rng.randint(*self.latency), self.b_last.get(awid, 0) + 1)
            self.b_last[awid] = due
            self.b_due.append((due, awid, failed))

    async def _send_bs(self):
        while True:
            await RisingEdge(self.env.dut.clk)
            if not sig(self.env.dut.rst_n):
                self.b_due.clear()
                continue
            if not self.wr.b_channel.empty():
                continue
            due = [entry for entry in self.b_due if entry[0] <= self.env.cycle]
            if not due:
                continue
            entry = min(due)
            self.b_due.remove(entry)
            b = self.wr.b_channel._transaction_obj()
            b.bid = entry[1]
            b.bresp = SLVERR if entry[2] else 0
            self.wr.b_channel.send_nowait(b)


class AxiMonitor:
    """Watches the master port: shape, RREADY, fences and read-after-write order."""

    def __init__(self, env):
        self.env = env
        self.ars = []
        self.r_beats = []
        self.w_beats = []
        self.writes = []
        self.fence_checks = 0
        self.fence_overlaps = 0
        cocotb.start_soon(self._run())

    def add_write(self, req):
        req["accepted"] = self.env.cycle
        req["aw"] = 0
        req["b"] = 0
        req["ids"] = []
        req["expected_bursts"] = len(bursts_of(req["addr"], req["len"]))
        self.writes.append(req)

    def _owner(self, addr):
        line = addr // LINE
        for req in self.writes:
            first, count = lines_of(req["addr"], req["len"])
            if req["b"] < req["expected_bursts"] and first <= line < first + count:
                return req
        return None

    async def _run(self):
        dut = self.env.dut
        out_of_reset = 0
        while True:
            await RisingEdge(dut.clk)
            if not sig(dut.rst_n):
                out_of_reset = 0
                continue
            out_of_reset += 1
            if out_of_reset > 1:
                assert sig(dut.m_axi_rready) == 1, "RREADY low out of reset"
            cycle = self.env.cycle
            if sig(dut.m_axi_bvalid) and sig(dut.m_axi_bready):
                bid = sig(dut.m_axi_bid)
                for req in self.writes:
                    if req["b"] < req["aw"] and req["ids"][req["b"]] == bid:
                        req["b"] += 1
                        if req["b"] == req["expected_bursts"]:
                            req["b_cycle"] = cycle
                        break
            if sig(dut.m_axi_rvalid) and sig(dut.m_axi_rready):
                self.r_beats.append(cycle)
            if sig(dut.m_axi_wvalid) and sig(dut.m_axi_wready):
                self.w_beats.append(cycle)
            if sig(dut.m_axi_arvalid) and sig(dut.m_axi_arready):
                addr = sig(dut.m_axi_araddr)
                beats = sig(dut.m_axi_arlen) + 1
                assert beats <= 64 and (addr % PAGE) + beats * LINE <= PAGE
                self.ars.append((cycle, addr, beats))
            if sig(dut.m_axi_awvalid) and sig(dut.m_axi_awready):
                addr = sig(dut.m_axi_awaddr)
                beats = sig(dut.m_axi_awlen) + 1
                assert beats <= 64 and (addr % PAGE) + beats * LINE <= PAGE
                req = self._owner(addr)
                if req is not None:
                    if req["aw"] == 0:
                        req["aw_cycle"] = cycle
                        if req["fence"]:
                            self._check_fence(req, cycle)
                    req["aw"] += 1
                    req["ids"].append(sig(dut.m_axi_awid))

    def _check_fence(self, req, cycle):
        """A fenced write's AW comes after the last B of every earlier placement write.

        Earlier fenced writes may still be waiting for their B; those are counted as overlaps."""
        overlapped = False
        for earlier in self.writes:
            if earlier is req:
                break
            if earlier["fence"]:
                overlapped |= earlier.get("b_cycle", cycle) >= cycle
                continue
            if earlier["port"] not in DATA_PORTS:
                continue
            assert earlier.get("b_cycle", cycle) < cycle, \
                f"fenced write {req['addr']:#x} at AW before the B of {earlier['addr']:#x}"
        self.fence_checks += 1
        self.fence_overlaps += overlapped


class Env:
    def __init__(self, dut, seed, latency=(50, 200), busy=0.2):
        self.dut = dut
        self.rng = random.Random(seed + SEED_OFFSET)
        self.cqe_failed = 0
        dut.cqe_failed.value = 0
        self.cycle = 0
        self._zero_inputs()
        self.mem = HostMemory.attach(self, latency=latency, busy=busy)
        self.monitor = AxiMonitor(self)

    def _zero_inputs(self):
        dut = self.dut
        inputs = ["pay_valid", "pay_seg0_addr", "pay_seg0_len", "pay_seg1_addr", "pay_seg1_len", "pay_retx",
                  "txb_rd_valid", "txb_rd_ticket", "txb_rd_discard", "beat_ready", "free_valid",
                  "free_ticket", "key_base", "inv_valid", "inv_key", "inv_pd", "inv_check_pd", "fence_valid",
                  "msi_lookup", "msi_live", "msi_addr", "msi_data"]
        for port in READ_PORTS:
            inputs += [f"{port}_rd_{f}" for f in ("valid", "addr", "len", "cookie", "land_odd")]
        for port in WRITE_PORTS:
            inputs += [f"{port}_wr_{f}" for f in ("valid", "addr", "len", "src_off", "fence", "cookie")]
            inputs += [f"{port}_wb_{f}" for f in ("valid", "data", "last")]
        for port in ("sch", "rsp"):
            inputs += [f"{port}_mtt_{f}" for f in ("valid", "key", "va", "len", "pd", "need", "remote",
                                                    "rsp_ready")]
        for name in inputs:
            getattr(dut, name).value = 0

    async def start(self):
        Clock(self.dut.clk, 3, unit="ns").start()
        cocotb.start_soon(self._count())
        self.dut.rst_n.value = 0
        for _ in range(8):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        for _ in range(2):
            await RisingEdge(self.dut.clk)

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    def watchdog(self, cycles, report=None):
        async def run():
            for _ in range(cycles):
                await RisingEdge(self.dut.clk)
            if report is not None:
                self.dut._log.error("state at the watchdog: %s", report())
            assert False, f"watchdog: test still running after {cycles} cycles"
        cocotb.start_soon(run())

    async def handshake(self, prefix, fields, valid="valid", ready="ready"):
        """Drive one valid/ready transfer; returns the cycle it happened."""
        for name, value in fields.items():
            getattr(self.dut, f"{prefix}_{name}").value = value
        getattr(self.dut, f"{prefix}_{valid}").value = 1
        while True:
            await RisingEdge(self.dut.clk)
            if sig(getattr(self.dut, f"{prefix}_{ready}")):
                break
        getattr(self.dut, f"{prefix}_{valid}").value = 0
        return self.cycle

    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)


class ReadScoreboard:
    """Expected direct-landing beats per (client, cookie) and inline tickets seen on the bus."""

    def __init__(self, env):
        self.env = env
        self.pending = {}
        self.tickets = []
        self.beats_checked = 0
        self.tasks = [cocotb.start_soon(self._run())]

    def stop(self):
        for task in self.tasks:
            task.cancel()

    def expect(self, client, cookie, addr, length, land_odd):
        line, count = lines_of(addr, length)
        beats = []
        for index in range(count):
            data = self.env.mem.read((line + index) * LINE, LINE)
            beats.append((index, data))
        key = (client, cookie)
        assert key not in self.pending
        self.pending[key] = {"beats": beats, "land_odd": land_odd, "count": count}

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if not sig(dut.rst_n) or not sig(dut.rsp_valid):
                continue
            client = sig(dut.rsp_client)
            if client == CLIENT_KEY:
                continue
            key = (client, sig(dut.rsp_cookie))
            assert key in self.pending, f"unexpected response {key}"
            entry = self.pending[key]
            index, data = entry["beats"].pop(0)
            assert sig(dut.rsp_beat) == index % 64, f"{key}: beat {sig(dut.rsp_beat)} for {index}"
            assert sig(dut.rsp_data).to_bytes(LINE, "little") == data, f"{key}: data of beat {index}"
            has_odd = entry["land_odd"] and entry["beats"]
            if has_odd:
                odd_index, odd_data = entry["beats"].pop(0)
                assert sig(dut.rsp_ticket_valid) == 1, f"{key}: no ticket on beat {index}"
                self.tickets.append((sig(dut.rsp_ticket), [odd_data]))
            else:
                assert sig(dut.rsp_ticket_valid) == 0
            assert sig(dut.rsp_last) == (not entry["beats"]), f"{key}: last flag on beat {index}"
            self.beats_checked += 1
            if not entry["beats"]:
                del self.pending[key]


class Builder:
    """Stands in for the builder and the scheduler's ticket frees; checks every streamed beat."""

    def __init__(self, env, scoreboard, free_share=0.3, discard_share=0.15):
        self.env = env
        self.sb = scoreboard
        self.rng = env.rng
        self.free_share = free_share
        self.discard_share = discard_share
        self.tickets = {}
        self.to_free = set()
        self.stream = []
        self.streamed = 0
        self.inflight = 0
        self.early_takes = 0
        self.tasks = [cocotb.start_soon(job()) for job in (self._reads, self._frees, self._beats)]

    def stop(self):
        for task in self.tasks:
            task.cancel()

    def add(self, ticket, beats, freeable=False):
        assert ticket not in self.tickets and ticket not in self.to_free, f"ticket {ticket} reused early"
        if freeable and self.rng.random() < self.free_share:
            self.to_free.add(ticket)
        else:
            self.tickets[ticket] = beats

    def busy(self):
        return bool(self.tickets or self.to_free or self.stream or self.sb.tickets or self.inflight)

    def _landed(self):
        # Tickets marked early are taken too, so their walks race the last beats landing
        value = sig(self.env.dut.landed) | sig(self.env.dut.early)
        return {t for t in self.tickets if value >> t & 1}

    async def _reads(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            while self.sb.tickets:
                self.add(*self.sb.tickets.pop(0), freeable=True)
            landed = self._landed()
            if not landed or self.rng.random() < 0.3:
                continue
            ticket = self.rng.choice(sorted(landed))
            discard = self.rng.random() < self.discard_share
            beats = self.tickets.pop(ticket)
            self.early_takes += not (sig(dut.landed) >> ticket & 1)
            self.inflight += 1
            await self.env.handshake("txb_rd", {"ticket": ticket, "discard": int(discard)})
            self.inflight -= 1
            if not discard:
                self.stream.append({"beats": list(beats), "accepted": self.env.cycle})

    async def _frees(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            value = sig(dut.landed)
            ready = [t for t in self.to_free if value >> t & 1]
            if not ready:
                continue
            ticket = self.rng.choice(sorted(ready))
            self.to_free.discard(ticket)
            self.inflight += 1
            await self.env.handshake("free", {"ticket": ticket})
            self.inflight -= 1

    async def _beats(self):
        dut = self.env.dut
        while True:
            dut.beat_ready.value = int(self.rng.random() < 0.8)
            await RisingEdge(dut.clk)
            if not (sig(dut.beat_valid) and sig(dut.beat_ready)):
                continue
            assert self.stream, "payload beat with no read outstanding"
            head = self.stream[0]
            if "first" not in head:
                head["first"] = self.env.cycle
            expected = head["beats"].pop(0)
            assert sig(dut.beat_data).to_bytes(LINE, "little") == expected, "payload beat data"
            assert sig(dut.beat_last) == (not head["beats"]), "payload last flag"
            self.streamed += 1
            if not head["beats"]:
                self.stream.pop(0)


def source_files():
    files = []
    for name in ("dma/dma.f", "mtt/mtt.f"):
        for path in read_filelist(name):
            if path not in files:
                files.append(path)
    files += [RTL / "chk" / name for name in ("cps_fifo_chk.sv", "cps_axi4_chk.sv", "cps_dma_chk.sv",
                                              "cps_dma_rd_front_chk.sv",
                                              "cps_mtt_chk.sv")]
    files.append(Path(__file__).resolve().parent / "tb_dma.sv")
    return files


# ---------------------------------------------------------------------------
# Reads
# ---------------------------------------------------------------------------

async def direct_reader(env, sb, port, count, region, odd_share=0.0, log=None, idle=20):
    rng = env.rng
    for cookie in range(count):
        if port == "sch" and rng.random() < odd_share:
            addr = region[0] + rng.randrange(0, (region[1] - region[0]) // 128 - 2) * 128
            length = rng.choice([64, 128, 192, 256])
            land_odd = 1
        else:
            length = rng.choice([rng.randint(1, 128), rng.randint(1, 512), rng.randint(1, 4096)])
            addr = rng.randrange(region[0], region[1] - length)
            land_odd = 0
        sb.expect(READ_PORTS[port], cookie, addr, length, land_odd)
        cycle = await env.handshake(f"{port}_rd", {"addr": addr, "len": length, "cookie": cookie,
                                                   "land_odd": land_odd})
        if log is not None:
            log.append((cycle, bursts_of(addr, length)))
        await env.idle(rng.randint(0, idle))


async def payload_reader(env, builder, count, region, log=None):
    rng = env.rng
    dut = env.dut
    for _ in range(count):
        if rng.random() < 0.3:
            seg0_len = rng.randint(1, 2048)
            page = rng.randrange(region[0] // PAGE + 1, region[1] // PAGE - 1)
            seg0_addr = page * PAGE - seg0_len
            seg1_addr = rng.randrange(region[0] // PAGE, region[1] // PAGE - 1) * PAGE
            seg1_len = rng.randint(1, 4096 - seg0_len)
        else:
            seg0_len = rng.choice([rng.randint(1, 64), rng.randint(1, 512), rng.randint(1, 4096)])
            seg0_addr = rng.randrange(region[0], region[1] - seg0_len)
            seg1_addr = 0
            seg1_len = 0
        beats = []
        for addr, length in ((seg0_addr, seg0_len), (seg1_addr, seg1_len)):
            line, lines = lines_of(addr, length)
            beats += [env.mem.read((line + n) * LINE, LINE) for n in range(lines)]
        fields = {"seg0_addr": seg0_addr, "seg0_len": seg0_len, "seg1_addr": seg1_addr, "seg1_len": seg1_len,
                  "retx": int(rng.random() < 0.2)}
        for name, value in fields.items():
            getattr(dut, f"pay_{name}").value = value
        dut.pay_valid.value = 1
        while True:
            await RisingEdge(dut.clk)
            if sig(dut.pay_ready):
                ticket = sig(dut.pay_ticket)
                break
        dut.pay_valid.value = 0
        if log is not None:
            log.append((env.cycle, bursts_of(seg0_addr, seg0_len) + bursts_of(seg1_addr, seg1_len)))
        builder.add(ticket, beats)
        await env.idle(rng.randint(0, 10))


@cocotb.test()
async def test_reads_and_payload(dut):
    """Direct-landing reads from four clients, inline WQE slots and payload tickets, all at once."""
    env = Env(dut, seed=11)
    await env.start()
    env.watchdog(60000)
    region = (0x10000, 0x90000)
    env.mem.write(region[0], env.rng.randbytes(region[1] - region[0]))
    sb = ReadScoreboard(env)
    builder = Builder(env, sb)

    # Read-issue latency on an idle engine: edges from request valid to ARVALID seen
    sb.expect(CLIENT_CTX, 999, region[0] + 0x40, 64, 0)
    dut.ctx_rd_addr.value = region[0] + 0x40
    dut.ctx_rd_len.value = 64
    dut.ctx_rd_cookie.value = 999
    dut.ctx_rd_land_odd.value = 0
    dut.ctx_rd_valid.value = 1
    issue_latency = None
    edges = 0
    while issue_latency is None:
        await RisingEdge(dut.clk)
        edges += 1
        if sig(dut.ctx_rd_ready):
            dut.ctx_rd_valid.value = 0
        if sig(dut.m_axi_arvalid):
            issue_latency = edges
    dut.ctx_rd_valid.value = 0
    while sb.pending:
        await RisingEdge(dut.clk)
    # Sampled on the edge after it rose, so one edge more than the cycles
    dut._log.info("read issue latency: ARVALID %d cycles after request valid", issue_latency - 1)
    assert issue_latency - 1 <= 3

    tasks = [cocotb.start_soon(direct_reader(env, sb, port, 40, region, odd_share=0.5))
             for port in ("ctx", "sch", "rsp", "dbc")]
    tasks.append(cocotb.start_soon(payload_reader(env, builder, 100, region)))
    for task in tasks:
        await task
    while sb.pending or builder.busy():
        await RisingEdge(dut.clk)
    # A discard goes on freeing one slot per cycle after its handshake
    await env.idle(LANDING_SLOTS // 4)

    assert sig(dut.landed) == 0
    assert sig(dut.u_dma.u_land.slot_free_q) == LANDING_SLOTS, "landing slots leaked"
    assert sig(dut.u_dma.u_land.ticket_free_q) + sig(dut.u_dma.u_land.stage_valid_q) == 128, "tickets leaked"
    assert sb.beats_checked > 1000 and builder.streamed > 1000
    assert builder.early_takes >= 5, "too few tickets were taken before they had landed"
    for cycle, addr, beats in env.monitor.ars:
        assert beats <= 64 and addr % PAGE + beats * LINE <= PAGE
    dut._log.info("checked %d response beats and %d payload beats over %d cycles, %d tickets taken early",
                  sb.beats_checked, builder.streamed, env.cycle, builder.early_takes)


@cocotb.test()
async def test_payload_stream_rate(dut):
    """Back-to-back tickets stream at one beat per cycle; also measures the stream latency."""
    env = Env(dut, seed=12)
    await env.start()
    env.watchdog(20000)
    region = (0x100000, 0x110000)
    env.mem.write(region[0], env.rng.randbytes(region[1] - region[0]))
    tickets = []
    for n in range(4):
        addr = region[0] + n * 2 * PAGE
        fields = {"seg0_addr": addr, "seg0_len": PAGE, "seg1_addr": 0, "seg1_len": 0, "retx": 0}
        for name, value in fields.items():
            getattr(dut, f"pay_{name}").value = value
        dut.pay_valid.value = 1
        while True:
            await RisingEdge(dut.clk)
            if sig(dut.pay_ready):
                tickets.append((sig(dut.pay_ticket), addr))
                break
        dut.pay_valid.value = 0
    while any(not (sig(dut.landed) >> t & 1) for t, _ in tickets):
        await RisingEdge(dut.clk)

    dut.beat_ready.value = 1
    beats = []
    first_valid = None
    accepted = None

    async def collect():
        nonlocal first_valid
        while len(beats) < 4 * 64:
            await RisingEdge(dut.clk)
            if sig(dut.beat_valid):
                if first_valid is None:
                    first_valid = env.cycle
                beats.append((env.cycle, sig(dut.beat_data).to_bytes(LINE, "little"), sig(dut.beat_last)))

    collector = cocotb.start_soon(collect())
    for index, (ticket, _) in enumerate(tickets):
        cycle = await env.handshake("txb_rd", {"ticket": ticket, "discard": 0})
        if index == 0:
            accepted = cycle
    await collector
    expected = b"".join(env.mem.read(addr, PAGE) for _, addr in tickets)
    assert b"".join(data for _, data, _ in beats) == expected
    assert [last for _, _, last in beats] == ([0] * 63 + [1]) * 4
    span = beats[-1][0] - beats[0][0] + 1
    dut._log.info("payload stream latency: first beat valid %d cycles after the read handshake; "
                  "256 beats in %d cycles", first_valid - accepted - 1, span)
    assert span == 256, "stream is not one beat per cycle"
    assert first_valid - accepted - 1 <= 4


@cocotb.test()
async def test_throughput(dut):
    """4 KB payload reads and 4 KB writes at once, 100-cycle host latency, no backpressure."""
    env = Env(dut, seed=51, latency=(100, 100), busy=0.0)
    await env.start()
    env.watchdog(20000)
    rng = env.rng
    count = 40
    region = (0x400000, 0x400000 + count * PAGE)
    env.mem.write(region[0], rng.randbytes(region[1] - region[0]))
    tickets = []

    async def requests():
        for n in range(count):
            fields = {"seg0_addr": region[0] + n * PAGE, "seg0_len": PAGE, "seg1_addr": 0, "seg1_len": 0,
                      "retx": 0}
            for name, value in fields.items():
                getattr(dut, f"pay_{name}").value = value
            dut.pay_valid.value = 1
            while True:
                await RisingEdge(dut.clk)
                if sig(dut.pay_ready):
                    tickets.append((sig(dut.pay_ticket), region[0] + n * PAGE))
                    break
            dut.pay_valid.value = 0

    streamed = []

    async def builder():
        dut.beat_ready.value = 1
        for n in range(count):
            while len(tickets) <= n or not sig(dut.landed) >> tickets[n][0] & 1:
                await RisingEdge(dut.clk)
            await env.handshake("txb_rd", {"ticket": tickets[n][0], "discard": 0})

    async def beats():
        while len(streamed) < count * 64:
            await RisingEdge(dut.clk)
            if sig(dut.beat_valid) and sig(dut.beat_ready):
                streamed.append(sig(dut.beat_data).to_bytes(LINE, "little"))

    async def writes():
        for n in range(count):
            addr = 0x600000 + n * PAGE
            data = rng.randbytes(PAGE)
            await env.handshake("rsp_wr", {"addr": addr, "len": PAGE, "src_off": 0, "fence": 0, "cookie": n})
            for beat in range(64):
                await env.handshake("rsp_wb", {"data": int.from_bytes(data[beat * LINE:(beat + 1) * LINE],
                                                                        "little"),
                                                "last": int(beat == 63)})
            written.append((addr, data))

    written = []
    tasks = [cocotb.start_soon(job()) for job in (requests, builder, beats, writes)]
    for task in tasks:
        await task
    await env.idle(300)
    assert b"".join(streamed) == env.mem.read(region[0], count * PAGE), "payload data"
    for addr, data in written:
        assert env.mem.read(addr, PAGE) == data, f"write at {addr:#x}"
    mon = env.monitor
    read_rate = len(mon.r_beats) / (mon.r_beats[-1] - mon.r_beats[0] + 1)
    write_rate = len(mon.w_beats) / (mon.w_beats[-1] - mon.w_beats[0] + 1)
    dut._log.info("throughput: reads %.2f beats/cycle (%.0f Gb/s), writes %.2f beats/cycle (%.0f Gb/s)",
                  read_rate, read_rate * 512 * 0.333, write_rate, write_rate * 512 * 0.333)
    assert read_rate >= 0.59 and write_rate >= 0.59, "below 100 Gb/s"


# ---------------------------------------------------------------------------
# Writes
# ---------------------------------------------------------------------------

class WriteRegions:
    def __init__(self, start, end):
        self.next = start
        self.end = end

    def take(self, length, rng):
        addr = self.next + rng.randrange(0, 128)
        self.next = (addr + length + 256) // LINE * LINE
        assert self.next < self.end
        return addr


async def writer(env, port, count, regions, checks, fence_share=0.0):
    rng = env.rng
    for cookie in range(count):
        fence = int(rng.random() < fence_share)
        if fence:
            # CQEs, event entries and MSI writes: one aligned half line at most
            length = rng.choice([32, 16, 4, rng.randint(1, 32)])
            addr = regions.take(64, rng) // 64 * 64 + rng.choice([0, 32]) + rng.randrange(0, 33 - length)
        else:
            length = rng.choice([rng.randint(1, 64), rng.randint(1, 700), rng.randint(1, 4096)])
            addr = regions.take(length, rng)
        src_off = rng.randrange(0, LINE)
        await write_request(env, port, cookie, addr, length, src_off, fence, checks, beat_pause=0.2)
        await env.idle(rng.randint(0, 8))


# A whole 32 B write of the completion unit is a CQE: the DMA zeroes its placement tag (bits 176 to
# 183) and, when the tag is valid and the responder marks its number failed, writes status 4
# (bits 15:8) with inv_valid (bit 17) clear.
CQE_TAG_BIT = 176


def cqe_as_written(data, failed):
    value = int.from_bytes(data, "little")
    tag = (value >> CQE_TAG_BIT) & 0xFF
    value &= ~(0xFF << CQE_TAG_BIT)
    if tag & 0x80 and (failed >> (tag & 0x7F)) & 1:
        value = (value & ~(0xFF << 8) & ~(1 << 17)) | (4 << 8)
    return value.to_bytes(32, "little")


async def write_request(env, port, cookie, addr, length, src_off, fence, checks, beat_pause=0.0):
    """One write with random data inside a guard band; done_watcher checks memory when it completes."""
    rng = env.rng
    dut = env.dut
    data = rng.randbytes(length)
    guard = rng.randbytes(length + 128)
    env.mem.write(addr - 64, guard)
    beats = (src_off + length + LINE - 1) // LINE
    stream = rng.randbytes(src_off) + data
    stream += rng.randbytes(beats * LINE - len(stream))
    req = {"port": port, "cookie": cookie, "addr": addr, "len": length, "data": data, "guard": guard,
           "fence": fence}
    if port == "cqe" and length == 32 and addr % 32 == 0:
        req["written"] = cqe_as_written(data, env.cqe_failed)
    checks[(port, cookie)] = req
    await env.handshake(f"{port}_wr", {"addr": addr, "len": length, "src_off": src_off, "fence": fence,
                                        "cookie": cookie})
    env.monitor.add_write(req)
    for beat in range(beats):
        while rng.random() < beat_pause:
            await RisingEdge(dut.clk)
        await env.handshake(f"{port}_wb", {"data": int.from_bytes(stream[beat * LINE:(beat + 1) * LINE], "little"),
                                            "last": int(beat == beats - 1)})


async def done_watcher(env, checks, completed):
    dut = env.dut
    while True:
        await RisingEdge(dut.clk)
        for port in ("ctx", "rsp", "cqe"):
            if sig(getattr(dut, f"{port}_wr_done")):
                key = (port, sig(getattr(dut, f"{port}_wr_done_cookie")))
                assert key in checks, f"done for unknown write {key}"
                req = checks.pop(key)
                assert req["b"] == req["expected_bursts"], f"done before every B of {key}"
                got = env.mem.read(req["addr"] - 64, req["len"] + 128)
                expected = req["guard"][:64] + req.get("written", req["data"]) + req["guard"][64 + req["len"]:]
                assert got == expected, f"memory after write {key} ({req['addr']:#x}, {req['len']} bytes)"
                completed.append(key)


@cocotb.test()
async def test_failed_cqe_status(dut):
    """Receive CQEs whose number the responder marks failed leave the park with status 4 and
    inv_valid clear, behind a slow placement write. CQEs with an unmarked number or without a valid
    tag keep their status, every CQE is written with its tag bits zero, and an MSI-sized write is
    written as it came."""
    env = Env(dut, seed=33)
    await env.start()
    env.watchdog(40000)
    regions = WriteRegions(0x300000, 0x400000)
    checks = {}
    completed = []
    cocotb.start_soon(done_watcher(env, checks, completed))
    env.cqe_failed = (1 << 5) | (1 << 64) | (1 << 127)
    dut.cqe_failed.value = env.cqe_failed
    env.mem.latency = (600, 600)
    await write_request(env, "rsp", 700, regions.take(300, env.rng), 300, 3, 0, checks)
    env.mem.latency = (50, 200)
    patched = 0
    for n, tag in enumerate([0x85, 0x86, 0x05, 0xC0, 0xFF, 0x00, 0x85]):
        addr = regions.take(64, env.rng) // 64 * 64 + 32 * (n % 2)
        value = int.from_bytes(env.rng.randbytes(32), "little") & ~(0xFF << CQE_TAG_BIT)
        req = await tagged_cqe(env, 710 + n, addr, (value | (tag << CQE_TAG_BIT)).to_bytes(32, "little"),
                               checks)
        patched += req["written"][1] == 4
    await write_request(env, "cqe", 740, regions.take(64, env.rng) // 64 * 64 + 4, 4, 0, 1, checks)
    while checks:
        await RisingEdge(dut.clk)
    assert patched == 4, f"{patched} CQEs written with status 4"


async def tagged_cqe(env, cookie, addr, data, checks):
    """A fenced 32 B CQE write with the given bytes."""
    dut = env.dut
    guard = env.rng.randbytes(32 + 128)
    env.mem.write(addr - 64, guard)
    req = {"port": "cqe", "cookie": cookie, "addr": addr, "len": 32, "data": data, "guard": guard,
           "fence": 1, "written": cqe_as_written(data, env.cqe_failed)}
    checks[("cqe", cookie)] = req
    await env.handshake("cqe_wr", {"addr": addr, "len": 32, "src_off": 0, "fence": 1, "cookie": cookie})
    env.monitor.add_write(req)
    await env.handshake("cqe_wb", {"data": int.from_bytes(data + bytes(32), "little"), "last": 1})
    return req


@cocotb.test()
async def test_writes_and_fences(dut):
    """Unaligned writes from four clients, fenced CQE writes, reads of lines still being written, and
    a park filled by CQEs behind one slow placement write."""
    env = Env(dut, seed=21)
    await env.start()
    env.watchdog(60000)
    regions = WriteRegions(0x200000, 0x800000)
    checks = {}
    completed = []
    cocotb.start_soon(done_watcher(env, checks, completed))
    tasks = [cocotb.start_soon(writer(env, port, 40, regions, checks,
                                      fence_share=0.6 if port == "cqe" else 0.0))
             for port in ("ctx", "rsp", "cqe")]
    park_full = []

    async def watch_park():
        while True:
            await RisingEdge(dut.clk)
            used = (sig(dut.u_dma.u_wr.park_push_q) - sig(dut.u_dma.u_wr.park_pop_q)) % (2 * PARK_ENTRIES)
            if used == PARK_ENTRIES:
                park_full.append(env.cycle)

    cocotb.start_soon(watch_park())

    # Read-after-write: ctx reads lines that rsp is still writing
    raw_checked = 0
    for n in range(6):
        await env.idle(env.rng.randint(50, 150))
        length = env.rng.randint(64, 1024)
        addr = regions.take(length, env.rng)
        data = env.rng.randbytes(length)
        req = {"port": "dbc_raw", "addr": addr, "len": length, "fence": 0}
        write = cocotb.start_soon(raw_write(env, addr, data, req))
        while "accepted" not in req:
            await RisingEdge(dut.clk)
        read_addr = addr + env.rng.randrange(0, length)
        read_len = min(16, LINE - read_addr % LINE, addr + length - read_addr)
        read_cookie = 500 + n
        ars_before = len(env.monitor.ars)
        got = await read_back(env, read_addr, read_len, read_cookie)
        await write
        expected = env.mem.read(read_addr, read_len)
        assert got[read_addr % LINE:read_addr % LINE + read_len] == expected == \
            data[read_addr - addr:read_addr - addr + read_len], "read returned stale data"
        line = read_addr // LINE
        for cycle, ar_addr, ar_beats in env.monitor.ars[ars_before:]:
            if ar_addr // LINE <= line < ar_addr // LINE + ar_beats:
                assert cycle > req["b_cycle"], "read issued before the overlapping write's B"
                raw_checked += 1
    for task in tasks:
        await task
    while checks:
        await RisingEdge(dut.clk)

    # One slow placement write, then more CQEs than the park holds
    env.mem.latency = (1500, 1500)
    slow = cocotb.start_soon(write_request(env, "rsp", 900, regions.take(200, env.rng), 200, 5, 0, checks))
    await slow
    # The host model fixes a B's time once the burst's data is in
    while not any(due > env.cycle + 1000 for due, _, _ in env.mem.b_due):
        await RisingEdge(dut.clk)
    env.mem.latency = (50, 200)
    for cookie in range(900, 900 + PARK_ENTRIES + 8):
        addr = regions.take(64, env.rng) // 64 * 64 + 32
        await write_request(env, "cqe", cookie, addr, 32, 0, 1, checks)
    while checks:
        await RisingEdge(dut.clk)
    assert len(completed) == 3 * 40 + 1 + PARK_ENTRIES + 8
    assert env.monitor.fence_checks >= 10 + PARK_ENTRIES
    assert park_full, "the park never filled"
    assert raw_checked == 6
    dut._log.info("%d writes checked, %d fenced, %d read-after-write cases, %d cycles",
                  len(completed), env.monitor.fence_checks, raw_checked, env.cycle)


async def raw_write(env, addr, data, req):
    """A write on the dbc port whose completion the read-after-write case waits on."""
    dut = env.dut
    beats = (len(data) + LINE - 1) // LINE
    stream = data + bytes(beats * LINE - len(data))
    await env.handshake("dbc_wr", {"addr": addr, "len": len(data), "src_off": 0, "fence": 0, "cookie": 4000})
    env.monitor.add_write(req)
    for beat in range(beats):
        await env.handshake("dbc_wb", {"data": int.from_bytes(stream[beat * LINE:(beat + 1) * LINE], "little"),
                                       "last": int(beat == beats - 1)})
    while not sig(dut.dbc_wr_done):
        await RisingEdge(dut.clk)


async def read_back(env, addr, length, cookie):
    dut = env.dut
    await env.handshake("ctx_rd", {"addr": addr, "len": length, "cookie": cookie, "land_odd": 0})
    while True:
        await RisingEdge(dut.clk)
        if sig(dut.rsp_valid) and sig(dut.rsp_client) == CLIENT_CTX and sig(dut.rsp_cookie) == cookie:
            return sig(dut.rsp_data).to_bytes(LINE, "little")


CQ_RING = 0xA00000
CLOCK_NS = 3


@cocotb.test()
async def test_fence_pipeline(dut):
    """Receive completions at a 1 us write latency: each 64 B placement write is followed by its
    32 B CQE, and the CQEs complete at no less than the 25 million messages a second of the
    small-message target, each after its own placement write's B."""
    round_trip = 333
    pairs = 320
    warmup = 64
    target_rate = 25e6
    env = Env(dut, seed=61, latency=(round_trip, round_trip), busy=0.0)
    await env.start()
    env.watchdog(80000)
    rng = env.rng
    regions = WriteRegions(0x300000, 0x900000)
    checks = {}
    completed = []
    cocotb.start_soon(done_watcher(env, checks, completed))
    placed = []
    cqe_done = []

    async def placement():
        for cookie in range(pairs):
            addr = regions.take(64, rng)
            await write_request(env, "rsp", cookie, addr, 64, rng.randrange(0, LINE), 0, checks)
            placed.append(env.cycle)

    async def completions():
        for cookie in range(pairs):
            while len(placed) <= cookie:
                await RisingEdge(dut.clk)
            # Spaced out so that the guard bands around each CQE stay apart
            addr = CQ_RING + cookie * 256 + (cookie % 2) * 32
            await write_request(env, "cqe", cookie, addr, 32, 0, 1, checks)

    async def done_times():
        while len(cqe_done) < pairs:
            await RisingEdge(dut.clk)
            if sig(dut.cqe_wr_done):
                cqe_done.append(env.cycle)

    timer = cocotb.start_soon(done_times())
    tasks = [cocotb.start_soon(job()) for job in (placement, completions)]
    for task in tasks:
        await task
    await timer
    while checks:
        await RisingEdge(dut.clk)

    # Cycles from the B that released a parked CQE to the CQE's AW handshake (AWREADY is always high here)
    release_delays = []
    for index, req in enumerate(env.monitor.writes):
        if req["fence"]:
            last_b = max(earlier["b_cycle"] for earlier in env.monitor.writes[:index] if not earlier["fence"])
            if last_b > req["accepted"]:
                release_delays.append(req["aw_cycle"] - last_b)
    steady = (cqe_done[-1] - cqe_done[warmup]) / (pairs - 1 - warmup)
    rate = 1 / (steady * CLOCK_NS * 1e-9)
    dut._log.info("%d CQEs behind placement writes at a %d-cycle write latency: %.1f cycles apart, "
                  "%.1f million CQEs/s; parked CQE at AW %d to %d cycles after its releasing B",
                  pairs, round_trip, steady, rate / 1e6, min(release_delays), max(release_delays))
    assert len(completed) == 2 * pairs
    assert env.monitor.fence_checks == pairs
    assert env.monitor.fence_overlaps >= pairs // 2, "CQEs did not overlap each other's round trips"
    assert len(release_delays) >= pairs // 2 and max(release_delays) <= 8
    assert rate >= target_rate, f"{rate / 1e6:.1f} million CQEs/s, under {target_rate / 1e6:.0f} million"


# Cookies of the completion unit's event entries and MSIs: the untagged bit 5, the MSI bit 2 and the
# queue in bits 1:0
MSI_COOKIE = 0x24
MSI_LINES = 0xF00000


def pack_queues(values, width):
    return sum(v << (width * q) for q, v in enumerate(values))


@cocotb.test()
async def test_msi_values_at_aw(dut):
    """An MSI of the completion unit waits in the park behind eight 4 KB placement writes whose B
    comes 120 cycles after their data, and software clears MSI_EN, changes MSI_DATA or moves
    MSI_ADDR 0 to 312 cycles after the MSI is handed over, one try each 12 cycles. An MSI whose AW
    comes after the change uses the new values, and none is written once MSI_EN is cleared. One
    whose AW came before it uses the old values. Every MSI follows the B of each placement write
    accepted before it, writes its 4 bytes alone, and gets its done pulse."""
    env = Env(dut, seed=71, latency=(120, 120), busy=0.0)
    await env.start()
    env.watchdog(150000)
    rng = env.rng
    regions = WriteRegions(0x200000, MSI_LINES)
    placement = {}
    live, addrs, datas = [1] * 4, [0] * 4, [0] * 4
    fenced_aws = []
    drops = []
    msi_dones = []

    def drive_registers():
        dut.msi_live.value = pack_queues(live, 1)
        dut.msi_addr.value = pack_queues([a >> 2 for a in addrs], 62)
        dut.msi_data.value = pack_queues(datas, 32)

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            if sig(dut.m_axi_awvalid) and sig(dut.m_axi_awready) and sig(dut.m_axi_awid) >= 16:
                fenced_aws.append((env.cycle, sig(dut.m_axi_awaddr)))
            if sig(dut.u_dma.u_wr.fenced_drop_o):
                drops.append(env.cycle)
            if sig(dut.cqe_wr_done):
                msi_dones.append(sig(dut.cqe_wr_done_cookie))

    cocotb.start_soon(watch())
    dut.msi_lookup.value = 1
    outcomes = {}
    trial = 0
    written_count = 0
    for kind in ("enable", "data", "address"):
        for offset in range(0, 313, 12):
            trial += 1
            q = trial % 4
            line = MSI_LINES + 128 * trial
            old_addr, new_addr = line + 4 * rng.randrange(16), line + 64 + 4 * rng.randrange(16)
            old_data = rng.getrandbits(32) | 1
            new_data = old_data ^ 0x00770000
            addrs[q], datas[q], live[q] = old_addr, old_data, 1
            drive_registers()
            env.mem.write(line, bytes(128))
            for n in range(8):
                await write_request(env, "rsp", 1000 + 8 * trial + n, regions.take(4096, rng), 4096,
                                    rng.randrange(LINE), 0, placement)
            aws_before, drops_before, dones_before = len(fenced_aws), len(drops), len(msi_dones)
            await env.handshake("cqe_wr", {"addr": 0, "len": 4, "src_off": 0, "fence": 1,
                                           "cookie": MSI_COOKIE | q})
            env.monitor.add_write({"port": "cqe", "addr": old_addr, "len": 4, "fence": 1})
            await env.handshake("cqe_wb", {"data": 0, "last": 1})
            await env.idle(offset)
            if kind == "enable":
                live[q] = 0
            elif kind == "data":
                datas[q] = new_data
            else:
                addrs[q] = new_addr
                env.monitor.add_write({"port": "cqe", "addr": new_addr, "len": 4, "fence": 1})
            drive_registers()
            changed = env.cycle
            while sig(dut.u_dma.u_wr.park_push_q) != sig(dut.u_dma.u_wr.park_pop_q):
                await RisingEdge(dut.clk)
            await env.idle(300)

            label = f"{kind} changed {offset} cycles after the MSI was handed over (cycle {changed})"
            aws = fenced_aws[aws_before:]
            assert len(aws) + len(drops) - drops_before == 1, f"{label}: AWs {aws}, drops {drops[drops_before:]}"
            memory = env.mem.read(line, 128)
            if not aws:
                assert kind == "enable" and drops[-1] >= changed, f"{label}: MSI dropped in cycle {drops[-1]}"
                assert memory == bytes(128), f"{label}: dropped MSI wrote memory"
                assert len(msi_dones) == dones_before, f"{label}: done pulse for a dropped MSI"
                outcomes.setdefault(kind, set()).add("after")
                continue
            # The AW handshake follows the cycle in which the MSI took its values
            cycle, aw_addr = aws[0]
            old = (old_addr, old_data)
            new = {"enable": None, "data": (old_addr, new_data), "address": (new_addr, old_data)}[kind]
            if cycle >= changed + 2:
                assert new is not None, f"{label}: MSI at AW in cycle {cycle} after MSI_EN was cleared"
                allowed = [new]
                outcomes.setdefault(kind, set()).add("after")
            elif cycle < changed:
                allowed = [old]
                outcomes.setdefault(kind, set()).add("before")
            else:
                allowed = [old] if new is None else [old, new]
            written = []
            for want_addr, want_data in allowed:
                expected = bytearray(128)
                expected[want_addr - line:want_addr - line + 4] = want_data.to_bytes(4, "little")
                if aw_addr == want_addr & ~(LINE - 1) and memory == bytes(expected):
                    written.append(want_addr)
            assert written, f"{label}: MSI AW in cycle {cycle} at {aw_addr:#x}, line holds {memory.hex()}"
            written_count += 1
            assert msi_dones[dones_before:] == [MSI_COOKIE | q], f"{label}: done pulses {msi_dones[dones_before:]}"
    assert all(outcomes.get(kind) == {"before", "after"} for kind in ("enable", "data", "address")), \
        f"the sweep did not straddle the MSI's AW: {outcomes}"
    assert env.monitor.fence_checks == written_count
    dut._log.info("%d MSIs written and %d dropped, %d fenced AWs checked", written_count, len(drops),
                  env.monitor.fence_checks)


@cocotb.test()
async def test_msi_behind_held_aw(dut):
    """The host takes an AW in 2% of the cycles. An MSI waits in the park behind eight 4 KB
    placement writes, and 64 B context writes made after it keep AWs queued ahead of it once it is
    released. Software clears MSI_EN, changes MSI_DATA or moves MSI_ADDR 0 to 588 cycles after the
    MSI is handed over, one try each 12 cycles. An MSI whose AW is first offered two or more cycles
    after the change uses the new values, none is offered once MSI_EN is cleared, and one offered
    before the change uses the old values. Several changes must fall after the MSI's release and
    before its AW, while the host holds an earlier AW."""
    env = Env(dut, seed=73, latency=(120, 120), busy=0.0)
    await env.start()
    env.mem.wr.aw_channel.set_pause_generator(random_pause(env.rng, 0.98))
    env.watchdog(900000)
    rng = env.rng
    regions = WriteRegions(0x200000, MSI_LINES)
    writes = {}
    live, addrs, datas = [1] * 4, [0] * 4, [0] * 4
    offers = []
    drops = []
    released = []
    msi_dones = []
    plain_dones = []

    def drive_registers():
        dut.msi_live.value = pack_queues(live, 1)
        dut.msi_addr.value = pack_queues([a >> 2 for a in addrs], 62)
        dut.msi_data.value = pack_queues(datas, 32)

    # First offer of each fenced AW, the first cycle each MSI was due to leave the park, drops and
    # done pulses
    async def watch():
        held = False
        due = False
        while True:
            await RisingEdge(dut.clk)
            valid = sig(dut.m_axi_awvalid)
            if valid and not held and sig(dut.m_axi_awid) >= 16:
                offers.append((env.cycle, sig(dut.m_axi_awaddr)))
            held = valid and not sig(dut.m_axi_awready)
            msi_due = sig(dut.u_dma.u_wr.head_due) and sig(dut.u_dma.u_wr.head_msi)
            if msi_due and not due:
                released.append(env.cycle)
            due = msi_due
            if sig(dut.u_dma.u_wr.fenced_drop_o):
                drops.append(env.cycle)
            if sig(dut.cqe_wr_done):
                msi_dones.append(sig(dut.cqe_wr_done_cookie))
            plain_dones.extend(port for port in ("ctx", "rsp") if sig(getattr(dut, f"{port}_wr_done")))

    async def context_writes(stop):
        count = 0
        while not stop:
            await write_request(env, "ctx", 3000 + count, regions.take(64, rng) // LINE * LINE, 64, 0, 0, writes)
            count += 1
        return count

    cocotb.start_soon(watch())
    dut.msi_lookup.value = 1
    outcomes = {}
    waited = 0
    trial = 0
    written_count = 0
    placed = 0
    for kind in ("enable", "data", "address"):
        for offset in range(0, 589, 12):
            trial += 1
            q = trial % 4
            line = MSI_LINES + 128 * trial
            old_addr, new_addr = line + 4 * rng.randrange(16), line + 64 + 4 * rng.randrange(16)
            old_data = rng.getrandbits(32) | 1
            new_data = old_data ^ 0x00770000
            addrs[q], datas[q], live[q] = old_addr, old_data, 1
            drive_registers()
            env.mem.write(line, bytes(128))
            for n in range(8):
                await write_request(env, "rsp", 1000 + 8 * trial + n, regions.take(4096, rng), 4096,
                                    rng.randrange(LINE), 0, writes)
            placed += 8
            offers_before, drops_before, dones_before = len(offers), len(drops), len(msi_dones)
            released_before = len(released)
            await env.handshake("cqe_wr", {"addr": 0, "len": 4, "src_off": 0, "fence": 1,
                                           "cookie": MSI_COOKIE | q})
            env.monitor.add_write({"port": "cqe", "addr": old_addr, "len": 4, "fence": 1})
            await env.handshake("cqe_wb", {"data": 0, "last": 1})
            stop = []
            filler = cocotb.start_soon(context_writes(stop))
            await env.idle(offset)
            if kind == "enable":
                live[q] = 0
            elif kind == "data":
                datas[q] = new_data
            else:
                addrs[q] = new_addr
                env.monitor.add_write({"port": "cqe", "addr": new_addr, "len": 4, "fence": 1})
            drive_registers()
            changed = env.cycle
            while len(offers) == offers_before and len(drops) == drops_before:
                await RisingEdge(dut.clk)
            stop.append(True)
            placed += await filler
            while len(plain_dones) < placed or sig(dut.u_dma.u_wr.park_push_q) != sig(dut.u_dma.u_wr.park_pop_q):
                await RisingEdge(dut.clk)
            await env.idle(50)

            label = f"{kind} changed {offset} cycles after the MSI was handed over (cycle {changed})"
            aws = offers[offers_before:]
            assert len(aws) + len(drops) - drops_before == 1, f"{label}: AWs {aws}, drops {drops[drops_before:]}"
            assert len(released) == released_before + 1, f"{label}: released in cycles {released[released_before:]}"
            release = released[-1]
            memory = env.mem.read(line, 128)
            if not aws:
                assert kind == "enable" and drops[-1] >= changed, f"{label}: MSI dropped in cycle {drops[-1]}"
                assert memory == bytes(128), f"{label}: dropped MSI wrote memory"
                assert len(msi_dones) == dones_before, f"{label}: done pulse for a dropped MSI"
                outcomes.setdefault(kind, set()).add("after")
                waited += release <= changed
                continue
            cycle, aw_addr = aws[0]
            old = (old_addr, old_data)
            new = {"enable": None, "data": (old_addr, new_data), "address": (new_addr, old_data)}[kind]
            if cycle >= changed + 2:
                assert new is not None, f"{label}: MSI offered on AW in cycle {cycle} after MSI_EN was cleared"
                allowed = [new]
                outcomes.setdefault(kind, set()).add("after")
                waited += release <= changed
            elif cycle < changed:
                allowed = [old]
                outcomes.setdefault(kind, set()).add("before")
            else:
                allowed = [old] if new is None else [old, new]
            written = []
            for want_addr, want_data in allowed:
                expected = bytearray(128)
                expected[want_addr - line:want_addr - line + 4] = want_data.to_bytes(4, "little")
                if aw_addr == want_addr & ~(LINE - 1) and memory == bytes(expected):
                    written.append(want_addr)
            assert written, (f"{label}: MSI released in cycle {release} and offered on AW in cycle {cycle} at "
                             f"{aw_addr:#x}, line holds {memory.hex()}")
            written_count += 1
            assert msi_dones[dones_before:] == [MSI_COOKIE | q], f"{label}: done pulses {msi_dones[dones_before:]}"
    assert all(outcomes.get(kind) == {"before", "after"} for kind in ("enable", "data", "address")), \
        f"the sweep did not straddle the MSI's AW: {outcomes}"
    assert waited >= 10, f"only {waited} changes fell between an MSI's release and its AW"
    assert env.monitor.fence_checks == written_count
    dut._log.info("%d MSIs written and %d dropped, %d changes while the MSI waited, %d cycles", written_count,
                  len(drops), waited, env.cycle)


class ReadTracker:
    """Follows read bursts by AXI ID: the cycle of each burst's last R beat, in AR order per ID."""

    def __init__(self, env):
        self.env = env
        self.ars = []
        self.open = {}
        self.last_beat = {}
        self.beats = {}
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if not sig(dut.rst_n):
                continue
            if sig(dut.m_axi_arvalid) and sig(dut.m_axi_arready):
                index = len(self.ars)
                self.ars.append((sig(dut.m_axi_araddr), sig(dut.m_axi_arlen) + 1, sig(dut.m_axi_arid)))
                self.open.setdefault(sig(dut.m_axi_arid), []).append(index)
                self.beats[index] = []
            if sig(dut.m_axi_rvalid) and sig(dut.m_axi_rready):
                index = self.open[sig(dut.m_axi_rid)][0]
                self.beats[index].append(self.env.cycle)
                if sig(dut.m_axi_rlast):
                    self.open[sig(dut.m_axi_rid)].pop(0)
                    self.last_beat[index] = self.env.cycle

    def request_ends(self, log, partial=False):
        """Last R beat of each logged request. The splitter issues requests in acceptance order,
        so the ARs are taken in turn, and each must match its request's burst. With partial, ARs of
        requests left out of the log may follow."""
        ends = []
        index = 0
        for cycle, bursts in sorted(log, key=lambda entry: entry[0]):
            end = 0
            for addr, beats in bursts:
                ar_addr, ar_beats, _ = self.ars[index]
                assert (ar_addr, ar_beats) == (addr, beats), f"AR {index} does not match its request"
                end = max(end, self.last_beat[index])
                index += 1
            ends.append((cycle, end))
        assert partial or index == len(self.ars), "ARs left over after the logged requests"
        return ends


@cocotb.test()
async def test_invalidation_fence(dut):
    """Fences among reads and writes: each done pulse follows the last R beat of every read and the
    last B of every write accepted before its fence, and comes within a few cycles of the later."""
    env = Env(dut, seed=71)
    await env.start()
    env.watchdog(80000)
    rng = env.rng
    region = (0x10000, 0x90000)
    env.mem.write(region[0], rng.randbytes(region[1] - region[0]))
    sb = ReadScoreboard(env)
    builder = Builder(env, sb)
    tracker = ReadTracker(env)
    regions = WriteRegions(0x200000, 0x800000)
    checks = {}
    completed = []
    cocotb.start_soon(done_watcher(env, checks, completed))
    read_log = []
    fences = []
    dones = []

    async def watch_done():
        while True:
            await RisingEdge(dut.clk)
            if sig(dut.fence_done):
                dones.append(env.cycle)

    async def fencer():
        while not traffic.done():
            await env.idle(rng.randint(0, 40))
            fences.append(await env.handshake("fence", {}))

    async def all_traffic(tasks):
        for task in tasks:
            await task

    cocotb.start_soon(watch_done())

    # With ARREADY held low the splitter holds an accepted read that has no tag yet; a fence then
    # must wait for that read too, the longest of them
    env.mem.latency = (400, 400)
    env.mem.rd.ar_channel.set_pause_generator(itertools.repeat(True))
    for cookie, length in enumerate([LINE, LINE, PAGE]):
        addr = region[0] + cookie * PAGE
        sb.expect(CLIENT_CTX, 900 + cookie, addr, length, 0)
        cycle = await env.handshake("ctx_rd", {"addr": addr, "len": length, "cookie": 900 + cookie, "land_odd": 0})
        read_log.append((cycle, bursts_of(addr, length)))
    await env.idle(4)
    assert sig(dut.u_dma.u_rd_issue.untagged_o), "the last read took a tag"
    fences.append(await env.handshake("fence", {}))
    env.mem.rd.ar_channel.set_pause_generator(random_pause(rng, env.mem.busy))
    while len(dones) < 1:
        await RisingEdge(dut.clk)

    # A CQE parked behind a slow placement write, then a fence: it must wait for the CQE's B too
    env.mem.latency = (600, 600)
    await write_request(env, "rsp", 950, regions.take(100, rng), 100, 0, 0, checks)
    while not any(due > env.cycle + 400 for due, _, _ in env.mem.b_due):
        await RisingEdge(dut.clk)
    env.mem.latency = (50, 200)
    await write_request(env, "cqe", 950, regions.take(64, rng) // 64 * 64, 32, 0, 1, checks)
    fences.append(await env.handshake("fence", {}))
    while len(dones) < 2:
        await RisingEdge(dut.clk)

    tasks = [cocotb.start_soon(direct_reader(env, sb, port, 60, region, odd_share=0.3, log=read_log))
             for port in ("ctx", "rsp", "dbc")]
    tasks.append(cocotb.start_soon(payload_reader(env, builder, 120, region, log=read_log)))
    tasks += [cocotb.start_soon(writer(env, port, 60, regions, checks, fence_share=0.4 if port == "cqe" else 0.0))
              for port in ("rsp", "cqe")]
    traffic = cocotb.start_soon(all_traffic(tasks))
    await fencer()
    while checks or sb.pending or builder.busy() or len(dones) < len(fences):
        await RisingEdge(dut.clk)
    await env.idle(20)

    assert len(dones) == len(fences), "one done pulse per fence"
    read_ends = tracker.request_ends(read_log)
    writes = env.monitor.writes
    waited = 0
    for fence, done in zip(fences, dones):
        assert done > fence
        # Coroutines read the cycle count in either order at an edge, so accesses logged within a
        # cycle of the fence may fall on either side of it
        ends = [end for cycle, end in read_ends if cycle < fence - 1]
        ends += [write["b_cycle"] for write in writes if write["accepted"] < fence - 1]
        near = [end for cycle, end in read_ends if abs(cycle - fence) <= 1]
        near += [write["b_cycle"] for write in writes if abs(write["accepted"] - fence) <= 1]
        late = [end for end in ends if end >= done]
        assert not late, f"fence at {fence} done at {done} before accesses that ended at {late}"
        last = max(ends + near + [fence])
        assert done - last <= 6, f"fence at {fence} done at {done}, {done - last} cycles after its last access"
        waited += last > fence
    assert len(fences) >= 10 and waited >= len(fences) // 2, "too few fences had accesses to wait for"
    dut._log.info("%d fences checked against %d reads and %d writes, %d of them waited",
                  len(fences), len(read_ends), len(writes), waited)


async def payload_request(env, seg0_addr, seg0_len, seg1_addr=0, seg1_len=0, retx=0):
    """Present one payload read; returns its ticket and the handshake cycle."""
    dut = env.dut
    fields = {"seg0_addr": seg0_addr, "seg0_len": seg0_len, "seg1_addr": seg1_addr, "seg1_len": seg1_len,
              "retx": retx}
    for name, value in fields.items():
        getattr(dut, f"pay_{name}").value = value
    dut.pay_valid.value = 1
    while True:
        await RisingEdge(dut.clk)
        if sig(dut.pay_ready):
            break
    dut.pay_valid.value = 0
    return sig(dut.pay_ticket), env.cycle


async def stream_ticket(env, ticket, beats):
    """Read one ticket as the builder does; returns (cycle, data, last, error) per beat."""
    dut = env.dut
    dut.beat_ready.value = 1
    await env.handshake("txb_rd", {"ticket": ticket, "discard": 0})
    got = []
    while len(got) < beats:
        await RisingEdge(dut.clk)
        if sig(dut.beat_valid):
            got.append((env.cycle, sig(dut.beat_data).to_bytes(LINE, "little"), sig(dut.beat_last),
                        sig(dut.beat_error)))
    return got


@cocotb.test()
async def test_retransmission_priority(dut):
    """A retransmission's payload read skips the round robin of busy direct readers, dips into the
    landing reserve, and holds later payload reads back until its last beat has arrived."""
    env = Env(dut, seed=81, latency=(150, 250), busy=0.1)
    await env.start()
    env.watchdog(60000)
    rng = env.rng
    region = (0x100000, 0x180000)
    env.mem.write(region[0], rng.randbytes(region[1] - region[0]))
    sb = ReadScoreboard(env)
    tracker = ReadTracker(env)
    read_log = []

    # Every direct port requests back to back, so the round robin is always contended
    flood = [cocotb.start_soon(direct_reader(env, sb, port, 100000, region, log=read_log, idle=0))
             for port in ("ctx", "rsp", "dbc")]

    # Fill the landing buffer with payload nobody reads, until only the reserve is left
    held = []
    page = region[0] // PAGE
    while True:
        dut.pay_seg0_addr.value = page * PAGE
        dut.pay_seg0_len.value = PAGE
        dut.pay_seg1_len.value = 0
        dut.pay_retx.value = 0
        dut.pay_valid.value = 1
        accepted = False
        for _ in range(400):
            await RisingEdge(dut.clk)
            if sig(dut.pay_ready):
                accepted = True
                break
        dut.pay_valid.value = 0
        if not accepted:
            break
        held.append(sig(dut.pay_ticket))
        read_log.append((env.cycle, bursts_of(page * PAGE, PAGE)))
        page += 1
    free = sig(dut.u_dma.u_land.slot_free_q)
    assert free < 2 * (PAGE // LINE) + 1, f"{free} landing slots left after the fill"
    assert free >= PAGE // LINE, "the reserve was used by plain payload reads"

    # Only a retransmission fits now
    reserve_addr = page * PAGE
    reserve_ticket, reserve_accepted = await payload_request(env, reserve_addr, PAGE, retx=1)
    read_log.append((reserve_accepted, bursts_of(reserve_addr, PAGE)))
    reserve_beats = await stream_ticket(env, reserve_ticket, PAGE // LINE)
    assert b"".join(data for _, data, _, _ in reserve_beats) == env.mem.read(reserve_addr, PAGE)
    for ticket in held:
        await env.handshake("free", {"ticket": ticket})
    await env.idle(300)

    # Retransmissions presented among the direct reads at several points of the round robin, the
    # last one with a plain read presented right behind it
    presents = []
    for n in range(6):
        await env.idle(rng.randint(0, 5))
        addr = (page + 1 + n) * PAGE
        presents.append(env.cycle)
        ticket, accepted = await payload_request(env, addr, PAGE, retx=1)
        read_log.append((accepted, bursts_of(addr, PAGE)))
        presents[-1] = (presents[-1], accepted)
        if n < 5:
            beats = await stream_ticket(env, ticket, PAGE // LINE)
            assert b"".join(data for _, data, _, _ in beats) == env.mem.read(addr, PAGE)
    retx_addr = addr
    retx_ticket = ticket
    presented, retx_accepted = presents[-1]
    plain_ticket, plain_accepted = await payload_request(env, retx_addr + PAGE, PAGE)
    read_log.append((plain_accepted, bursts_of(retx_addr + PAGE, PAGE)))
    retx_beats = await stream_ticket(env, retx_ticket, PAGE // LINE)
    plain_beats = await stream_ticket(env, plain_ticket, PAGE // LINE)
    for task in flood:
        task.cancel()
    for name in ("ctx_rd_valid", "rsp_rd_valid", "dbc_rd_valid"):
        getattr(dut, name).value = 0
    await env.idle(800)

    assert b"".join(data for _, data, _, _ in retx_beats) == env.mem.read(retx_addr, PAGE)
    assert b"".join(data for _, data, _, _ in plain_beats) == env.mem.read(retx_addr + PAGE, PAGE)
    # Only the requests accepted by now have their ARs matched
    log = [entry for entry in read_log if entry[0] <= plain_accepted]
    ends = dict(tracker.request_ends(log, partial=True))
    retx_end = ends[retx_accepted]
    direct_during = [cycle for cycle, _ in read_log if retx_accepted < cycle < retx_end]
    # The read already held for the splitter goes first; no other overtakes a retransmission
    direct_before = max(sum(start < cycle < accepted for cycle, _ in read_log) for start, accepted in presents)
    dut._log.info("with %d landing slots free a retransmission of %d lines was accepted; the next one "
                  "%d cycles after it was presented, behind up to %d direct reads, its last beat %d cycles "
                  "later, the payload read behind it %d cycles after that, %d direct reads in between",
                  free, PAGE // LINE, retx_accepted - presented, direct_before,
                  retx_end - retx_accepted, plain_accepted - retx_end, len(direct_during))
    assert direct_before <= 1, "a retransmission waited its turn in the round robin"
    # A tag is kept for it, so it waits only for the splitter to finish the request in hand
    waits = [accepted - start for start, accepted in presents]
    dut._log.info("retransmissions accepted %s cycles after they were presented", waits)
    assert max(waits) <= 8, "a retransmission waited for a read tag"
    assert plain_accepted > retx_end, "a payload read was accepted before the retransmission had landed"
    assert direct_during, "direct reads stopped while the retransmission was in flight"


@cocotb.test()
async def test_early_start(dut):
    """The early bit rises once a beat of the last burst has landed and at least as many beats have
    landed as are still to come; the ticket then streams without a gap on a host that returns the
    beats back to back, and with correct data on a slow host."""
    env = Env(dut, seed=91, latency=(200, 200), busy=0.0)
    await env.start()
    env.watchdog(40000)
    region = (0x200000, 0x240000)
    env.mem.write(region[0], env.rng.randbytes(region[1] - region[0]))
    tracker = ReadTracker(env)

    async def one(seg0_addr, lines, gapless):
        ars_before = len(tracker.ars)
        ticket, _ = await payload_request(env, seg0_addr, lines * LINE)
        while not (sig(dut.early) >> ticket & 1):
            await RisingEdge(dut.clk)
        early_cycle = env.cycle
        landed_then = sig(dut.landed) >> ticket & 1
        beats = await stream_ticket(env, ticket, lines)
        await env.idle(20)
        assert not (sig(dut.landed) >> ticket & 1) and not (sig(dut.early) >> ticket & 1), \
            "a ticket kept its landed or early bit after its walk"
        bursts = bursts_of(seg0_addr, lines * LINE)
        # Beats of this request by cycle, from the AXI side
        indexes = list(range(ars_before, ars_before + len(bursts)))
        arrivals = sorted(cycle for index in indexes for cycle in tracker.beats[index])
        last_burst_first = lines - bursts[-1][1]
        needed = max(last_burst_first + 1, (lines + 1) // 2)
        arrived = sum(cycle < early_cycle for cycle in arrivals)
        assert arrived >= needed, f"early after {arrived} beats, {needed} needed"
        assert early_cycle - arrivals[needed - 1] <= 4, "early bit late"
        assert not landed_then or lines == 1
        assert b"".join(data for _, data, _, _ in beats) == env.mem.read(seg0_addr, lines * LINE)
        assert [last for _, _, last, _ in beats] == [0] * (lines - 1) + [1]
        span = beats[-1][0] - beats[0][0] + 1
        dut._log.info("%d lines in %d bursts: early after %d beats had arrived, streamed in %d cycles",
                      lines, len(bursts), arrived, span)
        if gapless:
            assert span == lines, "gap in an early stream"
        return span

    page = region[0] // PAGE
    await one(page * PAGE, 64, True)
    # Bursts of 60 and 4 lines: half has landed long before the last burst starts
    await one((page + 2) * PAGE - 60 * LINE, 64, True)
    await one((page + 4) * PAGE + 5 * LINE, 20, True)
    # A slow host: the stream may stall but never reads a beat that has not landed
    env.mem.busy = 0.6
    spans = [await one((page + 6 + 2 * n) * PAGE, 64, False) for n in range(3)]
    assert max(spans) > 64, "the slow host never made the stream wait"


@cocotb.test()
async def test_host_errors(dut):
    """Reads and writes answered with SLVERR: the error bit marks response beats from the failing
    one on, every streamed beat of a landed payload, and the write's done pulse; each failed request
    is counted once."""
    env = Env(dut, seed=101)
    await env.start()
    env.watchdog(60000)
    rng = env.rng
    region = (0x300000, 0x340000)
    env.mem.write(region[0], rng.randbytes(region[1] - region[0]))
    bad = {region[0] // LINE + rng.randrange(0, (region[1] - region[0]) // LINE) for _ in range(60)}
    env.mem.error_lines = bad
    counted = 0

    async def count():
        nonlocal counted
        while True:
            await RisingEdge(dut.clk)
            counted += sig(dut.host_error_count)

    cocotb.start_soon(count())
    failed = 0

    # Direct reads
    for cookie in range(60):
        length = rng.choice([64, 512, 2048, 4096])
        addr = rng.randrange(region[0], region[1] - length)
        first, lines = lines_of(addr, length)
        bad_beats = [n for n in range(lines) if first + n in bad]
        await env.handshake("ctx_rd", {"addr": addr, "len": length, "cookie": cookie, "land_odd": 0})
        errors = []
        while len(errors) < lines:
            await RisingEdge(dut.clk)
            if sig(dut.rsp_valid) and sig(dut.rsp_cookie) == cookie:
                errors.append(sig(dut.rsp_error))
        expected = [int(bool(bad_beats) and n >= bad_beats[0]) for n in range(lines)]
        assert errors == expected, f"read {cookie}: error flags {errors}, expected {expected}"
        failed += bool(bad_beats)

    # Payload reads, streamed after they have landed
    for _ in range(30):
        length = rng.choice([64, 1024, 4096])
        addr = rng.randrange(region[0], region[1] - length)
        first, lines = lines_of(addr, length)
        has_bad = any(first + n in bad for n in range(lines))
        ticket, _ = await payload_request(env, addr, length)
        while not (sig(dut.landed) >> ticket & 1):
            await RisingEdge(dut.clk)
        beats = await stream_ticket(env, ticket, lines)
        assert [error for _, _, _, error in beats] == [int(has_bad)] * lines
        failed += has_bad

    # Writes, fenced and plain
    checks = {}
    regions = WriteRegions(region[0], region[1])
    write_errors = 0
    for cookie in range(40):
        fence = cookie % 3 == 0
        length = 32 if fence else rng.choice([64, 700, 3000])
        addr = regions.take(length, rng)
        if fence:
            addr = addr // 64 * 64
        first, lines = lines_of(addr, length)
        has_bad = any(first + n in bad for n in range(lines))
        port = "cqe" if fence else "rsp"
        await write_request(env, port, cookie, addr, length, 0, int(fence), checks)
        while not sig(getattr(dut, f"{port}_wr_done")):
            await RisingEdge(dut.clk)
        assert sig(getattr(dut, f"{port}_wr_done_cookie")) == cookie
        assert sig(getattr(dut, f"{port}_wr_done_error")) == int(has_bad), f"write {cookie} error flag"
        failed += has_bad
        write_errors += has_bad
    await env.idle(20)
    dut._log.info("%d failed requests counted, %d of them writes", counted, write_errors)
    assert write_errors >= 3 and failed >= 10
    assert counted == failed


@cocotb.test()
async def test_host_errors_together(dut):
    """Reads and writes that fail in the same cycles are all counted, with both counter rows
    pulsing together at least once."""
    env = Env(dut, seed=103, latency=(60, 60), busy=0.0)
    await env.start()
    env.watchdog(40000)
    region = (0x380000, 0x3A0000)
    env.mem.error_lines = set(range(region[0] // LINE, region[1] // LINE))
    counted = 0
    both = 0

    async def count():
        nonlocal counted, both
        while True:
            await RisingEdge(dut.clk)
            value = sig(dut.host_error_count)
            counted += value
            both += value == 2

    cocotb.start_soon(count())
    reads = 48
    writes = 48

    async def reader():
        for cookie in range(reads):
            await env.handshake("ctx_rd", {"addr": region[0] + cookie * 0x200, "len": 64,
                                           "cookie": cookie, "land_odd": 0})

    async def write_all():
        checks = {}
        for cookie in range(writes):
            await write_request(env, "rsp", cookie, region[0] + 0x10000 + cookie * 0x200, 64, 0, 0, checks)

    done = 0

    async def done_count():
        nonlocal done
        while True:
            await RisingEdge(dut.clk)
            done += sig(dut.rsp_wr_done)

    cocotb.start_soon(done_count())
    read_task = cocotb.start_soon(reader())
    await write_all()
    await read_task
    while done < writes:
        await RisingEdge(dut.clk)
    await env.idle(400)
    dut._log.info("%d failures counted, %d cycles with two", counted, both)
    assert both > 0, "no read and write failed in the same cycle"
    assert counted == reads + writes


# ---------------------------------------------------------------------------
# Translation
# ---------------------------------------------------------------------------

KEY_BASE = 0xC00000
PT_BASE = 0xD00000


def key_entry(key_byte, pd, state, rights, page_2m, generation, base_va, length, pt_addr):
    value = key_byte | pd << 8 | state << 24 | rights << 32 | page_2m << 40 | generation << 48
    value |= base_va << 56 | length << 120 | pt_addr << 184
    return value.to_bytes(64, "little")


class Region:
    def __init__(self, env, index, key_byte, pd, rights, page_2m, base_va, length, state=STATE_VALID):
        self.index = index
        self.key = index << 8 | key_byte
        self.key_byte = key_byte
        self.pd = pd
        self.rights = rights
        self.page_2m = page_2m
        self.base_va = base_va
        self.length = length
        self.state = state
        self.shift = 21 if page_2m else 12
        self.pt_addr = PT_BASE + index * 0x1000
        pages = ((base_va % (1 << self.shift)) + length + (1 << self.shift) - 1) >> self.shift
        self.frames = [env.rng.randrange(1, 1 << 30) << self.shift for _ in range(pages)]
        table = b"".join(frame.to_bytes(8, "little") for frame in self.frames)
        env.mem.write(self.pt_addr, table)
        self.write_entry(env, generation=env.rng.randrange(0, 255))

    def write_entry(self, env, generation):
        self.generation = generation
        env.mem.write(KEY_BASE + self.index * 64,
                      key_entry(self.key_byte, self.pd, self.state, self.rights, self.page_2m, generation,
                                self.base_va, self.length, self.pt_addr))

    def expect(self, key, va, length, pd, need):
        """Reference answer of a lookup: status, then the two segments."""
        if length == 0:
            return (KEY_OK, 0, 0, 0, 0)
        if self.state != STATE_VALID:
            return (KEY_ERR_STATE, 0, 0, 0, 0)
        if key & 0xFF != self.key_byte:
            return (KEY_ERR_KEY_BYTE, 0, 0, 0, 0)
        if pd != self.pd:
            return (KEY_ERR_PD, 0, 0, 0, 0)
        if need & ~self.rights:
            return (KEY_ERR_RIGHTS, 0, 0, 0, 0)
        if va < self.base_va or va + length > self.base_va + self.length:
            return (KEY_ERR_BOUNDS, 0, 0, 0, 0)
        size = 1 << self.shift
        page = (va >> self.shift) - (self.base_va >> self.shift)
        offset = va % size
        seg0_len = min(length, size - offset)
        seg1_len = length - seg0_len
        seg1_addr = self.frames[page + 1] if seg1_len else 0
        return (KEY_OK, self.frames[page] + offset, seg0_len, seg1_addr, seg1_len)


async def lookup(env, port, key, va, length, pd, need, remote=0):
    dut = env.dut
    await env.handshake(f"{port}_mtt", {"key": key, "va": va, "len": length, "pd": pd, "need": need,
                                         "remote": remote})
    getattr(dut, f"{port}_mtt_rsp_ready").value = 1
    while True:
        await RisingEdge(dut.clk)
        if sig(getattr(dut, f"{port}_mtt_rsp_valid")):
            break
    getattr(dut, f"{port}_mtt_rsp_ready").value = 0
    return tuple(sig(getattr(dut, f"{port}_mtt_{f}"))
                 for f in ("status", "seg0_addr", "seg0_len", "seg1_addr", "seg1_len"))


async def invalidate(env, key, pd, check_pd=1):
    dut = env.dut
    await env.handshake("inv", {"key": key, "pd": pd, "check_pd": check_pd})
    while True:
        await RisingEdge(dut.clk)
        if sig(dut.inv_rsp_valid):
            return sig(dut.inv_rsp_ok)


@cocotb.test()
async def test_mtt(dut):
    """Key checks, 4 KB and 2 MB pages, page crossings, prefetch and deregistration."""
    env = Env(dut, seed=31)
    dut.key_base.value = KEY_BASE
    await env.start()
    env.watchdog(60000)
    rng = env.rng
    small = Region(env, 5, 0x3C, 0x11, LOCAL_WRITE | REMOTE_WRITE | REMOTE_READ, 0, 0x7F0012345A00, 48 * PAGE)
    large = Region(env, 0x1234, 0x9A, 0x22, LOCAL_WRITE | REMOTE_READ, 1, 0x40000000 + 0x1F0000, 5 << 20)
    freed = Region(env, 77, 0x01, 0x11, LOCAL_WRITE, 0, 0x100000, 8 * PAGE, state=STATE_FREE)
    # Key index 0 as software leaves it when nothing is registered there: an all-zero free entry
    blank = Region(env, 0, 0x00, 0, 0, 0, 0, 0, state=STATE_FREE)

    cases = []
    # Hits within a page, page crossings in and across page-table lines, streaming through the region
    for offset in range(0, 40 * PAGE, PAGE):
        cases.append((small, small.key, small.base_va + offset + 0x80, 2048, small.pd, LOCAL_WRITE))
    cases.append((small, small.key, small.base_va + 7 * PAGE - 0x5A00 + 0xF00, 1000, small.pd, REMOTE_WRITE))
    cases.append((small, small.key, (small.base_va | 0xFFF) - 100 + 7 * PAGE, 300, small.pd, REMOTE_READ))
    cases.append((small, small.key, (small.base_va | 0xFFF) - 10 + 2 * PAGE, 4096, small.pd, 0))
    cases.append((small, small.key, small.base_va, 0, small.pd, 0))
    # Errors
    cases.append((small, small.key ^ 0x01, small.base_va + 100, 64, small.pd, 0))
    cases.append((small, small.key, small.base_va + 100, 64, small.pd + 1, 0))
    cases.append((small, small.key, small.base_va + 100, 64, small.pd, REMOTE_ATOMIC))
    cases.append((small, small.key, small.base_va - 1, 64, small.pd, 0))
    cases.append((small, small.key, small.base_va + small.length - 63, 64, small.pd, 0))
    cases.append((freed, freed.key, freed.base_va, 64, freed.pd, 0))
    cases.append((blank, blank.key, 0x0, 64, 0, 0))
    cases.append((blank, blank.key, 0x40, 62, 0, LOCAL_WRITE))
    # 2 MB pages, one crossing a 2 MB boundary
    cases.append((large, large.key, large.base_va + 0x100, 4096, large.pd, LOCAL_WRITE))
    cases.append((large, large.key, 0x40200000 - 1000, 3000, large.pd, REMOTE_READ))
    cases.append((large, large.key, 0x40400000 - 4000, 4096, large.pd, REMOTE_READ))
    cases.append((large, large.key, large.base_va + 0x100, 64, large.pd, REMOTE_WRITE))

    crossings = 0
    for index, (region, key, va, length, pd, need) in enumerate(cases):
        port = "sch" if index % 2 == 0 else "rsp"
        got = await lookup(env, port, key, va, length, pd, need, remote=int(port == "rsp"))
        if region.key != key:
            expected = (KEY_ERR_KEY_BYTE, 0, 0, 0, 0)
        else:
            expected = region.expect(key, va, length, pd, need)
        assert got == expected, f"lookup {index} key {key:#x} va {va:#x} len {length}: {got} != {expected}"
        crossings += expected[0] == KEY_OK and expected[4] != 0

    # Hit latency: edges from the request handshake to the answer seen
    va = small.base_va + 0x80
    await env.handshake("sch_mtt", {"key": small.key, "va": va, "len": 64, "pd": small.pd, "need": 0,
                                    "remote": 0})
    edges = 0
    while not sig(dut.sch_mtt_rsp_valid):
        await RisingEdge(dut.clk)
        edges += 1
    dut.sch_mtt_rsp_ready.value = 1
    await RisingEdge(dut.clk)
    dut.sch_mtt_rsp_ready.value = 0
    dut._log.info("lookup hit latency: answer valid %d cycles after the request handshake", edges - 1)
    assert edges - 1 <= 5

    # Both ports at once, in order per port
    async def stream(port, count):
        for n in range(count):
            va = small.base_va + rng.randrange(0, small.length - 4096)
            length = rng.randint(1, 4096)
            got = await lookup(env, port, small.key, va, length, small.pd, 0)
            assert got == small.expect(small.key, va, length, small.pd, 0), f"{port} stream lookup {n}"

    both = [cocotb.start_soon(stream(port, 40)) for port in ("sch", "rsp")]
    for task in both:
        await task

    # Deregistration: a wrong key byte is refused, the right one invalidates in cache and host memory
    assert await invalidate(env, small.key ^ 0x80, small.pd) == 0
    assert await invalidate(env, small.key, small.pd) == 1
    entry = env.mem.read(KEY_BASE + small.index * 64, 64)
    assert entry[3] & 3 == STATE_INVALID, "host key entry not invalidated"
    assert entry[6] == (small.generation + 1) % 256, "generation not advanced in host memory"
    small.state = STATE_INVALID
    for port in ("sch", "rsp"):
        got = await lookup(env, port, small.key, small.base_va + 0x80, 64, small.pd, 0)
        assert got[0] == KEY_ERR_STATE, f"lookup after deregistration answered {got}"

    # Re-registration at the same index with a new page table: the stale lines never hit
    small.state = STATE_VALID
    small.frames = [rng.randrange(1, 1 << 30) << 12 for _ in small.frames]
    env.mem.write(small.pt_addr, b"".join(frame.to_bytes(8, "little") for frame in small.frames))
    small.write_entry(env, generation=entry[6])
    for offset in (0x80, 5 * PAGE + 0x10, 9 * PAGE):
        va = small.base_va + offset
        got = await lookup(env, "sch", small.key, va, 256, small.pd, 0)
        assert got == small.expect(small.key, va, 256, small.pd, 0), "lookup after re-registration"

    # Invalidating a key whose fill is still in flight: the fill is poisoned
    fresh = Region(env, 900, 0x5F, 0x33, LOCAL_WRITE, 0, 0x2000000, 4 * PAGE)
    task = cocotb.start_soon(lookup(env, "rsp", fresh.key, fresh.base_va + 0x40, 64, fresh.pd, 0))
    await env.idle(3)
    ok = await invalidate(env, fresh.key, fresh.pd)
    got = await task
    assert ok == 1
    assert got[0] == KEY_ERR_STATE, f"lookup racing the invalidation answered {got}"
    got = await lookup(env, "sch", fresh.key, fresh.base_va + 0x40, 64, fresh.pd, 0)
    assert got[0] == KEY_ERR_STATE

    assert crossings >= 4
    dut._log.info("%d lookups checked, %d with two segments, %d cycles", len(cases) + 80 + 6, crossings,
                  env.cycle)


@cocotb.test()
async def test_key_churn(dut):
    """More regions than key cache slots on both ports, bases near 4 GB lines, then deregistrations."""
    env = Env(dut, seed=61, latency=(20, 60))
    dut.key_base.value = KEY_BASE
    await env.start()
    env.watchdog(80000)
    rng = env.rng
    regions = []
    for n in range(44):
        if n % 2:
            base_va = ((rng.randrange(1, 1 << 15)) << 32) - rng.randrange(1, 4) * PAGE + rng.randrange(0, PAGE)
        else:
            base_va = rng.randrange(1 << 20, 1 << 46)
        regions.append(Region(env, 200 + n, rng.randrange(256), rng.randrange(1, 1 << 16),
                              LOCAL_WRITE | REMOTE_READ, 0, base_va, 8 * PAGE - rng.randrange(0, PAGE)))

    def pick():
        region = rng.choice(regions)
        length = rng.randint(1, 4096)
        choice = rng.random()
        if choice < 0.1:
            va = region.base_va - rng.randint(1, 2 * PAGE)
        elif choice < 0.2:
            va = region.base_va + region.length - rng.randint(0, length)
        else:
            va = region.base_va + rng.randrange(0, region.length - length + 1)
        return region, va, length

    async def churn(port, count):
        for n in range(count):
            region, va, length = pick()
            need = rng.choice((0, REMOTE_READ, LOCAL_WRITE))
            got = await lookup(env, port, region.key, va, length, region.pd, need)
            expected = region.expect(region.key, va, length, region.pd, need)
            assert got == expected, f"{port} churn lookup {n} key {region.key:#x} va {va:#x}: {got} != {expected}"

    tasks = [cocotb.start_soon(churn(port, 90)) for port in ("sch", "rsp")]
    for task in tasks:
        await task

    for region in rng.sample(regions, 4):
        assert await invalidate(env, region.key, region.pd) == 1
        region.state = STATE_INVALID

    tasks = [cocotb.start_soon(churn(port, 40)) for port in ("sch", "rsp")]
    for task in tasks:
        await task
    dut._log.info("key churn over %d regions took %d cycles", len(regions), env.cycle)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset during reads and writes: ports are quiet in reset, and work in the first cycle after it."""
    env = Env(dut, seed=41)
    await env.start()
    region = (0x10000, 0x30000)
    env.mem.write(region[0], env.rng.randbytes(region[1] - region[0]))
    sb = ReadScoreboard(env)
    builder = Builder(env, sb)
    env.watchdog(30000, lambda: f"pending {list(sb.pending)} tickets {sorted(builder.tickets)} "
                 f"free {sorted(builder.to_free)} stream {len(builder.stream)} inflight {builder.inflight} "
                 f"landed {sig(dut.landed):#x} bursts {len(env.mem.bursts)}")
    tasks = [cocotb.start_soon(direct_reader(env, sb, "ctx", 30, region)),
             cocotb.start_soon(payload_reader(env, builder, 30, region))]
    await env.idle(400)
    for task in tasks:
        task.cancel()
    sb.stop()
    builder.stop()
    for name in ("ctx_rd_valid", "pay_valid", "txb_rd_valid", "free_valid"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
        for name in ("ctx_rd_ready", "sch_rd_ready", "rsp_rd_ready", "dbc_rd_ready", "pay_ready",
                     "ctx_wr_ready", "rsp_wr_ready", "cqe_wr_ready", "dbc_wr_ready", "ctx_wb_ready",
                     "m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "m_axi_rready", "m_axi_bready",
                     "rsp_valid", "beat_valid", "txb_rd_ready", "free_ready", "sch_mtt_ready", "rsp_mtt_ready",
                     "sch_mtt_rsp_valid", "rsp_mtt_rsp_valid", "inv_ready", "inv_rsp_valid"):
            assert sig(getattr(dut, name)) == 0, f"{name} high in reset"
    assert sig(dut.landed) == 0
    sb = ReadScoreboard(env)
    builder = Builder(env, sb)

    # A request presented from the first cycle after reset
    dut.rst_n.value = 1
    cookie = 77
    sb.expect(CLIENT_CTX, cookie, region[0] + 0x100, 200, 0)
    await env.handshake("ctx_rd", {"addr": region[0] + 0x100, "len": 200, "cookie": cookie, "land_odd": 0})
    await payload_reader(env, builder, 5, region)
    while sb.pending or builder.busy():
        await RisingEdge(dut.clk)
    # A discard goes on freeing one slot per cycle after its handshake
    await env.idle(LANDING_SLOTS // 4)
    assert sig(dut.u_dma.u_land.slot_free_q) == LANDING_SLOTS


def test_dma():
    # CPS_XLATE_ENTRIES picks another translation cache size (64 to 2048)
    entries = int(os.environ.get("CPS_XLATE_ENTRIES", "512"))
    run(toplevel="tb_dma", sources=source_files(), test_module="test_dma",
        test_dir=Path(__file__).resolve().parent, parameters={"XLATE_ENTRIES": entries},
        build_name=f"dma_x{entries}")
