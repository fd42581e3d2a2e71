"""Unit tests of the translation unit against its reference, with a host memory and DMA model."""

import os
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "common"))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from runner import RTL, read_filelist, run  # noqa: E402
from mtt_ref import (KEY_ERR_BOUNDS, KEY_ERR_RIGHTS, KEY_ERR_STATE, KEY_OK, LINE, LOCAL_WRITE, REMOTE_ATOMIC, REMOTE_READ,  # noqa: E402
                     REMOTE_WRITE, STATE_FREE, STATE_INVALID, STATE_VALID, KeyEntry, Memory, Reference)

import random  # noqa: E402

KEY_BASE = 0xC00000
PT_BASE = 0x4000000
PAGE = 4096
PKT_LEN_W = 13
KEY_ERR_HOST = 7
KEY_SLOTS = 32
RSP_HELD_MAX = 6
SEED_OFFSET = int(os.environ.get("CPS_SEED", "0"))
XLATE_ENTRIES = int(os.environ.get("CPS_XLATE_ENTRIES", "512"))


def sig(handle):
    return int(handle.value)


def countable(answer):
    return answer[0] == KEY_OK and answer[2] != 0


class Env:
    def __init__(self, dut, seed, rd_latency=(8, 60), access_latency=(10, 150), busy=0.2):
        self.dut = dut
        self.rng = random.Random(seed + SEED_OFFSET)
        self.cycle = 0
        self.mem = Memory()
        self.ref = Reference(self.mem, KEY_BASE)
        self.rd_latency = rd_latency
        self.access_latency = access_latency
        self.busy = busy
        self.reads = []
        self.read_log = []
        self.hold_read = None
        self.fail_lines = set()
        self.writes = []
        self.fail_writes = 0
        self.accesses = []
        self.held = []
        self.use_share = 0.1
        self.drop_share = 0.02
        self.inv_busy = set()
        self.reported = {}
        self.port_lock = {"sch": False, "rsp": False}
        for name in ("key_base", "sch_req_valid", "rsp_req_valid", "sch_rsp_ready", "rsp_rsp_ready", "sch_cancel",
                     "rsp_used", "rsp_drop", "rsp_req_check", "rsp_req_len_high", "dbc_inv_valid", "rsp_inv_valid",
                     "rd_ready", "fill_valid", "fill_cookie", "fill_data", "fill_error", "wr_ready", "wb_ready", "wr_done", "wr_error", "fence_ready",
                     "fence_done"):
            getattr(dut, name).value = 0
        dut.key_base.value = KEY_BASE

    async def start(self):
        Clock(self.dut.clk, 3, unit="ns").start()
        self.dut.rst_n.value = 0
        for _ in range(5):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        for task in (self._count, self._reads, self._fills, self._writes, self._fence, self._holder):
            cocotb.start_soon(task())
        await RisingEdge(self.dut.clk)

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    def watchdog(self, cycles):
        async def run():
            for _ in range(cycles):
                await RisingEdge(self.dut.clk)
            assert False, f"watchdog: test still running after {cycles} cycles"
        cocotb.start_soon(run())

    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    # Host memory and DMA model ---------------------------------------------------------------

    async def _reads(self):
        dut = self.dut
        while True:
            dut.rd_ready.value = int(self.rng.random() >= self.busy)
            await RisingEdge(dut.clk)
            if sig(dut.rd_valid) and sig(dut.rd_ready):
                addr, cookie = sig(dut.rd_addr), sig(dut.rd_cookie)
                assert sig(dut.rd_len) == LINE and addr % LINE == 0, "fills are whole aligned lines"
                self.read_log.append((self.cycle, addr))
                self.reads.append({"addr": addr, "cookie": cookie, "due": self.cycle + self.rng.randint(*self.rd_latency)})

    async def _fills(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            dut.fill_valid.value = 0
            ready = [r for r in self.reads if r["due"] <= self.cycle
                     and not (self.hold_read and self.hold_read(r["addr"]))]
            if not ready:
                continue
            read = self.rng.choice(ready)
            self.reads.remove(read)
            # Data is taken when the read is served, as a host memory does
            failed = read["addr"] in self.fail_lines
            dut.fill_valid.value = 1
            dut.fill_cookie.value = read["cookie"]
            dut.fill_error.value = int(failed)
            dut.fill_data.value = 0 if failed else int.from_bytes(self.mem.read(read["addr"], LINE), "little")

    async def _writes(self):
        dut = self.dut
        req = None
        while True:
            dut.wr_ready.value = int(self.rng.random() >= self.busy)
            dut.wb_ready.value = int(self.rng.random() >= self.busy)
            await RisingEdge(dut.clk)
            dut.wr_done.value = 0
            dut.wr_error.value = 0
            if sig(dut.wr_valid) and sig(dut.wr_ready):
                assert req is None, "one key-table write at a time"
                assert sig(dut.wr_cookie) == 0, "a key-table write carries cookie 0"
                req = (sig(dut.wr_addr), sig(dut.wr_len), sig(dut.wr_src_off))
            if sig(dut.wb_valid) and sig(dut.wb_ready):
                assert req is not None and sig(dut.wb_last), "beat without its request"
                addr, length, src_off = req
                data = sig(dut.wb_data).to_bytes(LINE, "little")[src_off:src_off + length]
                self.writes.append({"addr": addr, "data": data, "due": self.cycle + self.rng.randint(20, 80)})
                req = None
            due = [w for w in self.writes if w["due"] <= self.cycle]
            if due:
                write = due[0]
                self.writes.remove(write)
                # A failed write stores nothing, as the host's slave error does
                if self.fail_writes:
                    self.fail_writes -= 1
                    dut.wr_error.value = 1
                else:
                    self.mem.write(write["addr"], write["data"])
                self.accesses.append({"start": self.cycle, "done": self.cycle, "idx": None})
                dut.wr_done.value = 1

    async def _fence(self):
        """A fence completes once every access accepted before it has completed."""
        dut = self.dut
        while True:
            dut.fence_ready.value = int(self.rng.random() >= self.busy)
            await RisingEdge(dut.clk)
            dut.fence_done.value = 0
            if not (sig(dut.fence_valid) and sig(dut.fence_ready)):
                continue
            accepted = self.cycle
            done = max([a["done"] for a in self.accesses if a["start"] <= accepted] + [accepted + 2])
            while self.cycle < done:
                await RisingEdge(dut.clk)
            dut.fence_done.value = 1
            await RisingEdge(dut.clk)
            dut.fence_done.value = 0

    def access(self, key):
        start = self.cycle
        self.accesses.append({"start": start, "done": start + self.rng.randint(*self.access_latency),
                              "idx": key >> 8})

    async def _holder(self):
        """The responder's use of its translations: the oldest goes to the DMA, the newest may be dropped."""
        dut = self.dut
        while True:
            used, drop = 0, 0
            if self.held and self.rng.random() < self.use_share:
                self.access(self.held.pop(0))
                used = 1
            while self.held and drop < 2 and self.rng.random() < self.drop_share:
                self.held.pop()
                drop += 1
            dut.rsp_used.value = used
            dut.rsp_drop.value = drop
            await RisingEdge(dut.clk)

    # Lookups ---------------------------------------------------------------------------------

    async def lookup(self, port, key, va, length, pd, need, take_delay=(0, 3), host_error=False, check=False):
        dut = self.dut
        while self.port_lock[port]:
            await RisingEdge(dut.clk)
        self.port_lock[port] = True
        fields = {"key": key, "va": va, "len": length % (1 << PKT_LEN_W), "pd": pd, "need": need,
                  "remote": int(port == "rsp")}
        if port == "rsp":
            fields.update(check=int(check), len_high=length >> PKT_LEN_W)
        for name, value in fields.items():
            getattr(dut, f"{port}_req_{name}").value = value
        getattr(dut, f"{port}_req_valid").value = 1
        while True:
            await RisingEdge(dut.clk)
            if sig(getattr(dut, f"{port}_req_ready")):
                break
        getattr(dut, f"{port}_req_valid").value = 0
        racing = (key >> 8) in self.inv_busy
        expected = self.ref.lookup(key, va, length, pd, need, check)
        # The entry may be registered again while the lookup runs, so any state it had counts
        allowed = {expected}
        while not sig(getattr(dut, f"{port}_rsp_valid")):
            await RisingEdge(dut.clk)
            racing = racing or (key >> 8) in self.inv_busy
            allowed.add(self.ref.lookup(key, va, length, pd, need, check))
        answered = self.cycle
        await self.idle(self.rng.randint(*take_delay))
        # The responder holds at most six translations
        while port == "rsp" and len(self.held) >= RSP_HELD_MAX:
            await RisingEdge(dut.clk)
        getattr(dut, f"{port}_rsp_ready").value = 1
        await RisingEdge(dut.clk)
        getattr(dut, f"{port}_rsp_ready").value = 0
        got = tuple(sig(getattr(dut, f"{port}_rsp_{f}"))
                    for f in ("status", "seg0_addr", "seg0_len", "seg1_addr", "seg1_len"))
        if countable(got):
            reported = self.reported.get(key >> 8, -1)
            assert not answered < reported, \
                f"{port} took a translation of {key:#x} made before its invalidation was reported, after it"
            if port == "sch":
                self.access(key)
            else:
                self.held.append(key)
        self.port_lock[port] = False
        if host_error:
            assert got == (KEY_ERR_HOST, 0, 0, 0, 0), f"{port} lookup key {key:#x} va {va:#x}: {got}"
            return got
        if racing and got[0] == KEY_ERR_STATE:
            return got
        if got in allowed:
            return got
        assert got == expected, f"{port} lookup key {key:#x} va {va:#x} len {length} pd {pd} need {need}: " \
                                f"{got} != {expected}"
        return got

    # Invalidation ----------------------------------------------------------------------------

    async def invalidate(self, port, key, pd=0, check_pd=0, write_fails=False):
        dut = self.dut
        expect_ok = self.ref.may_invalidate(key, pd, check_pd, remote=port == "rsp") and not write_fails
        before = self.ref.entry(key).encode()
        self.fail_writes = int(write_fails)
        after = self.ref.invalidated(key)
        self.inv_busy.add(key >> 8)
        for name, value in {"key": key, "pd": pd, "check_pd": check_pd}.items():
            getattr(dut, f"{port}_inv_{name}").value = value
        getattr(dut, f"{port}_inv_valid").value = 1
        while True:
            await RisingEdge(dut.clk)
            if sig(getattr(dut, f"{port}_inv_ready")):
                break
        getattr(dut, f"{port}_inv_valid").value = 0
        while True:
            await RisingEdge(dut.clk)
            if sig(getattr(dut, f"{port}_inv_rsp_valid")):
                break
        ok = sig(getattr(dut, f"{port}_inv_rsp_ok"))
        assert ok == int(expect_ok), f"invalidation of {key:#x} by {port} answered {ok}"
        assert self.fail_writes == 0, f"the invalidation of {key:#x} wrote no key entry"
        if not ok:
            assert self.ref.entry(key).encode() == before, f"a failed invalidation changed the entry of {key:#x}"
        if ok:
            entry = self.ref.entry(key)
            assert entry.state == STATE_INVALID and entry.generation == after.generation, \
                f"host entry of {key:#x} not invalidated: state {entry.state} generation {entry.generation}"
            # Nothing translated through the key may still be on its way to memory
            index = key >> 8
            late = [a for a in self.accesses if a["idx"] == index and a["done"] > self.cycle]
            assert not late, f"{len(late)} accesses through {key:#x} unfinished when its invalidation was reported"
            assert all(k >> 8 != index for k in self.held), \
                f"a translation of {key:#x} is still held when its invalidation was reported"
        self.inv_busy.discard(key >> 8)
        if ok:
            self.reported[key >> 8] = self.cycle
        return ok


class Region:
    def __init__(self, env, index, key_byte, pd, rights, page_2m, base_va, length, state=STATE_VALID,
                 generation=None, pt_offset=0):
        self.env = env
        self.index = index
        self.key = index << 8 | key_byte
        self.pd = pd
        self.shift = 21 if page_2m else 12
        self.base_va = base_va
        self.length = length
        self.pt_addr = PT_BASE + index * 0x1000 + pt_offset
        pages = ((base_va % (1 << self.shift)) + length + (1 << self.shift) - 1) >> self.shift
        frames = [env.rng.randrange(1, 1 << 30) << self.shift for _ in range(pages)]
        env.mem.write(self.pt_addr, b"".join(f.to_bytes(8, "little") for f in frames))
        self.entry = KeyEntry(key_byte=key_byte, pd=pd, state=state, rights=rights, page_2m=page_2m,
                              generation=env.rng.randrange(256) if generation is None else generation,
                              base_va=base_va, length=length, pt_addr=self.pt_addr)
        self.write()

    def write(self):
        self.env.mem.write(KEY_BASE + self.index * 64, self.entry.encode())

    def reregister(self):
        """Software registers the region again, keeping the generation the engine left."""
        self.entry = self.env.ref.entry(self.key)
        self.entry.state = STATE_VALID
        self.write()

    def va(self, offset=None, length=64):
        if offset is None:
            offset = self.env.rng.randrange(0, max(1, self.length - length + 1))
        return self.base_va + offset


def random_region(env, index, rights=LOCAL_WRITE | REMOTE_WRITE | REMOTE_READ, page_2m=0, pages=16):
    rng = env.rng
    size = 1 << (21 if page_2m else 12)
    base_va = rng.randrange(1 << 20, 1 << 44) // 8 * 8 + rng.randrange(0, size) // 8 * 8
    return Region(env, index, rng.randrange(256), rng.randrange(1, 1 << 16), rights, page_2m, base_va,
                  pages * size - rng.randrange(0, size))


# -------------------------------------------------------------------------------------------
# Lookups: keys, rights, bounds, PD, page sizes and the key cache
# -------------------------------------------------------------------------------------------

@cocotb.test()
async def test_lookups(dut):
    """Every check and both page sizes on both ports, over more keys than the key cache holds."""
    env = Env(dut, seed=11)
    await env.start()
    env.watchdog(200000)
    rng = env.rng
    regions = [random_region(env, 10 + n, rights=rng.randrange(16), page_2m=int(n % 5 == 0),
                             pages=rng.randint(2, 12)) for n in range(48)]
    Region(env, 300, 0x21, 5, LOCAL_WRITE, 0, 0x100000, 8 * PAGE, state=STATE_FREE)
    Region(env, 301, 0x22, 5, LOCAL_WRITE, 0, 0x200000, 8 * PAGE, state=STATE_INVALID)
    blank = [300 << 8 | 0x21, 301 << 8 | 0x22, 0]

    def pick():
        region = rng.choice(regions)
        length = rng.choice([0, 1, 64, rng.randint(1, 4096), 4096])
        choice = rng.random()
        key, pd, need = region.key, region.pd, rng.choice([0, LOCAL_WRITE, REMOTE_WRITE, REMOTE_READ, REMOTE_ATOMIC])
        if choice < 0.05:
            key ^= rng.randrange(1, 256)
        elif choice < 0.1:
            pd ^= rng.randrange(1, 1 << 16)
        elif choice < 0.15:
            return rng.choice(blank), 0x100000, length, 5, 0
        if rng.random() < 0.08:
            va = region.base_va - rng.randint(1, 3 * PAGE)
        elif rng.random() < 0.08:
            va = region.base_va + region.length - rng.randint(0, length)
        else:
            va = region.va(length=length)
        return key, va, length, pd, need

    statuses = {}

    async def stream(port, count):
        for _ in range(count):
            key, va, length, pd, need = pick()
            got = await env.lookup(port, key, va, length, pd, need)
            statuses[got[0]] = statuses.get(got[0], 0) + 1
            if got[0] == KEY_OK and got[4]:
                statuses["two segments"] = statuses.get("two segments", 0) + 1

    tasks = [cocotb.start_soon(stream(port, 400)) for port in ("sch", "rsp")]
    for task in tasks:
        await task
    dut._log.info("outcomes %s in %d cycles", statuses, env.cycle)
    for status in range(7):
        if status != 1:
            assert statuses.get(status, 0) > 0, f"no lookup ended with status {status}"
    assert statuses.get("two segments", 0) > 20


@cocotb.test()
async def test_page_table_failures(dut):
    """A page-table line whose read fails ends every lookup that waited for it with a host error,
    on both ports, and holds no lookup. Lookups of other lines go on meanwhile, and the line is
    read anew by the next lookup once the host answers again."""
    env = Env(dut, seed=17)
    await env.start()
    env.watchdog(60000)
    bad = random_region(env, 40, pages=16)
    good = random_region(env, 41, pages=16)
    env.fail_lines = {bad.pt_addr}
    first_pages = min(8, bad.length // PAGE)

    async def bad_lookups(port, count):
        for _ in range(count):
            offset = env.rng.randrange(0, first_pages * PAGE - 64 - bad.base_va % PAGE)
            await env.lookup(port, bad.key, bad.va(offset=offset), 64, bad.pd, 0, host_error=True)

    async def good_lookups(port, count):
        for _ in range(count):
            got = await env.lookup(port, good.key, good.va(), env.rng.choice([64, 1000]), good.pd, 0)
            assert got[0] == KEY_OK

    tasks = [cocotb.start_soon(bad_lookups("sch", 6)), cocotb.start_soon(bad_lookups("rsp", 6)),
             cocotb.start_soon(good_lookups("sch", 10))]
    for task in tasks:
        await task
    reads = sum(addr == bad.pt_addr for _, addr in env.read_log)
    assert reads >= 2, "a failed line was never read again"

    # The host answers again: the same line translates
    env.fail_lines.clear()
    before = len(env.read_log)
    got = await env.lookup("sch", bad.key, bad.va(offset=0), 64, bad.pd, 0)
    assert got[0] == KEY_OK
    assert any(addr == bad.pt_addr for _, addr in env.read_log[before:])


@cocotb.test()
async def test_cache_and_prefetch(dut):
    """A message streamed through a region finds each page-table line read before it is needed."""
    env = Env(dut, seed=12, rd_latency=(20, 30), busy=0.0)
    await env.start()
    env.watchdog(100000)
    lines_small = 12
    small = Region(env, 40, 0x5A, 7, LOCAL_WRITE | REMOTE_WRITE, 0, 0x7F0000000000, lines_small * 8 * PAGE)
    large = Region(env, 41, 0xA5, 7, LOCAL_WRITE | REMOTE_WRITE, 1, 0x40000000, 20 << 21)

    capacity_lines = XLATE_ENTRIES // 8
    for region, shift in ((small, 12), (large, 21)):
        first_use = {}
        length = 4096
        for offset in range(0, region.length - length + 1, 1 << shift):
            va = region.base_va + offset
            line = ((va >> shift) - (region.base_va >> shift)) // 8
            first_use.setdefault(line, env.cycle)
            await env.lookup("rsp", region.key, va, length, region.pd, REMOTE_WRITE, take_delay=(0, 0))
            await env.idle(30)
        reads = {}
        for cycle, addr in env.read_log:
            if region.pt_addr <= addr < region.pt_addr + 0x1000:
                reads.setdefault((addr - region.pt_addr) // LINE, []).append(cycle)
        late = [line for line in first_use if line > 0 and reads[line][0] > first_use[line]]
        assert not late, f"page-table lines {late} were read only when first used, not prefetched"
        assert all(len(cycles) == 1 for cycles in reads.values()), f"a line was read twice: {reads}"

        # The most recent lines stay cached: a second pass over them reads no page table
        if region is small:
            # Hit latency: edges from the request handshake to the answer seen
            dut.sch_req_key.value = small.key
            dut.sch_req_va.value = small.base_va + (lines_small * 8 - 1) * PAGE + 0x40
            dut.sch_req_len.value, dut.sch_req_pd.value, dut.sch_req_need.value = 64, small.pd, 0
            dut.sch_req_valid.value = 1
            await RisingEdge(dut.clk)
            assert sig(dut.sch_req_ready)
            dut.sch_req_valid.value = 0
            edges = 0
            while not sig(dut.sch_rsp_valid):
                await RisingEdge(dut.clk)
                edges += 1
            dut.sch_rsp_ready.value = 1
            await RisingEdge(dut.clk)
            dut.sch_rsp_ready.value = 0
            # The answer is seen on the edge after it turns valid
            dut._log.info("lookup hit latency: answer valid %d cycles after the request handshake", edges - 1)
            assert edges - 1 <= 5
            count = len(env.read_log)
            span = min(lines_small, capacity_lines // 2)
            for page in range((lines_small - span) * 8, lines_small * 8):
                await env.lookup("sch", small.key, small.base_va + page * PAGE + 8, 64, small.pd, 0)
            assert len(env.read_log) == count, "lines that should have stayed cached were read again"


async def offer(env, region, offset, length=64):
    """Puts one lookup into the scheduler's port without waiting for its answer."""
    dut = env.dut
    fields = {"key": region.key, "va": region.base_va + offset, "len": length, "pd": region.pd, "need": 0,
              "remote": 0}
    for name, value in fields.items():
        getattr(dut, f"sch_req_{name}").value = value
    dut.sch_req_valid.value = 1
    while True:
        await RisingEdge(dut.clk)
        if sig(dut.sch_req_ready):
            break
    dut.sch_req_valid.value = 0
    return env.ref.lookup(region.key, region.base_va + offset, length, region.pd, 0)


async def take_answers(env, count):
    """Takes answers as soon as they are offered, with the cycle each was taken."""
    dut = env.dut
    answers = []
    dut.sch_rsp_ready.value = 1
    while len(answers) < count:
        await RisingEdge(dut.clk)
        if sig(dut.sch_rsp_valid):
            answers.append((env.cycle, tuple(sig(getattr(dut, f"sch_rsp_{f}"))
                                             for f in ("status", "seg0_addr", "seg0_len", "seg1_addr", "seg1_len"))))
    dut.sch_rsp_ready.value = 0
    return answers


@cocotb.test()
async def test_lookups_in_flight(dut):
    """The scheduler's port holds several lookups. Hits behind a miss run while it waits and
    are answered in request order right behind it, and a cancelled miss holds nothing up."""
    env = Env(dut, seed=17, rd_latency=(150, 150), busy=0.0)
    await env.start()
    env.watchdog(50000)
    warm = Region(env, 50, 0x11, 3, LOCAL_WRITE, 0, 0x10000000, 8 * PAGE)
    cold = Region(env, 51, 0x12, 3, LOCAL_WRITE, 0, 0x20000000, 8 * PAGE)
    late = Region(env, 52, 0x13, 3, LOCAL_WRITE, 0, 0x30000000, 8 * PAGE)
    await env.lookup("sch", warm.key, warm.base_va, 64, warm.pd, 0)

    # A miss on a key and its page table, then three hits
    start = env.cycle
    expected = [await offer(env, cold, 0x100)]
    for offset in (0x200, 0x300, PAGE + 0x40):
        expected.append(await offer(env, warm, offset))
    answers = await take_answers(env, 4)
    assert [a for _, a in answers] == expected, f"answers {answers}, expected {expected}"
    cycles = [c for c, _ in answers]
    assert cycles[0] - start >= 300, f"the cold lookup took {cycles[0] - start} cycles, so it did not miss"
    assert cycles[3] - cycles[0] == 3, f"the hits were taken at {cycles}, not one a cycle behind the miss"

    # A miss whose key read stays in host memory is cancelled, and the hit behind it goes at once
    key_line = KEY_BASE + late.index * 64
    env.hold_read = lambda addr: addr == key_line
    await offer(env, late, 0x80)
    hit = await offer(env, warm, 0x400)
    await env.idle(40)
    assert not sig(dut.sch_rsp_valid), "an answer left ahead of the older lookup"
    dut.sch_cancel.value = 1
    await RisingEdge(dut.clk)
    dut.sch_cancel.value = 0
    cancelled = env.cycle
    answers = await take_answers(env, 1)
    assert answers[0][1] == hit, f"answer {answers[0][1]}, expected {hit}"
    assert answers[0][0] - cancelled <= 2, f"the hit was answered {answers[0][0] - cancelled} cycles after the cancel"
    env.hold_read = None
    got = await env.lookup("sch", late.key, late.base_va + 0x80, 64, late.pd, 0)
    assert got[0] == KEY_OK


@cocotb.test()
async def test_key_checks(dut):
    """A key check of the responder's port gives the status over its whole range from the key
    entry alone, with no page-table read, also past one packet's length and when the low length
    bits are zero. Four checks of cold keys in a row overlap their key reads."""
    env = Env(dut, seed=19, rd_latency=(150, 150), busy=0.0)
    await env.start()
    env.watchdog(50000)
    read = Region(env, 60, 0x31, 4, REMOTE_READ, 0, 0x40000000, 8 * PAGE)
    pt_lines = range(PT_BASE, PT_BASE + 0x100000)
    cases = [(read.base_va + 0x10, 20000, REMOTE_READ, KEY_OK),
             (read.base_va + 8 * PAGE - 8192, 8192, REMOTE_READ, KEY_OK),
             (read.base_va + 8 * PAGE - 8191, 8192, REMOTE_READ, KEY_ERR_BOUNDS),
             (read.base_va + 0x10, 8, REMOTE_ATOMIC, KEY_ERR_RIGHTS)]
    for va, length, need, status in cases:
        got = await env.lookup("rsp", read.key, va, length, read.pd, need, check=True)
        assert got == (status, 0, 0, 0, 0), f"check va {va:#x} len {length} need {need}: {got}"
    assert not [a for _, a in env.read_log if a in pt_lines], f"page-table reads {env.read_log}"

    cold = [Region(env, 70 + n, 0x40 + n, 4, REMOTE_READ, 0, 0x50000000 + n * 0x100000, 4 * PAGE)
            for n in range(4)]
    start = env.cycle
    dut.rsp_req_check.value = 1
    dut.rsp_req_len_high.value = 0
    for region in cold:
        for name, value in (("key", region.key), ("va", region.base_va), ("len", 4096), ("pd", region.pd),
                            ("need", REMOTE_READ), ("remote", 1)):
            getattr(dut, f"rsp_req_{name}").value = value
        dut.rsp_req_valid.value = 1
        while True:
            await RisingEdge(dut.clk)
            if sig(dut.rsp_req_ready):
                break
    dut.rsp_req_valid.value = 0
    dut.rsp_rsp_ready.value = 1
    answers = []
    while len(answers) < 4:
        await RisingEdge(dut.clk)
        if sig(dut.rsp_rsp_valid):
            answers.append(sig(dut.rsp_rsp_status))
    dut.rsp_rsp_ready.value = 0
    dut.rsp_req_check.value = 0
    assert answers == [KEY_OK] * 4, f"statuses {answers}"
    assert env.cycle - start < 2 * 150, f"four cold checks took {env.cycle - start} cycles, so their key reads " \
                                        "did not overlap"


# -------------------------------------------------------------------------------------------
# Invalidation
# -------------------------------------------------------------------------------------------

@cocotb.test()
async def test_invalidation_rules(dut):
    """The checks of each source, the host entry write, the generation and re-registration."""
    env = Env(dut, seed=13)
    await env.start()
    env.watchdog(100000)
    remote = Region(env, 50, 0x11, 9, LOCAL_WRITE | REMOTE_WRITE, 0, 0x1000000, 8 * PAGE)
    local = Region(env, 51, 0x12, 9, LOCAL_WRITE, 0, 0x2000000, 8 * PAGE)
    wraps = Region(env, 52, 0x13, 9, LOCAL_WRITE | REMOTE_READ, 0, 0x3000000, 8 * PAGE, generation=0xFF)
    free = Region(env, 53, 0x14, 9, REMOTE_WRITE, 0, 0x4000000, 8 * PAGE, state=STATE_FREE)

    for region in (remote, local, wraps):
        for offset in range(0, region.length, PAGE):
            await env.lookup("rsp", region.key, region.base_va + offset, 128, region.pd, 0)

    # Refused: wrong key byte, wrong PD, a free entry, and a remote invalidation without remote rights
    assert await env.invalidate("dbc", remote.key ^ 0x40) == 0
    assert await env.invalidate("rsp", remote.key, pd=remote.pd + 1, check_pd=1) == 0
    assert await env.invalidate("dbc", free.key) == 0
    assert await env.invalidate("rsp", local.key, pd=local.pd, check_pd=1) == 0
    for region in (remote, local):
        await env.lookup("sch", region.key, region.base_va, 64, region.pd, 0)

    # Accepted: deregistration without a PD, SEND with Invalidate with one, and the generation wrap
    assert await env.invalidate("dbc", local.key) == 1
    assert await env.invalidate("rsp", remote.key, pd=remote.pd, check_pd=1) == 1
    assert await env.invalidate("dbc", wraps.key) == 1
    assert env.ref.entry(wraps.key).generation == 0
    for region in (remote, local, wraps):
        for port in ("sch", "rsp"):
            got = await env.lookup(port, region.key, region.base_va + 64, 64, region.pd, 0)
            assert got[0] == KEY_ERR_STATE
    assert await env.invalidate("dbc", local.key) == 0, "a second invalidation must fail"

    # Registered again at the same index with a new page table: nothing stale is used
    for region in (remote, local, wraps):
        frames = [env.rng.randrange(1, 1 << 30) << 12 for _ in range(9)]
        env.mem.write(region.pt_addr, b"".join(f.to_bytes(8, "little") for f in frames))
        region.reregister()
        for offset in range(0, region.length, PAGE):
            await env.lookup("rsp", region.key, region.base_va + offset, 300, region.pd, 0)


@cocotb.test()
async def test_poisoned_fills(dut):
    """Invalidations that meet a key read and a page-table read still in flight."""
    env = Env(dut, seed=14, rd_latency=(10, 20))
    await env.start()
    env.watchdog(100000)
    dut_xlate = dut.u_mtt.u_xlate

    # Key read in flight: the old valid entry comes back after the invalidation was accepted
    fresh = Region(env, 60, 0x61, 3, LOCAL_WRITE, 0, 0x5000000, 4 * PAGE)
    key_addr = KEY_BASE + fresh.index * 64
    env.hold_read = lambda addr: addr == key_addr
    task = cocotb.start_soon(env.lookup("rsp", fresh.key, fresh.base_va + 0x40, 64, fresh.pd, 0))
    await env.idle(6)
    inv = cocotb.start_soon(env.invalidate("dbc", fresh.key))
    await env.idle(40)
    env.hold_read = None
    assert await inv == 1
    got = await task
    assert got[0] == KEY_ERR_STATE, f"a lookup racing the invalidation of its key read answered {got}"

    # Page-table read in flight: its line is dropped, not installed
    region = Region(env, 61, 0x62, 3, LOCAL_WRITE, 0, 0x6000000, 16 * PAGE)
    await env.lookup("sch", region.key, region.base_va, 64, region.pd, 0)
    line_addr = region.pt_addr + LINE
    env.hold_read = lambda addr: addr == line_addr
    task = cocotb.start_soon(env.lookup("rsp", region.key, region.base_va + 8 * PAGE, 64, region.pd, 0))
    while not any(addr == line_addr for _, addr in env.read_log):
        await RisingEdge(dut.clk)
    inv = cocotb.start_soon(env.invalidate("dbc", region.key))
    await env.idle(60)
    valid_before = sig(dut_xlate.valid_q)
    env.hold_read = None
    assert await inv == 1
    got = await task
    assert got[0] == KEY_ERR_STATE
    await env.idle(10)
    installed = sig(dut_xlate.valid_q) & ~valid_before
    assert installed == 0, f"a poisoned page-table line was installed (valid bits {installed:#x})"


@cocotb.test()
async def test_victim_race(dut):
    """An invalidation locks the slot that a lookup miss takes as its victim in the same cycle."""
    env = Env(dut, seed=15, rd_latency=(6, 10), busy=0.0)
    await env.start()
    env.watchdog(400000)
    keys = dut.u_mtt.u_keys
    pipe = dut.u_mtt.u_pipe
    collisions = 0

    async def watch():
        nonlocal collisions
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            lookup_miss = sig(pipe.s1_op_q) == 1 and not sig(keys.lookup_match_o) and sig(pipe.s1_zero) == 0
            if sig(keys.inv_lock_i) and lookup_miss and sig(keys.victim_slot_q) == sig(keys.inv_match_slot_o):
                collisions += 1

    cocotb.start_soon(watch())
    index = 100
    known = {}
    # The invalidation port takes turns, so the offsets that can meet the race are tried twice more
    for offset in list(range(-3, 6)) + [0, 1, 0, 1]:
        # Fill every slot with a used key, so the victim is the next ready slot in turn
        regions = []
        for _ in range(KEY_SLOTS):
            regions.append(Region(env, index, env.rng.randrange(256), 4, LOCAL_WRITE, 0,
                                  0x10000000 + index * 0x100000, 4 * PAGE))
            known[index] = regions[-1]
            index += 1
        for region in regions:
            await env.lookup("sch", region.key, region.base_va, 64, region.pd, 0)
        await env.idle(4)
        victim = sig(keys.victim_slot_q)
        victim_idx = sig(keys.idx_q) >> (victim * 24) & 0xFFFFFF
        target = known[victim_idx]
        newcomer = Region(env, index, 0x77, 4, LOCAL_WRITE, 0, 0x10000000 + index * 0x100000, 4 * PAGE)
        known[index] = newcomer
        index += 1

        async def late_lookup(delay):
            await env.idle(delay)
            return await env.lookup("rsp", newcomer.key, newcomer.base_va + 8, 64, newcomer.pd, 0)

        async def late_invalidate(delay):
            await env.idle(delay)
            return await env.invalidate("dbc", target.key)

        lookup = cocotb.start_soon(late_lookup(max(0, -offset)))
        inv = cocotb.start_soon(late_invalidate(max(0, offset)))
        assert await inv == 1, f"offset {offset}: the invalidation failed"
        await lookup
        got = await env.lookup("sch", target.key, target.base_va, 64, target.pd, 0)
        assert got[0] == KEY_ERR_STATE
        await env.lookup("sch", newcomer.key, newcomer.base_va + 100, 64, newcomer.pd, 0)
    dut._log.info("%d cycles with the invalidation's lock and a lookup miss on the same victim", collisions)
    assert collisions >= 1, "no trial hit the cycle of the race"


@cocotb.test()
async def test_invalidation_drain(dut):
    """Invalidations under traffic: reported only once every access translated through the key is done."""
    env = Env(dut, seed=16, access_latency=(10, 60))
    await env.start()
    env.watchdog(400000)
    rng = env.rng
    # Translations are held longer than the key-table write takes, so the drain decides
    env.use_share = 0.01
    env.drop_share = 0.005
    regions = [random_region(env, 200 + n, page_2m=0, pages=8) for n in range(6)]

    # Directed: each port sits on a translation of the key while the key is invalidated
    for port, region in (("sch", regions[0]), ("rsp", regions[1])):
        await env.lookup(port, region.key, region.base_va, 64, region.pd, 0)
        task = cocotb.start_soon(env.lookup(port, region.key, region.base_va + 64, 64, region.pd, 0,
                                            take_delay=(600, 600)))
        while not sig(getattr(dut, f"{port}_rsp_valid")):
            await RisingEdge(dut.clk)
        assert await env.invalidate("dbc", region.key) == 1
        await task
        region.reregister()

    stop = False

    async def traffic(port):
        while not stop:
            region = rng.choice(regions)
            length = rng.randint(1, 4096)
            # The scheduler sometimes sits on its answer for longer than an invalidation takes
            slow = port == "sch" and rng.random() < 0.2
            await env.lookup(port, region.key, region.va(length=length), length, region.pd, 0,
                             take_delay=(1000, 3000) if slow else (0, 6))

    tasks = [cocotb.start_soon(traffic(port)) for port in ("sch", "rsp")]
    reported = 0
    for round_ in range(24):
        await env.idle(rng.randint(20, 200))
        region = rng.choice(regions)
        port = "rsp" if round_ % 2 else "dbc"
        ok = await env.invalidate(port, region.key, pd=region.pd, check_pd=int(port == "rsp"))
        reported += ok
        await env.idle(rng.randint(0, 100))
        region.reregister()
    stop = True
    for task in tasks:
        await task
    assert reported >= 20
    dut._log.info("%d invalidations under traffic, %d accesses, %d cycles", reported, len(env.accesses), env.cycle)


@cocotb.test()
async def test_page_table_offsets(dut):
    """Page tables that start inside a 64 B line: every page of both sizes, lookups that cross into
    the next line, and prefetched lines, on both ports."""
    env = Env(dut, seed=18)
    await env.start()
    env.watchdog(200000)
    rng = env.rng
    regions = []
    for n, offset in enumerate(range(8, LINE, 8)):
        for page_2m in (0, 1):
            index = 70 + 2 * n + page_2m
            # Other frames around the table, so that an entry read from the wrong place is seen
            line = PT_BASE + index * 0x1000
            env.mem.write(line, b"".join((rng.randrange(1, 1 << 30) << 21).to_bytes(8, "little")
                                         for _ in range(48)))
            size = 1 << (21 if page_2m else 12)
            regions.append(Region(env, index, 0x30 + index, 6, LOCAL_WRITE | REMOTE_WRITE, page_2m,
                                  0x10000000000 * (1 + index) + size // 2, 19 * size, pt_offset=offset))

    async def walk(port, region):
        size = 1 << region.shift
        for page in range(20):
            for offset, length in ((0x40, 64), (size - 0x40, 200)):
                va = region.base_va - size // 2 + page * size + offset
                if region.base_va <= va and va + length <= region.base_va + region.length:
                    got = await env.lookup(port, region.key, va, length, region.pd, 0)
                    assert got[0] == KEY_OK

    for region in regions:
        tasks = [cocotb.start_soon(walk(port, region)) for port in ("sch", "rsp")]
        for task in tasks:
            await task
    for region in regions:
        first = region.pt_addr // LINE * LINE
        reads = {addr for _, addr in env.read_log if first <= addr < first + 0x1000}
        assert reads == {first + LINE * n for n in range(len(reads))}, \
            f"page-table lines of the table at {region.pt_addr:#x} read at {sorted(reads)}"


@cocotb.test()
async def test_failed_invalidation_write(dut):
    """An invalidation whose key entry write fails changes nothing: cached page-table lines stay,
    also at generation 255, the region keeps translating and a second invalidation succeeds, with
    the key cached and after it was pushed out."""
    env = Env(dut, seed=19)
    await env.start()
    env.watchdog(200000)
    cached = Region(env, 80, 0x81, 4, LOCAL_WRITE | REMOTE_WRITE, 0, 0x8000000, 8 * PAGE, generation=0xFF)
    evicted = Region(env, 81, 0x82, 4, LOCAL_WRITE | REMOTE_WRITE, 0, 0x9000000, 8 * PAGE)
    others = [Region(env, 90 + n, 0x40 + n, 4, LOCAL_WRITE, 0, 0x10000000 + n * 0x100000, 4 * PAGE)
              for n in range(KEY_SLOTS + 4)]

    def table_reads():
        return sum(addr >= PT_BASE for _, addr in env.read_log)

    for region in (cached, evicted):
        for port in ("sch", "rsp"):
            await env.lookup(port, region.key, region.base_va + 0x100, 64, region.pd, 0)
            await env.lookup(port, others[0].key, others[0].base_va, 64, others[0].pd, 0)
        await env.idle(100)
        reads = table_reads()
        assert await env.invalidate("dbc", region.key, write_fails=True) == 0
        if region is evicted:
            for other in others:
                await env.lookup("rsp", other.key, other.base_va, 64, other.pd, 0)
            reads = table_reads()
        for port in ("sch", "rsp"):
            got = await env.lookup(port, region.key, region.base_va + 0x200, 64, region.pd, 0)
            assert got[0] == KEY_OK, f"{port} lookup after a failed invalidation answered {got}"
            await env.lookup(port, others[0].key, others[0].base_va + 8, 64, others[0].pd, 0)
        assert table_reads() == reads, "a failed invalidation dropped cached page-table lines"
        assert await env.invalidate("rsp", region.key, pd=region.pd, check_pd=1) == 1
        got = await env.lookup("sch", region.key, region.base_va + 8, 64, region.pd, 0)
        assert got[0] == KEY_ERR_STATE


def source_files():
    files = read_filelist("mtt/mtt.f")
    files += [RTL / "chk" / name for name in ("cps_fifo_chk.sv", "cps_mtt_chk.sv")]
    files.append(Path(__file__).resolve().parent / "tb_mtt.sv")
    return files


def test_mtt():
    # CPS_XLATE_ENTRIES picks another translation cache size (64 to 2048)
    run(toplevel="tb_mtt", sources=source_files(), test_module="test_mtt",
        test_dir=Path(__file__).resolve().parent, parameters={"XLATE_ENTRIES": XLATE_ENTRIES},
        build_name=f"mtt_x{XLATE_ENTRIES}")
