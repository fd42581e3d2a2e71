"""Event queue software, and a monitor of the host write channels for event and MSI ordering."""

from collections import deque

from model.events import (EQ_EN, EV_COMPLETION, EV_CQ_ERROR, EVENT_BYTES, MSI_EN, REG_EQ_BASE_HI, REG_EQ_BASE_LO,
                          REG_EQ_CI, REG_EQ_CTRL, REG_EQ_STRIDE, REG_MSI_ADDR_HI, REG_MSI_ADDR_LO, REG_MSI_DATA,
                          Event)
from model.pkgdefs import PKG_DEFS as P


class EventQueue:
    """Software's side of one of an engine's event queues. Queue 0 uses the ring that the driver
    set up with the table bases, and the others take a ring of their own."""

    def __init__(self, env, side, log_size, msi=True, eqn=0):
        self.env = env
        self.side = side
        self.eqn = eqn
        self.driver = env.sides[side].driver
        self.log_size = log_size
        self.msi = msi
        self.ci = 0
        self.seen = []
        self.model_cursor = 0
        self.msi_addr = self.driver.tables.take(64, 64) + 8
        self.msi_data = 0xC0DE0000 | (0xA if side == "A" else 0xB) << 4 | eqn
        self.base = self.driver.eq_base if eqn == 0 else self.driver.tables.take(16 * 1024, 4096)

    @property
    def model(self):
        return self.env.sides[self.side].model

    def reg(self, addr):
        """The address of a queue 0 register for this queue."""
        return addr + REG_EQ_STRIDE * self.eqn

    def model_events(self):
        return [e for e in self.model.events if e.eqn == self.eqn]

    async def start(self, log_size=None):
        dev = self.driver.dev
        self.log_size = self.log_size if log_size is None else log_size
        self.driver.mem.write(self.base, bytes(EVENT_BYTES << self.log_size))
        self.ci = 0
        if self.eqn:
            await dev.reg_write(self.reg(REG_EQ_BASE_LO), self.base & 0xFFFFFFFF)
            await dev.reg_write(self.reg(REG_EQ_BASE_HI), self.base >> 32)
        await dev.reg_write(self.reg(REG_MSI_ADDR_LO), self.msi_addr & 0xFFFFFFFF)
        await dev.reg_write(self.reg(REG_MSI_ADDR_HI), self.msi_addr >> 32)
        await dev.reg_write(self.reg(REG_MSI_DATA), self.msi_data)
        await dev.reg_write(self.reg(REG_EQ_CI), 0)
        await self.control(False, self.msi)
        await self.control(True, self.msi)

    async def control(self, enable, msi):
        self.msi = msi
        await self.driver.dev.reg_write(self.reg(REG_EQ_CTRL),
                                        self.log_size | (EQ_EN if enable else 0) | (MSI_EN if msi else 0))

    async def arm(self, cqn, kind):
        await self.driver.dev.reg_write(P.RegCqArm, cqn | kind << 16)

    def poll(self):
        """New entries, by their owner bits."""
        out = []
        while True:
            slot = self.ci & ((1 << self.log_size) - 1)
            event = Event.decode(self.driver.mem.read(self.base + EVENT_BYTES * slot, EVENT_BYTES))
            expected = 0 if (self.ci >> self.log_size) & 1 else 1
            if event.owner != expected:
                return out
            out.append(event)
            self.seen.append(event)
            self.ci = (self.ci + 1) & 0xFFFF

    async def consume(self):
        await self.driver.dev.reg_write(self.reg(REG_EQ_CI), self.ci)


def event_keys(events):
    return [(e.event_type, e.number, e.cause) for e in events]


class WriteMonitor:
    """AW and B handshakes of one engine's host port, each write with its AW and B times, and the
    time its AW was first offered (awvalid), which is earlier when the host holds awready low."""

    def __init__(self, env, side):
        import cocotb

        self.dut = env.dut
        self.prefix = side.lower()
        self.writes = []
        cocotb.start_soon(self._run())

    def _sig(self, name):
        return getattr(self.dut, f"{self.prefix}_m_axi_{name}")

    async def _run(self):
        from cocotb.triggers import ReadOnly, RisingEdge
        from cocotb.utils import get_sim_time

        pending = {}
        signals = [self._sig(n) for n in ("awvalid", "awready", "awid", "awaddr", "bvalid", "bready", "bid", "bresp")]
        clk = self.dut.clk
        offered = None
        while True:
            await RisingEdge(clk)
            await ReadOnly()
            awvalid, awready, awid, awaddr, bvalid, bready, bid, bresp = signals
            now = get_sim_time("ns")
            if awvalid.value.is_resolvable and int(awvalid.value):
                offered = now if offered is None else offered
                if int(awready.value):
                    rec = dict(aw=now, offered=offered, addr=int(awaddr.value), id=int(awid.value), b=None,
                               resp=None)
                    pending.setdefault(rec["id"], deque()).append(rec)
                    self.writes.append(rec)
                    offered = None
            if bvalid.value.is_resolvable and int(bvalid.value) and int(bready.value):
                queue = pending.get(int(bid.value))
                if queue:
                    rec = queue.popleft()
                    rec["b"], rec["resp"] = now, int(bresp.value)

    def within(self, ranges, since=0.0, until=float("inf")):
        return [w for w in self.writes
                if since <= w["aw"] < until and any(lo <= w["addr"] < hi for lo, hi in ranges)]


def check_event_writes(env, monitor, queue, cq_rings, since=0.0, msi_expected=True, until=float("inf")):
    """A COMPLETION entry is issued after the B of the CQE that raised it and of every CQE issued
    before that one, a CQ_ERROR entry after the B of every CQE of its CQ, an MSI after the B of
    every entry it follows, and MSIs follow the coalescing rule. cq_rings maps CQN to its ring."""
    problems = env.problems
    base = queue.base
    eq_range = [(base, base + (EVENT_BYTES << queue.log_size))]
    line = queue.msi_addr & ~0x3F
    entries = monitor.within(eq_range, since, until)
    msis = monitor.within([(line, line + 64)], since, until)
    cqes = monitor.within(list(cq_rings.values()), 0.0, until)
    raised = {}
    for event in queue.model_events():
        raised.setdefault((event.event_type, event.number), []).append(event)
    seen = {}
    log = env.sides[queue.side].host.watch_log if env.mode == "rtl" else []
    # AXI4 keeps write data in AW order, and each entry is one beat, so the n-th entry's data
    # belongs to the n-th AW into the queue
    data = [d for t, a, n, d in log if eq_range[0][0] <= a < eq_range[0][1]]
    for entry, raw in zip(monitor.within(eq_range, 0.0, until), data):
        event = Event.decode(raw[:EVENT_BYTES].ljust(EVENT_BYTES, b"\0"))
        key = (event.event_type, event.number)
        k = seen[key] = seen.get(key, -1) + 1
        if entry["aw"] < since or k >= len(raised.get(key, [])):
            continue
        if event.event_type == EV_COMPLETION:
            cqe_line = raised[key][k].cqe_addr & ~0x3F
            source = [c for c in cqes if c["addr"] == cqe_line and c["aw"] < entry["aw"]]
            if not source:
                problems.add(f"{queue.side} event entry {key} issued at {entry['aw']:.0f} ns before the CQE that "
                             "raised it")
                continue
            before = [c for c in cqes if c["aw"] <= source[-1]["aw"]]
        elif event.event_type == EV_CQ_ERROR and event.number in cq_rings:
            lo, hi = cq_rings[event.number]
            before = [c for c in cqes if lo <= c["addr"] < hi and c["aw"] < entry["aw"]]
        else:
            continue
        early = [c for c in before if c["b"] is None or c["b"] >= entry["aw"]]
        if early:
            problems.add(f"{queue.side} event entry {key} issued at {entry['aw']:.0f} ns before the B of the CQE "
                         f"issued at {early[0]['aw']:.0f} ns")
    for msi in msis:
        early = [e for e in entries if e["aw"] < msi["aw"] and (e["b"] is None or e["b"] >= msi["aw"])]
        if early:
            problems.add(f"{queue.side} MSI at {msi['aw']:.0f} ns issued before the B of the entry issued at "
                         f"{early[0]['aw']:.0f} ns")
    order = sorted([(e["aw"], "entry") for e in entries] + [(m["aw"], "msi") for m in msis])
    if not msi_expected:
        if msis:
            problems.add(f"{queue.side}: {len(msis)} MSIs while MSI_EN was 0")
        return
    covered = True
    for when, kind in order:
        if kind == "msi" and covered:
            problems.add(f"{queue.side}: MSI at {when:.0f} ns follows no entry that an earlier MSI left uncovered")
        covered = kind == "msi"
    if order and not covered:
        problems.add(f"{queue.side}: the last event entry was followed by no MSI")
    if len(msis) > len(entries):
        problems.add(f"{queue.side}: {len(msis)} MSIs for {len(entries)} entries")
    if env.mode == "rtl":
        for when, address, length, _ in log:
            if not since <= when < until:
                continue
            touches = address < queue.msi_addr + 4 and queue.msi_addr < address + length
            if touches and (address, length) != (queue.msi_addr, 4):
                problems.add(f"{queue.side}: MSI wrote {length} B at {address:#x}, expected 4 B at {queue.msi_addr:#x}")
            if eq_range[0][0] <= address < eq_range[0][1] and (length != EVENT_BYTES or address % EVENT_BYTES):
                problems.add(f"{queue.side}: event queue write of {length} B at {address:#x}, expected one 16 B entry")
        got = int.from_bytes(queue.driver.mem.read(queue.msi_addr, 4), "little")
        if msis and got != queue.msi_data:
            problems.add(f"{queue.side}: MSI wrote {got:#x}, expected {queue.msi_data:#x}")


class ReadMonitor:
    """AR and last R handshakes of one engine's host port: each burst with its address, length
    and the time of its last beat."""

    def __init__(self, env, side):
        import cocotb

        self.dut = env.dut
        self.prefix = side.lower()
        self.bursts = []
        cocotb.start_soon(self._run())

    def _sig(self, name):
        return getattr(self.dut, f"{self.prefix}_m_axi_{name}")

    async def _run(self):
        from cocotb.triggers import ReadOnly, RisingEdge
        from cocotb.utils import get_sim_time

        pending = {}
        names = ("arvalid", "arready", "arid", "araddr", "arlen", "rvalid", "rready", "rid", "rlast")
        signals = [self._sig(n) for n in names]
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            arvalid, arready, arid, araddr, arlen, rvalid, rready, rid, rlast = signals
            now = get_sim_time("ns")
            if arvalid.value.is_resolvable and int(arvalid.value) and int(arready.value):
                rec = dict(ar=now, addr=int(araddr.value), length=64 * (int(arlen.value) + 1), last=None)
                pending.setdefault(int(arid.value), deque()).append(rec)
                self.bursts.append(rec)
            if rvalid.value.is_resolvable and int(rvalid.value) and int(rready.value) and int(rlast.value):
                queue = pending.get(int(rid.value))
                if queue:
                    queue.popleft()["last"] = now

    def covering(self, addr, length):
        """Bursts that read some byte of [addr, addr + length)."""
        return [b for b in self.bursts if b["addr"] < addr + length and addr < b["addr"] + b["length"]]
