"""Top-level tests of failed host accesses met under load: ring entries, event and MSI writes, UC
payload reads and placement writes."""

from env.events import EventQueue, ReadMonitor, WriteMonitor, check_event_writes, event_keys
from env.scenarios import SEND, WRITE, MTU_CODES, _cq_ranges, _events_match, _events_setup, requests_of
from env.scen_defects import aligned_source, expect_error, phys
from env.scen_load import _completion_event, _expect_bits, _expect_counts
from env.scen_qp import DRAIN_NS, cqes_of, fail_host, forget
from model import packet as pk
from model.endpoint import ERR, INIT, RTS, SQE, SVC_RC, SVC_UC, S_CQE
from model.events import EV_QP_FATAL, REG_MSI_DATA
from model.pkgdefs import PKG_DEFS as P

ST_LOC_QP_OP, ST_LOC_PROT, ST_FLUSH = 2, 4, 5
CQE_RECV = 0x80
EV_DEFER_RING_ERROR = 0x06
EV_DEFER_READ_RING_ERROR = 0x07
CAUSE_HOST_BUS = 10
STATUS_OK, STATUS_BAD_OBJECT, STATUS_BAD_STATE = 0x02, 0x11, 0x12
REG_CMD_RESULT = 0x514
# WQEs flushed by each QP that keeps the completion unit busy, at least 12 us at one CQE a cycle
FILLER_WQES = 4096


# ------------------------------------------------------------------ helpers
class RingTap:
    """Watches the engine's writes of deferred send ring entries at one side's host, and can fail
    the next entry write, or the next read of the line that a given QP's entry is written to."""

    def __init__(self, env, side, build):
        self.driver = env.sides[side].driver
        self.base = self.driver.defer_send_base
        self.entries = build.get("MAX_QPS", 65536)
        self.host = env.sides[side].host
        self.writes = []  # (index, QPN) of every entry write, failed ones included
        self.failed_writes = []
        self.failed_reads = []
        self.failed_at = None  # simulation time of the last failure
        self.sim = env.sim
        self.fail_write = False
        self.read_qpn = None  # fail the next read of the line that this QP's entry goes to
        self.read_line = None
        ram = env.sides[side].ram_write
        self._write = ram._write
        ram._write = self._tap_write
        self._read_fails = self.host.read_fails
        self.host.read_fails = self._tap_read

    def index(self, address):
        return (address - self.base) // 4

    def inside(self, address, length):
        return address < self.base + 4 * self.entries and self.base < address + length

    async def _tap_write(self, address, data):
        if self.inside(address, len(data)):
            entry = (self.index(address), int.from_bytes(bytes(data[:2]), "little"))
            self.writes.append(entry)
            if self.fail_write:
                self.fail_write = False
                self.failed_writes.append(entry)
                self.failed_at = self.sim.now()
                self.host.note_write(address, data)
                raise OSError(f"deferred ring write at {address:#x} failed")
            if self.read_qpn is not None and entry[1] == self.read_qpn:
                self.read_qpn = None
                self.read_line = address & ~63
        await self._write(address, data)

    def _tap_read(self, address, length):
        if self.read_line is not None and address < self.read_line + 64 and self.read_line < address + length:
            self.failed_reads.append(self.read_line)
            self.failed_at = self.sim.now()
            self.read_line = None
            return True
        return self._read_fails(address, length)

    def qpn_at(self, index):
        raw = self.driver.mem.read(self.base + 4 * (index % self.entries), 4)
        return int.from_bytes(bytes(raw), "little") & 0xFFFF


async def query_qp(driver, qpn):
    """State and flush_owed of a QP, by QUERY_QP."""
    await driver.command(P.CmdQueryQp, qpn)
    result = await driver.dev.reg_read(REG_CMD_RESULT)
    return result & 7, (result >> 3) & 1


async def idle_qps(env, side, first_qpn, count, wqes, first_cqn):
    """QPs left in INIT whose SQ doorbells record wqes WQEs each, so that a move to ERR flushes
    them all. The flush reads no WQE, so the ring stays empty."""
    driver = env.sides[side].driver
    log = max(6, (wqes - 1).bit_length() + 1)
    qps = []
    for k in range(count):
        cq = await driver.create_cq(first_cqn + k, log)
        qp = await driver.create_qp(first_qpn + k, SVC_RC, cq, sq_log=min(log, 15), state=INIT)
        qp.sq_pi = wqes
        await driver.ring_sq(qp)
        qps.append(qp)
    return qps


def ring_cqes(driver, cq):
    """The CQEs of the first pass over a CQ ring, read from host memory, polled or not."""
    got = []
    for slot in range(cq.size):
        cqe = S_CQE.unpack(S_CQE.from_bytes(bytes(driver.mem.read(cq.base + 32 * slot, 32))))
        if not cqe["owner"]:
            break
        got.append((cqe["qpn"], cqe["wqe_idx"], cqe["status"], cqe["byte_len"]))
    return got


def check_flushed_ring(env, side, qp, wqes, label):
    """The send CQ of a QP that flushed wqes posted WQEs and wrote nothing else: one flush-error CQE
    per WQE in ring order, read from the CQ ring itself."""
    driver = env.sides[side].driver
    cq = qp.cq
    got = []
    for slot in range(cq.size):
        cqe = S_CQE.unpack(S_CQE.from_bytes(bytes(driver.mem.read(cq.base + 32 * slot, 32))))
        if not cqe["owner"]:
            break
        got.append(cqe)
    bad = [(k, c["wqe_idx"], c["status"]) for k, c in enumerate(got)
           if (c["wqe_idx"], c["status"], c["qpn"], c["is_recv"], c["opcode"], c["byte_len"])
           != (k, ST_FLUSH, qp.qpn, 0, 0, 0)]
    if len(got) != wqes or bad:
        env.problems.add(f"{label}: QP {qp.qpn} wrote {len(got)} send CQEs for {wqes} flushed WQEs, first bad "
                         f"(slot, index, status) {bad[:3]}")


async def idle_flushes_done(env, side, qps, wqes, limit_ns=60_000.0):
    """Wait until the last flush-error CQE of every idle QP is in its CQ ring."""
    driver = env.sides[side].driver

    def done():
        return all(bytes(driver.mem.read(qp.cq.base + 32 * (wqes - 1) + 31, 1))[0] & 0x80 for qp in qps)

    await wait_for(env, done, limit_ns, 1_000.0)


def check_flush_cqes(env, label, cqes, qpn, indices, recv=False):
    """Flush-error CQEs that name their WQE only, in queue order."""
    got = [(c["wqe_idx"], c["status"], c["opcode"], c["byte_len"], c["is_recv"]) for c in cqes]
    opcode = CQE_RECV if recv else 0
    want = [(i, ST_FLUSH, opcode, 0, int(recv)) for i in indices]
    if got != want or any(c["qpn"] != qpn for c in cqes):
        env.problems.add(f"{label}: QP {qpn} CQEs (index, status, opcode, byte_len, is_recv) {got}, expected {want}")


async def engine_state(env, side):
    """STATUS, HOST_ERRORS and EVENT_DROPS, for the text of a failure."""
    driver = env.sides[side].driver
    status = await driver.dev.reg_read(P.RegStatus)
    return (f"STATUS {status:#x}, HOST_ERRORS {await driver.counter('CntHostErrors')}, "
            f"EVENT_DROPS {await driver.counter('CntEventDrops')}")


def ring_traffic(tap, reads, writes, since):
    """Reads and writes of the deferred send ring from since on, as (time, kind, ring index)."""
    top = tap.base + 4 * tap.entries
    out = [(round(b["ar"]), "read", (b["addr"] - tap.base) // 4) for b in reads.bursts
           if b["ar"] >= since and tap.base <= b["addr"] < top]
    out += [(round(w["aw"]), "write" if not w["resp"] else "write failed", (w["addr"] - tap.base) // 4)
            for w in writes.writes if w["aw"] >= since and tap.base <= w["addr"] < top]
    return sorted(out)


async def wait_for(env, predicate, limit_ns, step_ns=500.0):
    start = env.sim.now()
    while not predicate():
        if env.sim.now() - start > limit_ns:
            return False
        await env.sim.sleep(step_ns)
    return True


def ring_events(queue):
    return [e for e in queue.poll() if e.event_type in (EV_DEFER_RING_ERROR, EV_DEFER_READ_RING_ERROR)]


async def go_to_err(env, side, qps):
    driver = env.sides[side].driver
    for qp in qps:
        await driver.modify_qp(qp, ERR)


# ------------------------------------------------------------ deferred send ring
async def defer_ring_host_errors(env, build, fillers=3, wqes=5):
    """Three idle QPs at B flush 4,096 WQEs each on MODIFY_QP to ERR, which keeps the completion
    unit's note queue and note register taken, so a fourth QP moved to ERR right behind them owes
    its flush and is appended to the deferred send ring. The host fails that entry's write: the
    engine raises DEFER_RING_ERROR with the entry's index and cause 10 and appends the QP again
    itself, and its flush-error CQEs follow. The same case is run again with the read of the
    entry failing: the event names the index, the QP keeps owing its flush until software reads
    the QPN at that index and issues REQUEUE_QP, and then its CQEs follow. HOST_ERRORS counts one
    per failure, and REQUEUE_QP of a QPN at or above QP_LIMIT ends with status 0x11."""
    limit = 2048
    await env.setup(qp_limit=limit)
    queues, monitors = await _events_setup(env, "B")
    queue = queues["B"]
    tap = RingTap(env, "B", build)
    reads = ReadMonitor(env, "B")
    waits = {}
    driver = env.b
    phases = (("write", 600), ("read", 620))
    for kind, first in phases:
        label = f"failed ring {kind}"
        since = env.sim.now()
        busy = await idle_qps(env, "B", first, fillers, FILLER_WQES, first)
        target = (await idle_qps(env, "B", first + fillers, 1, wqes, first + fillers))[0]
        before = len(tap.writes)
        if kind == "write":
            tap.fail_write = True
        else:
            tap.read_qpn = target.qpn
        await go_to_err(env, "B", busy + [target])
        state, owed = await query_qp(driver, target.qpn)
        if (state, owed) != (ERR, 1):
            env.problems.add(f"{label}: QP {target.qpn} right after its move to ERR has state {state} and "
                             f"flush_owed {owed}, expected 6 and 1, so the case never reached the ring")

        events = []

        def ring_error_seen():
            events.extend(ring_events(queue))
            return bool(events)

        if not await wait_for(env, ring_error_seen, 300_000.0):
            env.problems.add(f"{label}: no DEFER_RING_ERROR within 300 us ({await engine_state(env, 'B')}, ring "
                             f"(ns, access, index) {ring_traffic(tap, reads, monitors['B'], since)})")
        elif tap.failed_at is not None:
            waits[f"ring_error_after_{kind}_us"] = (env.sim.now() - tap.failed_at) / 1000
        await queue.consume()
        got = [(e.event_type, e.number, e.cause) for e in events]
        if kind == "write":
            # the failed write names its own index
            expected = [(EV_DEFER_RING_ERROR, index, CAUSE_HOST_BUS) for index, _ in tap.failed_writes[-1:]]
            if got != expected or len(tap.failed_writes) != 1:
                env.problems.add(f"{label}: ring events {got}, expected {expected} for the failed write")
        else:
            # the failed read names an entry of the line read, written in this phase
            line = [index for index, _ in tap.writes[before:]
                    if tap.failed_reads and (tap.base + 4 * index) & ~63 == tap.failed_reads[-1]]
            if not tap.failed_reads:
                env.problems.add(f"{label}: the engine never read the line of QP {target.qpn}'s entry, written at "
                                 f"index {[i for i, q in tap.writes[before:] if q == target.qpn]}, events {got} "
                                 f"({await engine_state(env, 'B')}, ring (ns, access, index) "
                                 f"{ring_traffic(tap, reads, monitors['B'], since)})")
            elif len(got) != 1 or got[0][0] != EV_DEFER_RING_ERROR or got[0][1] not in line \
                    or got[0][2] != CAUSE_HOST_BUS:
                env.problems.add(f"{label}: ring events {got}, expected one DEFER_RING_ERROR with cause 10 "
                                 f"naming one of the entries {line} of the failed line")

        if kind == "read" and got:
            # software reads the QPN at the index that the event names and queues it again
            lost = tap.qpn_at(got[0][1])
            await env.sim.sleep(20_000.0)
            if lost == target.qpn:
                early = await driver.poll_cq(target.cq, 1, timeout_ns=0.0)
                if early:
                    env.problems.add(f"{label}: QP {lost} wrote flush CQEs before it was queued again")
                state, owed = await query_qp(driver, lost)
                if (state, owed) != (ERR, 1):
                    env.problems.add(f"{label}: QP {lost} of the lost entry has state {state} and flush_owed "
                                     f"{owed}, expected 6 and 1")
            await driver.command(P.CmdRequeueQp, lost)
        await driver.poll_cq(target.cq, wqes - len(target.cq.polled), timeout_ns=100_000.0)
        check_flush_cqes(env, label, target.cq.polled, target.qpn, range(wqes))
        state, owed = await query_qp(driver, target.qpn)
        if (state, owed) != (ERR, 0):
            env.problems.add(f"{label}: QP {target.qpn} after its CQEs has state {state} and flush_owed {owed}")
        await idle_flushes_done(env, "B", busy, FILLER_WQES)
        for qp in busy:
            check_flushed_ring(env, "B", qp, FILLER_WQES, label)
        forget(env, "B", [qp.qpn for qp in busy + [target]], [qp.cq.cqn for qp in busy + [target]])

    for qpn in (limit, limit + 7):
        status = await driver.command(P.CmdRequeueQp, qpn, expect=None)
        if status != STATUS_BAD_OBJECT:
            env.problems.add(f"REQUEUE_QP of QPN {qpn} with QP_LIMIT {limit} ended with {status:#x}, expected 0x11")
    await expect_host_errors(env, "B", 2)
    check_event_writes(env, monitors["B"], queue, _cq_ranges(driver))
    # time from each failure to its DEFER_RING_ERROR entry, within the 500 ns polling step
    env.result = dict(ring_writes=len(tap.writes), **waits)
    await env.finish()


async def expect_host_errors(env, side, count):
    got = await env.sides[side].driver.counter("CntHostErrors")
    if got != count:
        env.problems.add(f"{side} HOST_ERRORS = {got}, expected {count}")


# ------------------------------------------------------------ placement write
async def placement_error_owed_flush(env, build, cut=4, fillers=3, behind=3, packets=24):
    """Three idle QPs at B flush 4,096 WQEs each on MODIFY_QP to ERR, and right behind them A sends
    a 24-packet SEND on each of four QPs whose first placement write at B fails. Each of B's QPs
    goes to ERR with QP_FATAL cause 10 long before its last packet, while the note register is
    taken, so its flush is owed. The receive WQE that the SEND claimed completes with status 4 and
    byte_len 0, and the three receive WQEs behind it with status 5, in RQ order."""
    mtu = 1024
    await env.setup()
    queues, _ = await _events_setup(env, "B")
    tap = RingTap(env, "B", build)
    busy = await idle_qps(env, "B", 660, fillers, FILLER_WQES, 660)
    pairs, failed = [], []
    for k in range(cut):
        qa, qb = await env.connect(SVC_RC, 670 + 2 * k, 671 + 2 * k, mtu=MTU_CODES[mtu], cqn_a=670 + k,
                                   cqn_b=680 + k, timeout=14)
        buffer, offset = aligned_source(env.b, packets * mtu)
        env.b.post_recv(qb, buffer, offset, packets * mtu)
        for _ in range(behind):
            env.b.post_recv(qb, env.b.reg_mr(256), 0, 256)
        failed += phys(buffer, offset, mtu)
        env.post_message("A", qa, SEND, packets * mtu, post_recv=False)
        env.memory_exempt.setdefault("B", []).extend(buffer.pieces(0, buffer.length))
        env.wire["BA"].loose_acks.add(qa.qpn)
        pairs.append((qa, qb))
    fail_host(env, "B", writes=failed)
    for _, qb in pairs:
        await env.b.ring_rq(qb)

    await go_to_err(env, "B", busy)
    for qa, _ in pairs:
        await env.a.ring_sq(qa)
    # the owed flushes are handed over behind the idle QPs' 12,288 flush CQEs, and the interface
    # gives no rate for those, so the wait covers them and the time taken is reported
    since = env.sim.now()
    for qa, qb in pairs:
        await env.b.poll_cq(qb.rcq, 1 + behind, timeout_ns=500_000.0)
    cut_done_us = (env.sim.now() - since) / 1000
    await env.sim.sleep(5_000.0)
    missing = [qb.qpn for _, qb in pairs if len(cqes_of(qb.rcq, qb.qpn, True)) < 1 + behind]
    if missing:
        owes = [(qp.qpn, *await query_qp(env.b, qp.qpn)) for qp in busy] + \
            [(qpn, *await query_qp(env.b, qpn)) for qpn in missing]
        rings = {qb.qpn: ring_cqes(env.b, qb.rcq) for _, qb in pairs if qb.qpn in missing}
        env.problems.add(f"receive CQEs missing for QPs {missing} ({await engine_state(env, 'B')}, (QPN, state, "
                         f"flush_owed) {owes}, deferred ring writes (index, QPN) {tap.writes}, written to "
                         f"their CQ rings (QPN, index, status, byte_len) {rings})")
    for qa, qb in pairs:
        got = cqes_of(qb.rcq, qb.qpn, True)
        head = [(c["wqe_idx"], c["status"], c["byte_len"]) for c in got[:1]]
        if head != [(0, ST_LOC_PROT, 0)] or got[0]["opcode"] != CQE_RECV:
            env.problems.add(f"QP {qb.qpn}: claimed receive WQE completed as (index, status, byte_len) {head}, "
                             "expected (0, 4, 0)")
        check_flush_cqes(env, f"QP {qb.qpn} behind the cut SEND", got[1:], qb.qpn, range(1, 1 + behind), recv=True)
    # the model moves each QP only at the message's last packet, which the engine drops, so the
    # entries are judged against the interface alone
    expected = sorted((EV_QP_FATAL, qb.qpn, CAUSE_HOST_BUS) for _, qb in pairs)
    got = sorted(event_keys(queues["B"].poll()))
    if got != expected:
        env.problems.add(f"failed placement writes: B event entries {got}, expected {expected}")
    owed = sorted({qpn for _, qpn in tap.writes} & {qb.qpn for _, qb in pairs})
    if not owed:
        env.problems.add(f"no flush of the cut QPs went through the deferred send ring (ring writes {tap.writes}), "
                         "so the case did not meet a taken note register")
    env.result = dict(owed_flushes=len(owed), cut_cqes_after_us=round(cut_done_us, 1))
    await idle_flushes_done(env, "B", busy, FILLER_WQES)
    for qp in busy:
        check_flushed_ring(env, "B", qp, FILLER_WQES, "idle QPs beside the cut SENDs")
    await expect_host_errors(env, "B", cut)
    forget(env, "A", [qa.qpn for qa, _ in pairs], [qa.cq.cqn for qa, _ in pairs])
    forget(env, "B", [qp.qpn for qp in busy] + [qb.qpn for _, qb in pairs],
           [qp.cq.cqn for qp in busy] + [qb.rcq.cqn for _, qb in pairs])
    # the engine drops the packets behind the cut, where the model, which moves the QP at the last
    # packet, still takes them
    env.counter_groups.append(("CntRxPackets", "CntDropQpState"))
    await env.drain(timeout_ns=DRAIN_NS)
    await env.finish()


# ------------------------------------------------------------ UC payload reads
async def uc_read_errors_beyond_four(env, build, qps=6, packets=6):
    """Six UC QPs at A each send a six-packet SEND whose first packet's payload read fails, all at
    once. Each such WQE completes with status 2, never 0, each QP goes to SQE with no event, HOST_ERRORS counts
    one per failed read, and B drops each spoiled packet for its ICRC. A WRITE posted in SQE is
    flushed by its doorbell, and after SQE to RTS a SEND on each QP completes with status 0."""
    mtu = 1024
    await env.setup()
    queues, _ = await _events_setup(env, "A")
    pairs, reads = [], []
    for k in range(qps):
        qa, qb = await env.connect(SVC_UC, 700 + 2 * k, 701 + 2 * k, mtu=MTU_CODES[mtu], cqn_a=700 + k, cqn_b=710)
        source, offset = aligned_source(env.a, packets * mtu)
        reads += phys(source, offset, mtu)
        rec = env.post_message("A", qa, SEND, packets * mtu, src_mr=source, src_offset=offset)
        expect_error(env, rec, ST_LOC_QP_OP, qpn=qa.qpn)
        env.wire["AB"].spoiled_qps.add(qb.qpn)
        env.wire["AB"].loose_qps.add(qb.qpn)
        # whether the SEND after SQE to RTS reuses the failed message's PSNs is not specified
        env.wire["AB"].psn_free_qps.add(qb.qpn)
        pairs.append((qa, qb))
    fail_host(env, "A", reads=reads)
    for qa, qb in pairs:
        await env.b.ring_rq(qb)
    for qa, _ in pairs:
        await env.a.ring_sq(qa)
    await env.drain(timeout_ns=DRAIN_NS)
    # the failed packet is sent, and those after it only until the QP has moved to SQE
    for qa, _ in pairs:
        sent = {e.packet.psn for e in requests_of(env, qa)}
        if qa.start_psn not in sent:
            env.problems.add(f"QP {qa.qpn} did not send the spoiled first packet of its failed SEND")
    for qa, _ in pairs:
        state, _ = await query_qp(env.a, qa.qpn)
        if state != SQE:
            env.problems.add(f"QP {qa.qpn} is in state {state} after its failed SEND, expected SQE (5)")
    _events_match(env, queues["A"], [], "UC QPs to SQE")
    await expect_host_errors(env, "A", qps)

    for qa, _ in pairs:
        flushed = env.post_message("A", qa, WRITE, 128)
        flushed.expect_status = ST_FLUSH
        flushed.may_be_lost = True
        await env.a.ring_sq(qa)
    await env.drain(timeout_ns=DRAIN_NS)
    for qa, _ in pairs:
        for _ in range(40):
            status = await env.a.modify_qp(qa, RTS, expect=None)
            if status != STATUS_BAD_STATE:
                break
            await env.sim.sleep(1_000.0)
        if status != STATUS_OK:
            env.problems.add(f"QP {qa.qpn}: SQE to RTS ended with {status:#x}")
        env.post_message("A", qa, SEND, 1500)
        await env.ring("A", qa)
    await env.drain(timeout_ns=DRAIN_NS)
    await env.finish()


# ------------------------------------------------------------ event queue and MSI writes
async def msi_and_entry_errors(env, build, msi_failures=3):
    """Event queue 2 of B takes COMPLETION events of an armed CQ. Its MSI writes fail three times
    in a row: every entry is still written, an MSI is issued after each, each failure counts in
    HOST_ERRORS, and MSI_ERR is set and stays set after the host recovers, when the next MSI lands
    with the new MSI_DATA. An entry write of the same queue then fails: EQ_ERR is set as well, the
    next two events write no entry and no MSI and count in EVENT_DROPS, and queue 3 beside it goes
    on. Clearing EQ_EN clears both flags, and with EQ_CI at 0 and EQ_EN set again the queue starts
    over at entry 0."""
    await env.setup()
    q2 = EventQueue(env, "B", 4, msi=True, eqn=2)
    q3 = EventQueue(env, "B", 4, msi=True, eqn=3)
    for queue in (q2, q3):
        await queue.start()
    monitor = WriteMonitor(env, "B")
    env.sides["B"].host.watched += [(q.msi_addr, q.msi_addr + 4) for q in (q2, q3)]
    env.sides["B"].host.watched += [(q.base, q.base + (16 << q.log_size)) for q in (q2, q3)]
    await env.b.create_cq(74, 6, eqn=2)
    await env.b.create_cq(75, 6, eqn=3)
    qa2, _ = await env.connect(SVC_RC, 720, 721, mtu=MTU_CODES[1024], cqn_b=74)
    qa3, _ = await env.connect(SVC_RC, 722, 723, mtu=MTU_CODES[1024], cqn_b=75)
    ok2, ok3 = [(0x00, 74, 0)], [(0x00, 75, 0)]
    line = q2.msi_addr & ~0x3F

    def msis():
        return len(monitor.within([(line, line + 64)]))

    # failing MSIs
    fail_host(env, "B", writes=[(q2.msi_addr, q2.msi_addr + 4)])
    for k in range(msi_failures):
        issued = msis()
        await _completion_event(env, q2, qa2, 74, f"MSI failure {k}", ok2)
        if msis() != issued + 1:
            env.problems.add(f"MSI failure {k}: {msis() - issued} MSIs issued for one entry, expected 1")
        await _expect_bits(env, q2, f"after MSI failure {k}", False, True)
    await _expect_counts(env, "after the failed MSIs", CntHostErrors=msi_failures, CntEventDrops=0)
    _heal(env, "B", (q2.msi_addr, q2.msi_addr + 4))
    q2.msi_data ^= 0x3300
    await env.b.dev.reg_write(q2.reg(REG_MSI_DATA), q2.msi_data)
    await _completion_event(env, q2, qa2, 74, "MSI after the host recovered", ok2)
    got = int.from_bytes(bytes(env.b.mem.read(q2.msi_addr, 4)), "little")
    if got != q2.msi_data:
        env.problems.add(f"the MSI after the failed ones wrote {got:#x}, expected {q2.msi_data:#x}")
    await _expect_bits(env, q2, "MSI_ERR stays set", False, True)

    # a failed entry on the same queue
    slot = q2.base + 16 * (q2.ci & ((1 << q2.log_size) - 1))
    fail_host(env, "B", writes=[(slot, slot + 16)])
    await _completion_event(env, q2, qa2, 74, "entry write fails", [])
    await _expect_bits(env, q2, "after the failed entry", True, True)
    issued = msis()
    for k in range(2):
        await _completion_event(env, q2, qa2, 74, f"queue 2 in error, event {k}", [])
        await _completion_event(env, q3, qa3, 75, f"queue 3 beside it, event {k}", ok3)
    if msis() != issued:
        env.problems.add(f"{msis() - issued} MSIs of queue 2 issued for dropped events")
    await _expect_counts(env, "queue 2 in error", CntHostErrors=msi_failures + 1, CntEventDrops=2)
    await _expect_bits(env, q3, "queue 3 beside queue 2 in error", False, False)

    await q2.control(False, True)
    await _expect_bits(env, q2, "after EQ_EN = 0", False, False)
    _heal(env, "B", (slot, slot + 16))
    await q2.start()
    await _completion_event(env, q2, qa2, 74, "queue 2 enabled again", ok2)
    await _expect_bits(env, q2, "queue 2 running again", False, False)
    check_event_writes(env, monitor, q3, _cq_ranges(env.b))
    await env.finish()


def _heal(env, side, span):
    env.sides[side].model.write_errors.remove(span)
    env.sides[side].host.write_errors.remove(span)


# ------------------------------------------------------------ deferred request ring
class RequestRingTap:
    """Fails the next entry write of the read responder's deferred request ring at one side's
    host, or the first read of the next entry written, and keeps the slot of each. on_failed_write
    is called as a write fails."""

    def __init__(self, env, side):
        driver = env.sides[side].driver
        self.base = driver.defer_read_base
        self.end = self.base + (128 << 10)
        self.host = env.sides[side].host
        self.fail_write = False
        self.fail_read = False
        self.read_entry = None
        self.failed_write_slots = []
        self.failed_read_slots = []
        self.on_failed_write = None
        ram = env.sides[side].ram_write
        self._write = ram._write
        ram._write = self._tap_write
        self._read_fails = self.host.read_fails
        self.host.read_fails = self._tap_read

    def slot(self, address):
        return (address - self.base) // 128

    async def _tap_write(self, address, data):
        if self.base <= address < self.end:
            if self.fail_write:
                self.fail_write = False
                self.failed_write_slots.append(self.slot(address))
                if self.on_failed_write is not None:
                    self.on_failed_write()
                raise OSError(f"deferred request ring write at {address:#x} failed")
            if self.fail_read:
                self.fail_read = False
                self.read_entry = address & ~127
        await self._write(address, data)

    def _tap_read(self, address, length):
        entry = self.read_entry
        if entry is not None and address < entry + 128 and entry < address + length:
            self.read_entry = None
            self.failed_read_slots.append(self.slot(entry))
            return True
        return self._read_fails(address, length)


async def _held_ninth_qp(env, holders, ninth, reads=4, length=32 << 10):
    """With B's link held, a 32 KB READ of each of eight QPs takes the read responder's eight QP
    header entries, so the first READ of a ninth QP waits inside the responder and the ninth QP's
    later READs are written to the deferred request ring."""
    from env.scen_read import _hold_responses, _ring_all, post_read

    for qa in holders:
        post_read(env, "A", qa, length)
    recs = [post_read(env, "A", ninth, length) for _ in range(reads)]
    started = await _hold_responses(env)
    await _ring_all(env, holders, len(env.intent.messages[("A", holders[0].qpn)]))
    await _ring_all(env, [ninth], reads)
    return started, recs


async def rd_ring_host_errors(env, build, reads=4):
    """The read responder's deferred request ring meets a failed write and a failed read. Eight
    QPs take the responder's header entries with READs whose responses wait behind B's held link,
    and a ninth QP's READs follow, so its later READs are written to the ring. The host fails the
    first entry write: the ninth QP goes to ERR with QP_FATAL cause 10 and no response to the READ
    in that entry is ever sent. Then the case runs again with another ninth QP, and the host fails
    the first read of the first entry written: DEFER_READ_RING_ERROR (0x07) is written to event
    queue 0 with the entry's slot and cause 10, no QP_FATAL follows because the entry held a new
    READ, and the requester sends that READ again, so every READ of the QP completes with its data.
    HOST_ERRORS at B counts the two failures, and every other QP's READs complete."""
    from env.scen_read import HOLD_NS, finish

    await env.setup()
    queues, _ = await _events_setup(env, "B")
    queue = queues["B"]
    tap = RequestRingTap(env, "B")
    holders = []
    for k in range(8):
        qa, _ = await env.connect(SVC_RC, 740 + k, 760 + k, mtu=MTU_CODES[1024], cqn_a=92, cqn_b=93)
        holders.append(qa)
    lost, _ = await env.connect(SVC_RC, 750, 751, mtu=MTU_CODES[1024], cqn_a=94, cqn_b=95, max_rd_atomic=8)
    again, _ = await env.connect(SVC_RC, 752, 753, mtu=MTU_CODES[1024], cqn_a=96, cqn_b=97, max_rd_atomic=8,
                                 timeout=5)

    # a failed entry write. B's model sorts every request at once and has no ring, so the test
    # moves the QP there itself, as the interface specifies for a failed entry write.
    model = env.sides["B"].model
    tap.on_failed_write = lambda: model.qp_fatal(model.qps[lost.peer], CAUSE_HOST_BUS)
    tap.fail_write = True
    started, recs = await _held_ninth_qp(env, holders, lost, reads)
    forget(env, "A", (lost.qpn,), (94,))
    await wait_for(env, lambda: env.sim.now() - (started or 0.0) > HOLD_NS + 5_000.0, HOLD_NS + 10_000.0)
    await env.drain(timeout_ns=200_000.0)
    if not tap.failed_write_slots:
        env.problems.add("no entry of the deferred request ring was written, so the case never reached the ring")
    got = event_keys(queue.poll())
    await queue.consume()
    if got != [(EV_QP_FATAL, lost.peer, CAUSE_HOST_BUS)]:
        env.problems.add(f"failed request ring write: B event entries {got}, expected "
                         f"{[(EV_QP_FATAL, lost.peer, CAUSE_HOST_BUS)]}")
    state, _ = await query_qp(env.b, lost.peer)
    if state != ERR:
        env.problems.add(f"failed request ring write: QP {lost.peer} is in state {state}, expected ERR (6)")
    answered = {e.packet.psn for e in env.events if e.direction == "BA" and e.packet is not None
                and e.packet.dest_qp == lost.qpn and e.action != "inject"}
    # the second READ, the first one written to the ring, has PSNs 32 to 63 from the start
    span = {(lost.start_psn + k) & 0xFFFFFF for k in range(32, 64)}
    if answered & span:
        env.problems.add(f"the READ of the entry whose write failed was answered at PSNs {sorted(answered & span)}")
    forget(env, "B", (lost.peer,), (95,))
    await expect_host_errors(env, "B", 1)

    # a failed entry read
    tap.fail_read = True
    started, recs = await _held_ninth_qp(env, holders, again, reads)
    await env.drain(timeout_ns=300_000.0)
    got = event_keys(queue.poll())
    await queue.consume()
    expected = [(EV_DEFER_READ_RING_ERROR, slot, CAUSE_HOST_BUS) for slot in tap.failed_read_slots]
    if not tap.failed_read_slots:
        env.problems.add("no entry of the deferred request ring was read back in the second case")
    elif got != expected:
        env.problems.add(f"failed request ring read: B event entries {got}, expected {expected}")
    resent = [e for e in requests_of(env, again) if e.packet.op == pk.READ_REQUEST]
    if len(resent) <= reads:
        env.problems.add(f"{len(resent)} READ requests of QP {again.qpn} left A, so the dropped READ was never "
                         "sent again")
    state, _ = await query_qp(env.b, again.peer)
    if state != RTS:
        env.problems.add(f"failed request ring read: QP {again.peer} is in state {state}, expected RTS (3)")
    await expect_host_errors(env, "B", 2)
    await finish(env)


SCENARIOS_HOSTERR = {
    "defer_ring_host_errors": (defer_ring_host_errors, {}),
    "placement_error_owed_flush": (placement_error_owed_flush, {}),
    "uc_read_errors_beyond_four": (uc_read_errors_beyond_four, {}),
    "msi_and_entry_errors": (msi_and_entry_errors, {}),
    "rd_ring_host_errors": (rd_ring_host_errors, {}),
}
