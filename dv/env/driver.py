"""Software for one endpoint: tables, objects, memory registration, posting and polling."""

import random
from dataclasses import dataclass, field

from model.endpoint import (INIT, RESET, RTR, RTS, W_LOCAL_INV, W_WRITE, W_WRITE_IMM, S_AH, S_COMMON, S_CQC, S_CQE, S_KEY, S_MODIFY, S_RWQE,
                            S_SRQC, S_SWQE)
from model.pkgdefs import PKG_DEFS as P
from model.read_atomic import W_CMP_SWAP, W_FETCH_ADD, W_READ

PAGE_4K = 4096
TABLE_BASE = 0x0100_0000
RING_BASE = 0x2000_0000
DATA_BASE = 0x4000_0000
VA_BASE = 0x7F00_0000_0000


class CommandError(Exception):
    pass


@dataclass
class Mr:
    key: int
    va: int
    length: int
    pd: int
    rights: int
    page_shift: int
    pages: list
    driver: object = field(repr=False, default=None)

    def pieces(self, offset, length):
        va = self.va + offset
        page_base = self.va >> self.page_shift << self.page_shift
        out = []
        while length > 0:
            page, off = divmod(va - page_base, 1 << self.page_shift)
            n = min(length, (1 << self.page_shift) - off)
            out.append((self.pages[page] + off, n))
            va += n
            length -= n
        return out

    def write(self, offset, data):
        pos = 0
        for addr, n in self.pieces(offset, len(data)):
            self.driver.mem.write(addr, data[pos:pos + n])
            pos += n

    def read(self, offset, length, mem=None):
        mem = mem or self.driver.mem
        return b"".join(bytes(mem.read(a, n)) for a, n in self.pieces(offset, length))


@dataclass
class Cq:
    cqn: int
    base: int
    log_size: int
    ci: int = 0
    polled: list = field(default_factory=list)

    @property
    def size(self):
        return 1 << self.log_size


@dataclass
class Srq:
    srqn: int
    base: int
    log_size: int
    pd: int
    pi: int = 0
    posted: dict = field(default_factory=dict)


@dataclass
class SendRecord:
    idx: int
    op: int
    length: int
    data: bytes
    signaled: bool
    imm: int = 0
    raddr: int = 0
    rkey: int = 0
    solicited: bool = False
    ud: tuple = None
    grh: dict = None  # the UD path's GRH fields, when its address handle has one
    completed: int = 0


@dataclass
class LedgerEntry:
    """A send WQE as posted: the PSNs it owns and its buffer's bytes at post time."""

    idx: int
    op: int
    length: int
    first_psn: int
    seq: int  # PSNs the QP's earlier WQEs own
    span: int
    mtu: int
    data: bytes
    raddr: int
    rkey: int
    swap_add: int
    compare: int
    imm: int
    mr: object = None
    offset: int = 0
    # when the CQE of this WQE, or of a later one of its QP, was written to host memory
    retired_ns: float = None
    retired_by: int = None


@dataclass
class RecvRecord:
    idx: int
    mr: Mr
    offset: int
    length: int
    completed: int = 0


@dataclass
class Qp:
    qpn: int
    svc: int
    mtu: int
    pd: int
    sq_base: int
    sq_log: int
    rq_base: int
    rq_log: int
    cq: Cq
    rcq: Cq
    srq: Srq = None
    sq_pi: int = 0
    rq_pi: int = 0
    sq_ci: int = 0
    posted: dict = field(default_factory=dict)
    recv_posted: dict = field(default_factory=dict)
    sig_all: bool = False
    peer: object = None
    # send WQEs in post order with the PSNs they own, for the wire checks
    ledger: list = field(default_factory=list)
    ledger_psn: int = 0
    ledger_seq: int = 0
    ledger_done: int = 0


class Allocator:
    def __init__(self, base):
        self.next = base

    def take(self, size, align=64):
        self.next = (self.next + align - 1) // align * align
        addr = self.next
        self.next += size
        return addr


class Driver:
    """Plays software for one engine.

    dev provides async reg_write(addr, value) and reg_read(addr); mem is the host memory as software
    sees it (writes may be mirrored into a shadow model's memory).
    """

    def __init__(self, name, dev, mem, sim, lid, seed=1, max_qps=65536):
        self.name = name
        self.dev = dev
        self.mem = mem
        self.sim = sim
        self.lid = lid
        self.max_qps = max_qps
        self.rng = random.Random(f"driver-{name}-{seed}")
        self.tables = Allocator(TABLE_BASE)
        self.rings = Allocator(RING_BASE)
        self.data = Allocator(DATA_BASE)
        self.next_va = VA_BASE
        self.next_key_index = 1
        self.qps = {}
        self.cqs = {}
        self.srqs = {}
        self.mrs = []
        self.pkeys = [0xFFFF] + [0] * (P.PkeyEntries - 1)
        self.gids = [0] * P.GidEntries
        self.key_slots = 4096
        # pages of regions that serve as READ or atomic buffers, and the windows the engine may write
        self.sink_pages = {}
        self.write_windows = {}
        self.mr_by_key = {}
        self.peer = None
        self.qp_creates = 0

    # ---------------------------------------------------------------- set-up
    async def init(self, qp_limit=None, pkeys=None, gids=None, lmc=0, nqps=None):
        nqps = nqps or self.max_qps
        self.qpc_base = self.tables.take(128 * nqps, 4096)
        self.cqc_base = self.tables.take(32 * 1024, 4096)
        self.srqc_base = self.tables.take(32 * 1024, 4096)
        self.ah_base = self.tables.take(32 * 1024, 4096)
        self.key_base = self.tables.take(64 * self.key_slots, 4096)
        self.resp_ring_base = self.tables.take(32 * 16 * nqps, 4096)
        self.defer_send_base = self.tables.take(4 * self.max_qps, 4096)
        # Deferred request ring of the read responder: 2^10 entries of 128 B
        self.defer_read_base = self.tables.take(128 << 10, 4096)
        self.eq_base = self.tables.take(16 * 1024, 4096)
        self.param = self.tables.take(4096, 4096)
        bases = [self.qpc_base, self.cqc_base, self.srqc_base, self.ah_base, self.key_base,
                 self.resp_ring_base, self.defer_send_base, self.defer_read_base, self.eq_base]
        for i, base in enumerate(bases):
            await self.dev.reg_write(P.RegQpcBaseLo + 8 * i, base & 0xFFFFFFFF)
            await self.dev.reg_write(P.RegQpcBaseLo + 8 * i + 4, base >> 32)
        await self.dev.reg_write(P.RegDeferReadLogSize, 10)
        await self.dev.reg_write(P.RegPortLid, self.lid | (lmc << 16))
        self.lmc = lmc
        if qp_limit is not None:
            await self.dev.reg_write(P.RegQpLimit, qp_limit)
        if pkeys is not None:
            self.pkeys = list(pkeys) + [0] * (P.PkeyEntries - len(pkeys))
        for i, key in enumerate(self.pkeys):
            await self.dev.reg_write(P.RegPkeyBase + 4 * i, key)
        if gids is not None:
            self.gids = list(gids) + [0] * (P.GidEntries - len(gids))
            for i, gid in enumerate(self.gids):
                for w in range(4):
                    await self.dev.reg_write(P.RegGidBase + 16 * i + 4 * w, (gid >> (96 - 32 * w)) & 0xFFFFFFFF)
        await self.dev.reg_write(P.RegCtrl, 1)
        assert await self.dev.reg_read(P.RegId) == P.EngineId, f"{self.name}: ID register"

    async def command(self, opcode, obj, param=0, expect=P.CmdStOk):
        await self.dev.reg_write(P.RegCmdObject, obj)
        await self.dev.reg_write(P.RegCmdParamLo, param & 0xFFFFFFFF)
        await self.dev.reg_write(P.RegCmdParamHi, param >> 32)
        await self.dev.reg_write(P.RegCmdOpcode, opcode)
        for _ in range(100000):
            status = await self.dev.reg_read(P.RegCmdStatus)
            if status != P.CmdStBusy:
                break
            await self.sim.cycles(8)
        else:
            raise CommandError(f"{self.name}: command {opcode:#x} still busy")
        if expect is not None and status != expect:
            raise CommandError(f"{self.name}: command {opcode:#x} on {obj} ended {status:#x}, expected {expect:#x}")
        return status

    async def create_cq(self, cqn, log_size, eqn=0):
        base = self.rings.take(32 << log_size, 4096)
        self.mem.write(base, bytes(32 << log_size))
        ctx = S_CQC.pack(base=base >> 5, log_size=log_size, eqn=eqn)
        self.mem.write(self.param, S_CQC.to_bytes(ctx))
        await self.command(P.CmdCreateCq, cqn, self.param)
        cq = Cq(cqn, base, log_size)
        self.cqs[cqn] = cq
        return cq

    async def create_srq(self, srqn, log_size, pd, limit=0):
        base = self.rings.take(32 << log_size, 4096)
        ctx = S_SRQC.pack(base=base >> 5, log_size=log_size, pd=pd, valid=1, limit=limit)
        self.mem.write(self.param, S_SRQC.to_bytes(ctx))
        await self.command(P.CmdCreateSrq, srqn, self.param)
        srq = Srq(srqn, base, log_size, pd)
        self.srqs[srqn] = srq
        return srq

    async def create_ah(self, ahn, dlid, sl=0, src_path_bits=0, grh=None):
        fields = dict(dlid=dlid, sl=sl, src_path_bits=src_path_bits)
        if grh:
            fields.update(grh=1, sgid_index=grh.get("sgid_index", 0), dgid=grh["dgid"],
                          flow_label=grh.get("flow_label", 0), tclass=grh.get("tclass", 0),
                          hop_limit=grh.get("hop_limit", 64))
        self.mem.write(self.ah_base + 32 * ahn, S_AH.to_bytes(S_AH.pack(**fields)))
        await self.command(P.CmdCreateAh, ahn, 0)

    def reg_mr(self, length, pd=1, rights=0xF, page_2m=False, scatter=True, pt_offset=0):
        """Register a region: key entry and page table written by software. A page table may start
        pt_offset bytes into its 64 B line, behind the addresses of other pages."""
        shift = 21 if page_2m else 12
        page = 1 << shift
        offset = self.rng.randrange(0, 64) * 64 + (self.rng.randrange(0, 8) if not page_2m else 0)
        va = self.next_va + offset
        self.next_va += ((offset + length) // (1 << 21) + 2) << 21
        npages = (offset + length + page - 1) // page + 1
        phys = [self.data.take(page, page) for _ in range(npages)]
        if scatter and not page_2m:
            self.rng.shuffle(phys)
        index = self.next_key_index
        self.next_key_index += 1
        key_byte = self.rng.randrange(1, 256)
        key = (index << 8) | key_byte
        # room for the translation cache to read the line after the last entry
        pt = self.rings.take(8 * npages + 128 + pt_offset, 64)
        if pt_offset:
            others = [self.data.take(page, page) for _ in range(pt_offset // 8)]
            self.mem.write(pt, b"".join(a.to_bytes(8, "little") for a in others))
            pt += pt_offset
        self.mem.write(pt, b"".join(a.to_bytes(8, "little") for a in phys))
        entry = S_KEY.pack(key_byte=key_byte, pd=pd, state=1, rights=rights, page_2m=int(page_2m),
                           base_va=va, length=length, pt_addr=pt)
        self.mem.write(self.key_base + 64 * index, S_KEY.to_bytes(entry))
        mr = Mr(key, va, length, pd, rights, shift, phys, self)
        self.mrs.append(mr)
        self.mr_by_key[key] = mr
        return mr

    async def dereg_mr(self, mr):
        await self.command(P.CmdDeregMr, mr.key)

    async def create_qp(self, qpn, svc, cq, rcq=None, mtu=5, pd=1, sq_log=6, rq_log=6, srq=None, ahn=0,
                        remote_qpn=0, psn=0, epsn=0, qkey=0, pkey_index=0, min_rnr_timer=1,
                        retry=7, rnr_retry=7, timeout=14, sig_all=False, max_rd_atomic=4, state=RTS, stale=None):
        """stale gives values, by bank, for fields of the block that CREATE_QP must not take."""
        rcq = rcq or cq
        sq_base = self.rings.take(128 << sq_log, 4096)
        rq_base = self.rings.take(32 << rq_log, 4096)
        common = dict(state=RESET, svc=svc, mtu=mtu, pkey_index=pkey_index, remote_qpn=remote_qpn, ahn=ahn,
                      pd=pd, rq_base=rq_base >> 5, rq_log_size=rq_log, recv_cqn=rcq.cqn, send_cqn=cq.cqn,
                      srqn=srq.srqn if srq else 0, use_srq=int(srq is not None), sig_all=int(sig_all),
                      min_rnr_timer=min_rnr_timer)
        req = dict(sq_base=sq_base >> 7, sq_log_size=sq_log, next_psn=psn, una_psn=psn, max_rd_atomic=max_rd_atomic,
                   retry_init=retry, rnr_retry_init=rnr_retry, timeout=timeout)
        resp = dict(epsn=epsn, qkey=qkey)
        for bank, values in (stale or {}).items():
            dict(common=common, req=req, resp=resp)[bank].update(values)
        word = S_MODIFY.pack(mask=(1 << 256) - 1, common=common, req=req, resp=resp)
        self.mem.write(self.param, S_MODIFY.to_bytes(word))
        await self.command(P.CmdCreateQp, qpn, self.param)
        qp = Qp(qpn, svc, mtu, pd, sq_base, sq_log, rq_base, rq_log, cq, rcq, srq, sig_all=sig_all, ledger_psn=psn)
        self.qps[qpn] = qp
        self.qp_creates += 1
        self.qp_common = getattr(self, "qp_common", {})
        self.qp_common[qpn] = common
        for st in (INIT, RTR, RTS):
            if st > state:
                break
            await self.modify_qp(qp, st)
        return qp

    async def modify_qp(self, qp, state, expect=P.CmdStOk, **common_updates):
        """MODIFY_QP with a mask over the common bank: the state, plus any named fields."""
        common = dict(self.qp_common[qp.qpn])
        common.update(common_updates, state=state)
        mask = 0
        for name in ["state", *common_updates]:
            pos, width, _ = S_COMMON.fields[name]
            mask |= ((1 << width) - 1) << pos
        word = S_MODIFY.pack(mask=mask, common=S_COMMON.pack(**common))
        self.mem.write(self.param, S_MODIFY.to_bytes(word))
        status = await self.command(P.CmdModifyQp, qp.qpn, self.param, expect=expect)
        if status == P.CmdStOk:
            self.qp_common[qp.qpn] = common
        return status

    # ---------------------------------------------------------------- posting
    def post_send(self, qp, op, data=b"", mr=None, offset=0, signaled=True, inline=False, imm=0,
                  raddr=0, rkey=0, solicited=False, ud=None, length=None, swap_add=0, compare=0, fence=False):
        """Write one send WQE into the ring. The doorbell is separate."""
        length = len(data) if length is None else length
        idx = qp.sq_pi
        slot = idx & ((1 << qp.sq_log) - 1)
        assert ((qp.sq_pi - qp.sq_ci) & 0xFFFF) < (1 << qp.sq_log), f"{self.name}: SQ of QP {qp.qpn} full"
        fields = dict(opcode=op, length=length, signaled=int(signaled), solicited=int(solicited),
                      inline_data=int(inline), imm_inv=imm, raddr=raddr, rkey=rkey, swap_add=swap_add,
                      compare=compare, fence=int(fence))
        if not inline and length:
            mr.write(offset, data)
            fields.update(lkey=mr.key, laddr=mr.va + offset)
        if ud is not None:
            fields.update(ud_ahn=ud[0], ud_remote_qpn=ud[1], ud_qkey=ud[2])
        inline_bytes = bytes(data[:64]).ljust(64, b"\0") if inline else bytes(64)
        self.mem.write(qp.sq_base + 128 * slot, S_SWQE.to_bytes(S_SWQE.pack(**fields)) + inline_bytes)
        rec = SendRecord(idx, op, length, bytes(data), signaled or qp.sig_all, imm, raddr, rkey, solicited, ud)
        self._enter(qp, idx, op, length, data, mr, offset, inline, raddr, rkey, swap_add, compare, imm)
        qp.posted[idx] = rec
        qp.sq_pi = (idx + 1) & 0xFFFF
        return rec

    def _enter(self, qp, idx, op, length, data, mr, offset, inline, raddr, rkey, swap_add, compare, imm):
        mtu = 1 << (qp.mtu + 7)
        if op == W_LOCAL_INV:
            span = 0
        elif op in (W_CMP_SWAP, W_FETCH_ADD):
            span = 1
        else:
            span = max(1, -(-length // mtu))
        if inline:
            content = bytes(data[:length])
        elif length and op not in (W_READ, W_CMP_SWAP, W_FETCH_ADD):
            content = mr.read(offset, length)
        else:
            content = b""
        qp.ledger.append(LedgerEntry(idx, op, length, qp.ledger_psn, qp.ledger_seq, span, mtu, content, raddr, rkey,
                                     swap_add, compare, imm, mr, offset))
        qp.ledger_psn = (qp.ledger_psn + span) & 0xFFFFFF
        qp.ledger_seq += span
        if op in (W_READ, W_CMP_SWAP, W_FETCH_ADD) and mr is not None:
            self.allow_write(mr, offset, length if op == W_READ else 8, sink=True)
        target = self.peer.mr_by_key.get(rkey) if self.peer is not None else None
        if target is not None and op in (W_WRITE, W_WRITE_IMM, W_CMP_SWAP, W_FETCH_ADD):
            self.peer.allow_write(target, raddr - target.va, 8 if op != W_WRITE and op != W_WRITE_IMM else length)

    def rewrite_entry(self, qp, idx, **changes):
        """A test changed fields of a posted send WQE in host memory."""
        entry = next(e for e in reversed(qp.ledger) if e.idx == idx)
        for name in ("raddr", "rkey", "swap_add", "compare"):
            if name in changes:
                setattr(entry, name, changes[name])
        if {"lkey", "laddr"} & set(changes) and entry.data:
            # the payload now comes from wherever the new fields point, which is not checked
            entry.data = None

    def allow_write(self, mr, offset, length, sink=False):
        """The engine may place data at [offset, offset + length) of mr.

        Pages and windows are kept by virtual address, because tests hand out views of one region
        (the same key and pages, another base VA) for many WQEs."""
        size = 1 << mr.page_shift
        first_page_va = mr.va >> mr.page_shift << mr.page_shift
        if sink:
            for index, page in enumerate(mr.pages):
                self.sink_pages[page] = (mr.key, first_page_va + index * size, size)
        if length:
            self.write_windows.setdefault(mr.key, []).append((mr.va + offset, mr.va + offset + length))

    def sink_write_problem(self, addr, length):
        """Where an engine write lands in a region of READ or atomic buffers outside every window
        the engine may write, a description of it."""
        found = self.sink_pages.get(addr & ~0xFFF) or self.sink_pages.get(addr & ~0x1FFFFF)
        if found is None:
            return None
        key, page_va, size = found
        page = addr & ~(size - 1)
        if self.sink_pages.get(page) is not found:
            return None
        start = page_va + addr - page
        end = start + length
        for lo, hi in sorted(self.write_windows.get(key, [])):
            if lo <= start < hi:
                start = hi
            if start >= end:
                return None
        base = self.mr_by_key[key].va if key in self.mr_by_key else page_va
        windows = ", ".join(f"[{lo - base}, {hi - base})" for lo, hi in self.write_windows.get(key, [])[-4:])
        return (f"engine wrote {length} B at byte {end - length - base} of region {key:#x} (VA {end - length:#x}), "
                f"outside its READ and atomic buffers and every other window it may write (last windows "
                f"{windows or 'none'})")

    def cqe_written(self, addr, data, now):
        """Engine write to host memory: every send CQE in it retires its WQE and the earlier ones."""
        for cq in self.cqs.values():
            if not cq.base <= addr < cq.base + 32 * cq.size:
                continue
            for at in range(-(-addr // 32) * 32, addr + len(data) - 31, 32):
                raw = bytes(data[at - addr:at - addr + 32])
                cqe = S_CQE.unpack(S_CQE.from_bytes(raw))
                qp = self.qps.get(cqe["qpn"])
                if cqe["is_recv"] or qp is None:
                    continue
                for j in range(qp.ledger_done, len(qp.ledger)):
                    if qp.ledger[j].idx == cqe["wqe_idx"]:
                        for entry in qp.ledger[qp.ledger_done:j + 1]:
                            entry.retired_ns, entry.retired_by = now, cqe["wqe_idx"]
                        qp.ledger_done = j + 1
                        break
            return

    async def ring_sq(self, qp):
        await self.dev.reg_write(P.RegSqDoorbell, qp.qpn | (qp.sq_pi << 16))

    def post_recv(self, qp, mr, offset, length):
        target = qp.srq if qp.srq is not None else qp
        idx = target.pi if qp.srq is not None else qp.rq_pi
        log = target.log_size if qp.srq is not None else qp.rq_log
        base = target.base if qp.srq is not None else qp.rq_base
        wqe = S_RWQE.pack(laddr=mr.va + offset, lkey=mr.key, length=length)
        self.allow_write(mr, offset, length)
        self.mem.write(base + 32 * (idx & ((1 << log) - 1)), S_RWQE.to_bytes(wqe))
        rec = RecvRecord(idx, mr, offset, length)
        if qp.srq is not None:
            qp.srq.posted[idx] = rec
            qp.srq.pi = (idx + 1) & 0xFFFF
        else:
            qp.recv_posted[idx] = rec
            qp.rq_pi = (idx + 1) & 0xFFFF
        return rec

    async def ring_rq(self, qp):
        if qp.srq is not None:
            await self.dev.reg_write(P.RegSrqDoorbell, qp.srq.srqn | (qp.srq.pi << 16))
        else:
            await self.dev.reg_write(P.RegRqDoorbell, qp.qpn | (qp.rq_pi << 16))

    # ---------------------------------------------------------------- polling
    def peek_cqe(self, cq):
        slot = cq.ci & (cq.size - 1)
        raw = bytes(self.mem.read(cq.base + 32 * slot, 32))
        fields = S_CQE.unpack(S_CQE.from_bytes(raw))
        expected_owner = 0 if (cq.ci >> cq.log_size) & 1 else 1
        return fields if fields["owner"] == expected_owner else None

    async def poll_cq(self, cq, count=1, timeout_ns=200_000.0, interval_cycles=16):
        """Wait for count CQEs by their owner bits; return them and move the consumer index."""
        out = []
        start = self.sim.now()
        while len(out) < count:
            cqe = self.peek_cqe(cq)
            if cqe is None:
                if self.sim.now() - start > timeout_ns:
                    break
                await self.sim.cycles(interval_cycles)
                continue
            out.append(cqe)
            cq.polled.append(cqe)
            cq.ci = (cq.ci + 1) & 0xFFFF
            if len(out) % 8 == 0 or len(out) == count:
                await self.dev.reg_write(P.RegCqDoorbell, cq.cqn | (cq.ci << 16))
        if out:
            await self.dev.reg_write(P.RegCqDoorbell, cq.cqn | (cq.ci << 16))
        return out

    async def counter(self, name):
        return await self.dev.reg_read(P.RegCounterBase + 4 * P.enums["counter_e"][name])

    async def counters(self):
        return [await self.dev.reg_read(P.RegCounterBase + 4 * i) for i in range(P.NumCounters)]

