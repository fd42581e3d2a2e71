"""Bus models around cps_tb_top: host memory with read latency, AXI4-Lite master, link streams."""

import collections
import heapq
import itertools
import logging
import math
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time, get_time_from_sim_steps
from cocotbext.axi import (AxiBus, AxiLiteBus, AxiLiteMaster, AxiRamWrite, AxiResp, AxiStreamBus,
                           AxiStreamFrame, AxiStreamSink, AxiStreamSource)
from cocotbext.axi.axi_channels import AxiARSink, AxiRSource
from cocotbext.axi.sparse_memory import SparseMemory

from env import link as ln
from env.driver import Driver
from env.env import LID_A, LID_B, Env, Side
from env.scoreboard import WireChecker
from env.simtime import CocotbSim
from model.endpoint import Endpoint
from model.memory import MirrorMem, SparseMem

CLOCK_NS = 3.0


def pause_generator(rng, probability):
    while True:
        yield rng.random() < probability


class HostMemory:
    """Byte access to a SparseMemory shared by the AXI models.

    The engine may only touch memory that software allocated; any other access is recorded as a
    problem (with zeros read) rather than stopping the run."""

    LIMIT = 2 ** 63 - 1

    def __init__(self, problems, name):
        self.mem = SparseMemory(self.LIMIT)
        self.problems = problems
        self.name = name
        self.driver = None
        # host bus errors and watched writes, as physical (start, end) ranges
        self.read_errors = []
        self.write_errors = []
        self.watched = []
        self.watch_log = []
        # engine reads of watched ranges, as (time the beat was handed to the R channel, addr, length)
        self.watched_reads = []
        self.read_log = []

    def _ranges(self):
        from env.driver import DATA_BASE, RING_BASE, TABLE_BASE

        d = self.driver
        return ((TABLE_BASE, d.tables.next), (RING_BASE, d.rings.next), (DATA_BASE, d.data.next))

    def allowed(self, addr, length):
        """Every byte inside memory software allocated (for writes, which are byte exact)."""
        if self.driver is None:
            return True
        return any(lo <= addr and addr + length <= hi for lo, hi in self._ranges())

    def touches(self, addr, length):
        """Some byte inside memory software allocated (for reads, which fetch whole 64 B lines)."""
        if self.driver is None:
            return True
        return any(addr < hi and lo < addr + length for lo, hi in self._ranges())

    def read(self, addr, length):
        return self.mem.read(addr, length)

    def write(self, addr, data):
        self.mem.write(addr, bytes(data))

    @staticmethod
    def _hits(ranges, addr, length):
        return any(addr < hi and lo < addr + length for lo, hi in ranges)

    def read_fails(self, addr, length):
        return self._hits(self.read_errors, addr, length)

    def write_fails(self, addr, length):
        return self._hits(self.write_errors, addr, length)

    def note_write(self, addr, data):
        if self._hits(self.watched, addr, len(data)):
            self.watch_log.append((get_sim_time("ns"), addr, len(data), bytes(data)))

    def note_read(self, addr, length):
        if self._hits(self.watched_reads, addr, length):
            self.read_log.append((get_sim_time("ns"), addr, length))

    def engine_read(self, addr, length):
        if not self.touches(addr, length):
            self.problems.add(f"{self.name} engine read {length} B at {addr:#x}, outside memory software allocated")
        return self.mem.read(addr, length)


class CheckedRamWrite(AxiRamWrite):
    """AXI4 write slave that records engine writes outside software's memory instead of placing them."""

    def __init__(self, *args, host=None, **kwargs):
        super().__init__(*args, **kwargs)
        self.host = host

    async def _write(self, address, data):
        self.host.note_write(address, data)
        if self.host.write_fails(address, len(data)):
            # the slave model answers SLVERR for a burst whose write raised, and stores nothing
            raise OSError(f"host write error at {address:#x}")
        if not self.host.allowed(address, len(data)):
            self.host.problems.add(f"{self.host.name} engine wrote {len(data)} B at {address:#x}, outside memory "
                                   "software allocated")
            return
        self.write(address % self.size, data)
        driver = self.host.driver
        if driver is not None:
            driver.cqe_written(address, data, get_sim_time("ns"))
            problem = driver.sink_write_problem(address, len(data))
            if problem:
                self.host.problems.add(f"{self.host.name} {problem}")


class DelayedAxiRead:
    """AXI4 read slave that answers each burst a fixed latency (plus seeded jitter) after its AR.

    Bursts with one ID return in order; bursts with different IDs may pass each other. The
    cocotbext-axi RAM has no latency option, so the read side is modelled here on its channel
    classes. Protocol faults on AR are recorded in problems.
    """

    def __init__(self, bus, clock, reset, memory, latency_ns, rng, jitter_ns=0.0, backpressure=0.0,
                 problems=None):
        self.ar = AxiARSink(bus.ar, clock, reset, reset_active_level=False)
        self.r = AxiRSource(bus.r, clock, reset, reset_active_level=False)
        self.r.queue_occupancy_limit = 4
        self.clock = clock
        self.reset = reset
        self.memory = memory
        self.latency_ns = latency_ns
        self.jitter_ns = jitter_ns
        self.rng = rng
        self.problems = problems if problems is not None else []
        self.pending = []
        self.seq = itertools.count()
        self.last_due = {}
        self.generation = 0
        self.wake = cocotb.triggers.Event()
        self.bursts = 0
        self.beats = 0
        if backpressure:
            self.ar.set_pause_generator(pause_generator(random.Random(rng.random()), backpressure))
            self.r.set_pause_generator(pause_generator(random.Random(rng.random()), backpressure))
        for channel in (self.ar, self.r):
            channel.log.setLevel(logging.WARNING)
        cocotb.start_soon(self._accept())
        cocotb.start_soon(self._answer())
        cocotb.start_soon(self._watch_reset())

    async def _watch_reset(self):
        while True:
            await FallingEdge(self.reset)
            self.generation += 1
            self.pending.clear()
            self.last_due.clear()

    async def _accept(self):
        while True:
            ar = await self.ar.recv()
            now = get_sim_time("ns")
            arid, addr, length = int(ar.arid), int(ar.araddr), int(ar.arlen) + 1
            size, burst = int(ar.arsize), int(ar.arburst)
            if size != 6 or burst != 1:
                self.problems.append(f"AR size {size} burst {burst} at {addr:#x}")
            if length > 64 or (addr & 0xFFF) + 64 * length > 0x1000 or addr & 0x3F:
                self.problems.append(f"AR {addr:#x} len {length} crosses 4 KB, is unaligned or is too long")
            due = now + self.latency_ns + (self.rng.random() * self.jitter_ns if self.jitter_ns else 0.0)
            due = max(due, self.last_due.get(arid, 0.0) + CLOCK_NS)
            self.last_due[arid] = due
            heapq.heappush(self.pending, (due, next(self.seq), arid, addr, length, self.generation))
            self.wake.set()

    async def _answer(self):
        while True:
            if not self.pending:
                self.wake.clear()
                await self.wake.wait()
                continue
            due = self.pending[0][0]
            now = get_sim_time("ns")
            if due > now:
                await Timer(math.ceil((due - now) / CLOCK_NS) * CLOCK_NS, "ns")
                continue
            _, _, arid, addr, length, generation = heapq.heappop(self.pending)
            self.bursts += 1
            for beat in range(length):
                if generation != self.generation:
                    break
                r = self.r._transaction_obj()
                r.rid = arid
                r.rdata = int.from_bytes(self.memory.engine_read(addr + 64 * beat, 64), "little")
                r.rresp = AxiResp.OKAY
                if self.memory.read_fails(addr + 64 * beat, 64):
                    r.rdata = int.from_bytes(b"\xDE\xAD" * 32, "little")
                    r.rresp = AxiResp.SLVERR
                r.rlast = beat == length - 1
                await self.r.send(r)
                self.memory.note_read(addr + 64 * beat, 64)
                self.beats += 1


class DelayedB:
    """Stands in for a write slave's B channel and holds each response until latency_ns (plus
    seeded jitter) after the slave took the burst's last beat. Responses of one ID keep their
    order, and responses of different IDs may pass each other."""

    def __init__(self, channel, reset, latency_ns, rng, jitter_ns=0.0, low_id_extra_ns=0.0):
        self.channel = channel
        self.latency_ns = latency_ns
        self.low_id_extra_ns = low_id_extra_ns
        self.jitter_ns = jitter_ns
        self.rng = rng
        self.pending = []
        self.seq = itertools.count()
        self.last_due = {}
        self.wake = cocotb.triggers.Event()
        cocotb.start_soon(self._answer())
        cocotb.start_soon(self._watch_reset(reset))

    def __getattr__(self, name):
        return getattr(self.channel, name)

    async def send(self, b):
        bid = int(b.bid)
        due = get_sim_time("ns") + self.latency_ns + self.rng.random() * self.jitter_ns
        if bid < 16:
            due += self.low_id_extra_ns
        due = max(due, self.last_due.get(bid, 0.0) + CLOCK_NS)
        self.last_due[bid] = due
        heapq.heappush(self.pending, (due, next(self.seq), b))
        self.wake.set()

    async def _watch_reset(self, reset):
        while True:
            await FallingEdge(reset)
            self.pending.clear()
            self.last_due.clear()

    async def _answer(self):
        while True:
            if not self.pending:
                self.wake.clear()
                await self.wake.wait()
                continue
            due = self.pending[0][0]
            now = get_sim_time("ns")
            if due > now:
                await Timer(math.ceil((due - now) / CLOCK_NS) * CLOCK_NS, "ns")
                continue
            await self.channel.send(heapq.heappop(self.pending)[2])


class RtlDevice:
    """Register access through AXI4-Lite; each write goes to the shadow model first."""

    def __init__(self, name, axil, shadow, problems):
        self.name = name
        self.axil = axil
        self.shadow = shadow
        self.problems = problems

    async def reg_write(self, addr, value):
        self.shadow.reg_write(addr, value)
        resp = await self.axil.write(addr, value.to_bytes(4, "little"))
        if resp.resp != AxiResp.OKAY:
            self.problems.add(f"{self.name} AXI4-Lite write {addr:#x} answered {resp.resp}")

    async def reg_read(self, addr):
        resp = await self.axil.read(addr, 4)
        if resp.resp != AxiResp.OKAY:
            self.problems.add(f"{self.name} AXI4-Lite read {addr:#x} answered {resp.resp}")
        return int.from_bytes(resp.data, "little")


class RtlSide(Side):
    def __init__(self, env, dut, prefix, lid):
        cfg = env.cfg
        clk = dut.clk
        self.rst = getattr(dut, f"{prefix}_rst_n")
        self.dut = dut
        self.prefix = prefix
        rng = random.Random(f"bus-{prefix}-{cfg.seed}")
        self.host = HostMemory(env.problems, prefix.upper())
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, f"{prefix}_s_axil"), clk, self.rst,
                                  reset_active_level=False)
        axi = AxiBus.from_prefix(dut, f"{prefix}_m_axi")
        self.ram_write = CheckedRamWrite(axi.write, clk, self.rst, reset_active_level=False, mem=self.host.mem,
                                         host=self.host)
        self.ram_read = DelayedAxiRead(axi.read, clk, self.rst, self.host, cfg.host_latency_ns, rng,
                                       cfg.jitter_ns, cfg.backpressure, env.problems)
        self.tx = AxiStreamSink(AxiStreamBus.from_prefix(dut, f"{prefix}_m_axis_tx"), clk, self.rst,
                                reset_active_level=False)
        self.tx.queue_occupancy_limit_frames = 2
        self.tx_valid_rises = collections.deque(maxlen=64)
        self.tx_last_end = None
        cocotb.start_soon(self._watch_tx_valid())
        self.rx = AxiStreamSource(AxiStreamBus.from_prefix(dut, f"{prefix}_s_axis_rx"), clk, self.rst,
                                  reset_active_level=False)
        self.rx.queue_occupancy_limit_frames = 2
        if cfg.backpressure:
            self.tx.set_pause_generator(pause_generator(random.Random(rng.random()), cfg.backpressure))
            for channel in (self.ram_write.aw_channel, self.ram_write.w_channel, self.ram_write.b_channel):
                channel.set_pause_generator(pause_generator(random.Random(rng.random()), cfg.backpressure))
            for channel in (self.axil.write_if.aw_channel, self.axil.write_if.w_channel,
                            self.axil.read_if.ar_channel):
                channel.set_pause_generator(pause_generator(random.Random(rng.random()), cfg.backpressure))
        if cfg.host_write_latency_ns:
            self.ram_write.b_channel = DelayedB(self.ram_write.b_channel, self.rst, cfg.host_write_latency_ns,
                                                random.Random(rng.random()), cfg.write_jitter_ns,
                                                cfg.low_id_write_extra_ns)
        for item in (self.axil.write_if, self.axil.read_if, self.ram_write, self.tx, self.rx):
            item.log.setLevel(logging.WARNING)
        for channel in (self.ram_write.aw_channel, self.ram_write.w_channel, self.ram_write.b_channel,
                        self.axil.write_if.aw_channel, self.axil.write_if.w_channel, self.axil.write_if.b_channel,
                        self.axil.read_if.ar_channel, self.axil.read_if.r_channel):
            channel.log.setLevel(logging.WARNING)
        super().__init__(prefix.upper(), lid, None, None, self.host)
        self.renew(env)

    def pace_aw(self, take, seed=0):
        """Let the host take an AW in about take of the cycles, holding awready low otherwise."""
        rng = random.Random(f"aw-{self.prefix}-{seed}")
        self.ram_write.aw_channel.set_pause_generator(pause_generator(rng, 1.0 - take))

    async def _watch_tx_valid(self):
        valid = getattr(self.dut, f"{self.prefix}_m_axis_tx_tvalid")
        while True:
            await RisingEdge(valid)
            self.tx_valid_rises.append(get_sim_time("ns"))

    def presented_ns(self, frame):
        """When the engine first offered the frame: at its first rise of TVALID after the previous
        frame's last beat, or at that beat if TVALID stayed high. A stalled sink may take the first
        beat much later."""
        start = get_time_from_sim_steps(frame.sim_time_start, "ns")
        previous, self.tx_last_end = self.tx_last_end, get_time_from_sim_steps(frame.sim_time_end, "ns")
        rises = [t for t in self.tx_valid_rises if (previous is None or t > previous) and t <= start]
        if rises:
            return rises[0]
        return start if previous is None else previous

    def renew(self, env, previous=None):
        """New software and shadow model on the same buses, as after a reset of this engine.

        Rings and data buffers continue above what the previous software used, so the host memory
        it left behind is never mistaken for the new run's."""
        cfg = env.cfg
        shadow = Endpoint(self.name, SparseMem(), env.sim, tx=None, max_qps=cfg.max_qps, timers=False,
                          window=None)
        device = RtlDevice(self.name, self.axil, shadow, env.problems)
        driver = Driver(self.name, device, MirrorMem(self.host, shadow.mem), env.sim, self.lid, seed=cfg.seed + 17,
                        max_qps=cfg.max_qps)
        if previous is not None:
            driver.rings.next = previous.rings.next
            driver.data.next = previous.data.next
            driver.data_start = previous.data.next
            driver.next_va = previous.next_va
        self.driver = driver
        self.model = shadow
        self.host.driver = driver
        direction = "AB" if self.name == "A" else "BA"
        if direction in env.wire:
            env.wire[direction].shadow = shadow
            env.join_software()


async def start_clock(dut):
    """Assert both resets before the first clock edge, then start the clock.

    A power-on reset holds every flop from time 0. The simulator applies an asynchronous reset only
    on its falling edge, so each reset goes high for a moment first, or a reset that starts low from
    a random initial state would never reach the flops. The same holds for each engine's internal
    reset behind its synchronizer, whose output is set high before the first reset."""
    from cocotb.clock import Clock

    for engine in (dut.u_engine_a, dut.u_engine_b):
        engine.u_rst_sync.rst_sync_q.value = 1
    await Timer(1, unit="ns")
    for value in (1, 0):
        dut.a_rst_n.value = value
        dut.b_rst_n.value = value
        await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())


IDLE_INPUTS = ("s_axil_awvalid", "s_axil_wvalid", "s_axil_bready", "s_axil_arvalid", "s_axil_rready",
               "m_axi_awready", "m_axi_wready", "m_axi_bvalid", "m_axi_arready", "m_axi_rvalid",
               "m_axis_tx_tready", "s_axis_rx_tvalid")


async def reset_both(dut, cycles=8):
    # Inputs are idle in reset and until the drivers attach, as an AXI master's are; from a random
    # initial state they would otherwise offer stray transfers in the first cycles after reset
    for prefix in ("a", "b"):
        for name in IDLE_INPUTS:
            getattr(dut, f"{prefix}_{name}").value = 0
    dut.a_rst_n.value = 0
    dut.b_rst_n.value = 0
    await ClockCycles(dut.clk, cycles)
    dut.a_rst_n.value = 1
    dut.b_rst_n.value = 1
    await ClockCycles(dut.clk, 4)


def receive_frame(data, link_bad):
    """A frame for a receive stream, and a function that gives when its last beat was taken.

    The source queues a copy of the frame, which carries the completion callback."""
    seen = []

    def done(frame):
        seen.append(get_time_from_sim_steps(frame.sim_time_end, "ns") + CLOCK_NS)

    item = AxiStreamFrame(data, tuser=int(link_bad), tx_complete=done)
    return item, lambda: seen[0] if seen else None


def _deliver_injected(env, direction, data, _arrival_ns):
    dst = env.sides["B" if direction == "AB" else "A"]
    item, arrival = receive_frame(data, False)
    # An injected packet has no coroutine that could wait for room, so it is queued past the
    # stream's frame limit. The link's own packets then wait until the queue has drained.
    limit, dst.rx.queue_occupancy_limit_frames = dst.rx.queue_occupancy_limit_frames, -1
    try:
        dst.rx.send_nowait(item)
    finally:
        dst.rx.queue_occupancy_limit_frames = limit
    dst.model.rx(data, False)
    return arrival


async def hold_link(env, direction, ns):
    """Hold the sending engine's link stream for a while, as a link out of credits would."""
    src = env.sides["A" if direction == "AB" else "B"]
    src.tx.set_pause_generator(None)
    src.tx.pause = True
    await Timer(round(ns), "ns")
    src.tx.pause = False
    if env.cfg.backpressure:
        src.tx.set_pause_generator(pause_generator(random.Random(env.rng.random()), env.cfg.backpressure))


def rtl_pair(dut, cfg):
    env = Env(CocotbSim(dut.clk), cfg)
    env.mode = "rtl"
    env.shadowed = True
    env.dut = dut
    env._deliver_injected = lambda direction, data, arrival: _deliver_injected(env, direction, data, arrival)
    env.hold_link = lambda direction, ns: hold_link(env, direction, ns)
    for prefix, lid in (("a", LID_A), ("b", LID_B)):
        env.sides[prefix.upper()] = RtlSide(env, dut, prefix, lid)
    env.wire["AB"] = WireChecker("A", env.sides["A"].model, env.problems)
    env.wire["BA"] = WireChecker("B", env.sides["B"].model, env.problems)
    env.join_software()
    env.link_tasks = [cocotb.start_soon(_link_direction(env, "AB")), cocotb.start_soon(_link_direction(env, "BA"))]
    return env


async def _link_direction(env, direction):
    src = env.sides["A" if direction == "AB" else "B"]
    dst = env.sides["B" if direction == "AB" else "A"]
    clk = env.dut.clk

    out = []

    def deliver(_direction, data, link_bad, _delay):
        item, arrival = receive_frame(data, link_bad)
        out.append(item)
        dst.model.rx(data, link_bad)
        return arrival

    while True:
        frame = await src.tx.recv(compact=False)
        keep = list(frame.tkeep)
        count = sum(keep)
        if keep[:count] != [1] * count or len(keep) - count >= 64:
            env.problems.add(f"{src.name} TX frame keep is not contiguous from byte 0 or has an empty beat")
        data = bytes(frame.tdata[:count])
        env._on_link(direction, data, deliver, left_ns=get_time_from_sim_steps(frame.sim_time_start, "ns"),
                     presented_ns=src.presented_ns(frame))
        for item in out:
            await dst.rx.send(item)
        out.clear()
        # pace the link at 100 Gb/s
        await ClockCycles(clk, max(1, math.ceil(len(data) / (ln.LINK_BYTES_PER_NS * CLOCK_NS))))
