"""Two endpoints joined by the link model, with software, shadow models and checks.

mode "model": both endpoints are the Python model on a virtual clock. With shadowed set, each is
also shadowed by a second model, as an engine is, which tests the shadowing itself.
mode "rtl": both are cps_engine in cps_tb_top, each shadowed by a model fed with the same software
actions and the same received packets.
"""

import random
from dataclasses import dataclass, field
from pathlib import Path

from env import link as ln
from env.driver import Driver
from env.scoreboard import (COMPARED_COUNTERS, Intent, Problems, WireChecker, check_cqes_against_model,
                            compare_memory)
from model import packet as pk
from model.endpoint import S_AH, SVC_UD, Endpoint
from model.memory import MirrorMem, SparseMem
from model.pkgdefs import PKG_DEFS as P

LID_A = 0x0011
LID_B = 0x0022


@dataclass
class Config:
    seed: int = 1
    max_qps: int = 65536
    host_latency_ns: float = 1000.0
    jitter_ns: float = 60.0
    # B responses of host writes, from the last W beat; 0 answers at once
    host_write_latency_ns: float = 0.0
    write_jitter_ns: float = 0.0
    # added to the B latency of writes on AXI IDs 0 to 15, so that they finish after later writes
    # on IDs 16 to 31
    low_id_write_extra_ns: float = 0.0
    backpressure: float = 0.1
    faults_ab: ln.Faults = field(default_factory=ln.Faults)
    faults_ba: ln.Faults = field(default_factory=ln.Faults)
    capture: str = None
    window: int = 256


@dataclass
class LinkEvent:
    direction: str
    action: str
    packet: object
    left_ns: float
    arrivals: list = field(default_factory=list)


class ModelDevice:
    def __init__(self, endpoint, sim, shadow=None):
        self.endpoint = endpoint
        self.sim = sim
        self.shadow = shadow

    async def reg_write(self, addr, value):
        if self.shadow is not None:
            self.shadow.reg_write(addr, value)
        self.endpoint.reg_write(addr, value)
        await self.sim.cycles(2)

    async def reg_read(self, addr):
        await self.sim.cycles(2)
        return self.endpoint.reg_read(addr)


class Side:
    def __init__(self, name, lid, driver, model, device_mem):
        self.name = name
        self.lid = lid
        self.driver = driver
        self.model = model
        self.device_mem = device_mem


class Env:
    def __init__(self, sim, cfg: Config):
        self.sim = sim
        self.cfg = cfg
        self.problems = Problems()
        self.intent = Intent(self.problems)
        self.capture = ln.Capture()
        self.tshark_expected = []
        self.dirs = {"AB": ln.Direction("AB", cfg.faults_ab), "BA": ln.Direction("BA", cfg.faults_ba)}
        self.rng = random.Random(f"env-{cfg.seed}")
        self.sides = {}
        self.wire = {}
        self.next_ahn = 1
        self.link_log = []
        self.memory_exempt = {}  # side -> [(physical address, length)]
        self.counter_groups = []  # counters compared only by their sum, where the split is timing's
        self.counters_checked = ()  # counters a scenario checks against its own figures instead of the model
        self.events = []
        self.extra_counters = ()
        self.shadowed = False

    # ------------------------------------------------------------ assembly
    @classmethod
    def model_pair(cls, cfg: Config, shadowed=False):
        from env.simtime import VirtualSim

        env = cls(VirtualSim(), cfg)
        env.mode = "model"
        env.shadowed = shadowed
        env.engines = {}
        for name, lid, direction in (("A", LID_A, "AB"), ("B", LID_B, "BA")):
            mem = SparseMem()
            model = Endpoint(name, mem, env.sim, tx=env._model_tx(direction), max_qps=cfg.max_qps,
                             window=cfg.window)
            env.engines[name] = model
            shadow = Endpoint(name, SparseMem(), env.sim, max_qps=cfg.max_qps, timers=False,
                              window=None) if shadowed else None
            software = MirrorMem(mem, shadow.mem) if shadowed else mem
            driver = Driver(name, ModelDevice(model, env.sim, shadow), software, env.sim, lid, seed=cfg.seed,
                            max_qps=cfg.max_qps)
            env.sides[name] = Side(name, lid, driver, shadow or model, mem)
            env.wire[direction] = WireChecker(name, shadow or model, env.problems)
        env.busy_until = {"AB": 0.0, "BA": 0.0}
        env.join_software()
        return env

    def join_software(self):
        """Each side's software learns of its peer's regions, and each wire checker of the
        software whose send queues own its requests' PSNs."""
        sides = [self.sides.get(name) for name in ("A", "B")]
        if None in sides:
            return
        a, b = sides[0].driver, sides[1].driver
        a.peer, b.peer = b, a
        self.wire["AB"].driver, self.wire["BA"].driver = a, b

    def _model_tx(self, direction):
        def send(p):
            self._on_link(direction, pk.encode(p), self._model_deliver)

        return send

    def _model_deliver(self, direction, data, link_bad, arrival_ns):
        name = "B" if direction == "AB" else "A"
        receiver = self.engines[name]
        # a shadow hears of the packet just ahead of its engine, as on the engine's receive stream
        if self.shadowed:
            shadow = self.sides[name].model
            self.sim.call_later(arrival_ns - self.sim.now() - 1.0, lambda: shadow.rx(data, link_bad))
        self.sim.call_later(arrival_ns - self.sim.now(), lambda: receiver.rx(data, link_bad))
        return arrival_ns

    def _wire_time(self, direction, data):
        """When the packet starts on the wire. The model pair paces here; on the RTL the link
        coroutine has already paced it."""
        now = self.sim.now()
        if self.mode != "model":
            return now
        start = max(now, self.busy_until[direction])
        self.busy_until[direction] = start + ln.serialize_ns(len(data))
        return start

    def _on_link(self, direction, data, deliver, left_ns=None, presented_ns=None):
        """A packet left an endpoint: check it, capture it, apply the link's fault.

        left_ns is when its first beat left the engine, where the link stream saw it."""
        start = self._wire_time(direction, data)
        arrival = start + ln.serialize_ns(len(data)) + ln.LINK_LATENCY_NS
        expected = self.wire[direction].check(data, start if left_ns is None else left_ns, presented_ns)
        self.capture.add(start, direction, data)
        self.tshark_expected.append(expected)
        d = self.dirs[direction]
        action = d.decide(data)
        try:
            decoded = pk.decode(data)
        except pk.DecodeError:
            decoded = None
        if action != "pass" and decoded is not None:
            self.link_log.append((direction, action, decoded))
        event = LinkEvent(direction, action, decoded, start if left_ns is None else left_ns)
        self.events.append(event)
        if action == "drop":
            return action
        if action == "corrupt":
            data = d.corrupt(data)
        event.arrivals.append(deliver(direction, data, action == "link_bad", arrival))
        if action == "duplicate":
            event.arrivals.append(deliver(direction, data, False, arrival + ln.serialize_ns(len(data))))
            # the copy holds the link too, so nothing overtakes it
            if self.mode == "model":
                self.busy_until[direction] = max(self.busy_until[direction], start + 2 * ln.serialize_ns(len(data)))
        return action

    def inject(self, direction, packet):
        """A packet that no endpoint sent, delivered to the receiver of direction as if it came
        off the link. It is captured and decoded by tshark like every other packet."""
        data = pk.encode(packet)
        now = self.sim.now()
        self.capture.add(now, direction, data)
        self.tshark_expected.append((packet.opcode, packet.psn, packet.pkey, packet.dest_qp))
        event = LinkEvent(direction, "inject", packet, now)
        self.events.append(event)
        event.arrivals.append(self._deliver_injected(direction, data, now + ln.serialize_ns(len(data))))

    def _deliver_injected(self, direction, data, arrival_ns):
        return self._model_deliver(direction, data, False, arrival_ns)

    def arrival_ns(self, event):
        """When the last beat of a delivered packet entered the receiving engine."""
        value = event.arrivals[0] if event.arrivals else None
        return value if not callable(value) else value()

    # ----------------------------------------------------------- set-up
    def side(self, name):
        return self.sides[name]

    @property
    def a(self):
        return self.sides["A"].driver

    @property
    def b(self):
        return self.sides["B"].driver

    async def setup(self, qp_limit=None, pkeys_a=None, pkeys_b=None, gids_a=None, gids_b=None, nqps=None):
        await self.a.init(qp_limit=qp_limit, pkeys=pkeys_a, gids=gids_a, nqps=nqps)
        await self.b.init(qp_limit=qp_limit, pkeys=pkeys_b, gids=gids_b, nqps=nqps)
        self.cq = {}

    async def cq_for(self, driver, cqn, log_size=10):
        if cqn not in driver.cqs:
            await driver.create_cq(cqn, log_size)
        return driver.cqs[cqn]

    async def connect(self, svc, qpn_a, qpn_b, cqn_a=0, cqn_b=0, rcqn_a=None, rcqn_b=None, srq_a=None, srq_b=None,
                      mtu=5, psn_a=None, psn_b=None, sq_log=6, rq_log=6, pkey_index_a=0, pkey_index_b=0,
                      qkey=0x11111111, grh=False, cq_log=10, ahn=None, **kw):
        """Create a QP on each side, connected to each other (UD: each knows the other by AH)."""
        psn_a = self.rng.randrange(1 << 24) if psn_a is None else psn_a
        psn_b = self.rng.randrange(1 << 24) if psn_b is None else psn_b
        a, b = self.a, self.b
        if ahn is None:
            ahn = self.next_ahn
            self.next_ahn += 1
            grh_a = dict(dgid=b.gids[0]) if grh else None
            grh_b = dict(dgid=a.gids[0]) if grh else None
            await a.create_ah(ahn, LID_B, grh=grh_a)
            await b.create_ah(ahn, LID_A, grh=grh_b)
        cq_a = await self.cq_for(a, cqn_a, cq_log)
        cq_b = await self.cq_for(b, cqn_b, cq_log)
        rcq_a = await self.cq_for(a, rcqn_a, cq_log) if rcqn_a is not None else cq_a
        rcq_b = await self.cq_for(b, rcqn_b, cq_log) if rcqn_b is not None else cq_b
        remote_a = 0 if svc == SVC_UD else qpn_b
        remote_b = 0 if svc == SVC_UD else qpn_a
        qa = await a.create_qp(qpn_a, svc, cq_a, rcq_a, mtu=mtu, srq=srq_a, ahn=ahn, remote_qpn=remote_a,
                               psn=psn_a, epsn=psn_b, sq_log=sq_log, rq_log=rq_log, qkey=qkey,
                               pkey_index=pkey_index_a, **kw)
        qb = await b.create_qp(qpn_b, svc, cq_b, rcq_b, mtu=mtu, srq=srq_b, ahn=ahn, remote_qpn=remote_b,
                               psn=psn_b, epsn=psn_a, sq_log=sq_log, rq_log=rq_log, qkey=qkey,
                               pkey_index=pkey_index_b, **kw)
        qa.peer, qb.peer = qpn_b, qpn_a
        qa.start_psn, qb.start_psn = psn_a, psn_b
        qa.ahn = qb.ahn = ahn
        qa.qkey = qb.qkey = qkey
        return qa, qb

    # ------------------------------------------------------------ traffic
    def payload(self, length):
        return bytes(self.rng.getrandbits(8) for _ in range(length)) if length < 4096 else \
            self.rng.randbytes(length)

    def pair_of(self, src):
        return (self.a, self.b) if src == "A" else (self.b, self.a)

    def post_message(self, src, qp, op, length, signaled=True, inline=False, imm=None, solicited=False,
                     post_recv=True, src_mr=None, dst_mr=None, dst_offset=0, data=None, recv_size=None, src_offset=0):
        """Post one message from side src on qp; posts the matching receive on the peer first."""
        sender, receiver = self.pair_of(src)
        peer_qp = receiver.qps[qp.peer]
        data = self.payload(length) if data is None else data
        imm = self.rng.getrandbits(32) if imm is None else imm
        kwargs = dict(signaled=signaled, inline=inline, imm=imm, solicited=solicited)
        if op in (0, 1, 2):
            if post_recv:
                size = recv_size or (max(length + 40, 4096) if qp.svc == SVC_UD or peer_qp.srq is not None
                                     else max(length, 1))
                rmr = dst_mr or receiver.reg_mr(size)
                receiver.post_recv(peer_qp, rmr, dst_offset, size)
        else:
            wmr = dst_mr or receiver.reg_mr(max(length, 1))
            kwargs.update(raddr=wmr.va + dst_offset, rkey=wmr.key)
            if op == 4 and post_recv:
                rmr = receiver.reg_mr(64)
                receiver.post_recv(peer_qp, rmr, 0, 64)
        if qp.svc == SVC_UD:
            kwargs["ud"] = (qp.ahn, qp.peer, qp.qkey)
        mr = None if inline or not length else (src_mr or sender.reg_mr(length))
        rec = sender.post_send(qp, op, data, mr=mr, offset=src_offset, **kwargs)
        if qp.svc == SVC_UD:
            ah = S_AH.unpack(S_AH.from_bytes(sender.mem.read(sender.ah_base + 32 * qp.ahn, 32)))
            if ah["grh"]:
                rec.grh = dict(sgid=sender.gids[ah["sgid_index"]], dgid=ah["dgid"], tclass=ah["tclass"],
                               flow_label=ah["flow_label"], hop_limit=ah["hop_limit"])
        rec.dst_mr = kwargs.get("rkey") and wmr
        rec.dst_offset = dst_offset
        self.intent.posted(sender, qp, rec)
        return rec

    def post_local_invalidate(self, src, qp, key, signaled=True):
        """Post a local invalidate WQE of key on side src's qp."""
        sender, _ = self.pair_of(src)
        rec = sender.post_send(qp, 8, imm=key, signaled=signaled, length=0)
        self.intent.posted(sender, qp, rec)
        return rec

    async def ring(self, src, qp, rq=True):
        sender, receiver = self.pair_of(src)
        if rq:
            peer_qp = receiver.qps[qp.peer]
            await receiver.ring_rq(peer_qp)
        await sender.ring_sq(qp)

    def outstanding(self):
        """Completions software still waits for, per (driver, cq)."""
        need = {}
        for name, driver in (("A", self.a), ("B", self.b)):
            peer = self.b if name == "A" else self.a
            for qp in driver.qps.values():
                sends = [r for r in self.intent.messages.get((name, qp.qpn), [])
                         if r.signaled or getattr(r, "expect_status", 0)]
                got = sum(1 for c in qp.cq.polled if c["qpn"] == qp.qpn and not c["is_recv"])
                need[(name, qp.cq.cqn)] = need.get((name, qp.cq.cqn), 0) + len(sends) - got
                if qp.peer is not None:
                    msgs = [r for r in self.intent.messages.get((peer.name, qp.peer), [])
                            if r.op in (0, 1, 2, 4) and (peer.name, qp.peer, r.idx) not in self.intent.lost]
                    rgot = sum(1 for c in qp.rcq.polled if c["qpn"] == qp.qpn and c["is_recv"])
                    need[(name, qp.rcq.cqn)] = need.get((name, qp.rcq.cqn), 0) + len(msgs) - rgot
        return need

    async def drain(self, timeout_ns=500_000.0, settle_ns=3000.0):
        """Poll every CQ until each expected CQE has come, then a little longer for extras."""
        start = self.sim.now()
        while True:
            need = self.outstanding()
            if all(v <= 0 for v in need.values()):
                break
            if self.sim.now() - start > timeout_ns:
                self.problems.add(f"completions missing after {timeout_ns / 1000:.0f} us: "
                                  f"{ {k: v for k, v in need.items() if v > 0} }")
                break
            for (name, cqn), count in need.items():
                driver = self.a if name == "A" else self.b
                if count > 0:
                    await driver.poll_cq(driver.cqs[cqn], count, timeout_ns=0.0)
            await self.sim.cycles(32)
        await self.sim.sleep(settle_ns)
        for driver in (self.a, self.b):
            for cq in driver.cqs.values():
                await driver.poll_cq(cq, 1 << 16, timeout_ns=0.0)
        for driver in (self.a, self.b):
            for qp in driver.qps.values():
                qp.sq_ci = qp.sq_pi

    # ------------------------------------------------------------- checks
    async def finish(self, check_model=True, counters=True):
        self.intent.check_send_cqes(self.a)
        self.intent.check_send_cqes(self.b)
        self.intent.check_receives(self.a, self.b)
        self.intent.check_receives(self.b, self.a)
        # Writes land where they were aimed
        for (name, qpn), recs in self.intent.messages.items():
            for rec in recs:
                if rec.op not in (3, 4) or not rec.length or not getattr(rec, "dst_mr", None):
                    continue
                if (name, qpn, rec.idx) in self.intent.lost or getattr(rec, "may_be_lost", False):
                    continue
                placed = rec.dst_mr.read(rec.dst_offset, rec.length)
                if placed != rec.data:
                    self.problems.add(f"{name} QP {qpn} WRITE idx {rec.idx}: data at the target differs "
                                      f"({len(rec.data)} B)")
        if self.shadowed and check_model:
            for name in ("A", "B"):
                side = self.sides[name]
                check_cqes_against_model(name, side.driver, side.model, self.problems)
                compare_memory(name, side.driver, side.device_mem, side.model.mem, self.problems,
                               exempt=self.memory_exempt.get(name, ()))
            if counters:
                for name in ("A", "B"):
                    side = self.sides[name]
                    got = await side.driver.counters()
                    grouped = {c for group in self.counter_groups for c in group} | set(self.counters_checked)
                    for cname in COMPARED_COUNTERS + tuple(self.extra_counters):
                        i = P.enums["counter_e"][cname]
                        if cname not in grouped and got[i] != side.model.counters[i]:
                            self.problems.add(f"{name} counter {cname} = {got[i]}, model {side.model.counters[i]}")
                    for group in self.counter_groups:
                        index = [P.enums["counter_e"][c] for c in group]
                        total, model = sum(got[i] for i in index), sum(side.model.counters[i] for i in index)
                        if total != model:
                            self.problems.add(f"{name} counters {'+'.join(group)} = {total}, model {model}")
        self.check_capture()
        if self.problems:
            raise AssertionError("\n".join(self.problems[:60]))

    def check_capture(self):
        path = Path(self.cfg.capture or "link.pcap")
        path.parent.mkdir(parents=True, exist_ok=True)
        self.capture.write(path)
        for problem in ln.tshark_check(path, self.capture.records, self.tshark_expected):
            self.problems.add(f"tshark: {problem}")

    async def expect_counter(self, side, name, value):
        got = await self.sides[side].driver.counter(name)
        if got != value:
            self.problems.add(f"{side} counter {name} = {got}, expected {value}")
        return got

