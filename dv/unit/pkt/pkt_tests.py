"""Loopback tests: jobs into cps_txb, its link output into cps_rxp, with
Python models of the landing buffer, the context peek and the consumers."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

import ib_ref
from ib_ref import Job

# Counter indices (counter register order)
CNT = {
    "RxPackets": 0, "TxPackets": 1, "DropIcrc": 2, "DropLinkBad": 3, "DropHeader": 4,
    "DropDlid": 5, "DropDgid": 6, "DropPkey": 7, "DropQkey": 8, "DropQpState": 9,
    "DropOpcode": 10, "DropDestQp": 11, "DropUnsupported": 13,
    "AckQueueFull": 14, "StaleJobs": 19,
}
NUM_COUNTERS = 21

QPS_RESET, QPS_RTR, QPS_RTS = 0, 2, 3
SVC_OF_TRANSPORT = {0: 0, 1: 1, 3: 2}
RD_LATENCY = 2

LID = 0x1230
LMC = 2
QP_LIMIT = 4096
FULL_PKEYS = [0x8000 | (0x100 + i) for i in range(12)]
LIMITED_A = 12
LIMITED_B = 13
FULL_OF_LIMITED = 14
PKEY_TABLE = FULL_PKEYS + [0x0ABC, 0x0ABC, 0x8ABC, 0xFFFF]
GID_TABLE = [(0xFE80 << 112) | (0x5A5A_0000 + i) for i in range(16)]


def words(values, width):
    out = 0
    for index, value in enumerate(values):
        out |= value << (index * width)
    return out


class Bench:
    """All models, driven on the falling edge and sampled in ReadOnly."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.rd_pops = 0
        self.jobs_to_push = deque()
        self.push_current = None
        self.ack_in_flight = 0
        # landing buffer
        self.landed = 0
        self.land_at = {}
        self.tickets = {}
        self.free_tickets = deque(range(128))
        self.pay_rd_log = []
        self.pay_stream = deque()
        self.pay_delay = 0
        self.pay_rd_ready_p = 0.8
        # context
        self.qps = {}
        self.ctx_pending = deque()
        self.ctx_busy = False
        self.peeks = 0
        # link
        self.stall_p = 0.0
        self.link_beats = []
        self.link_packets = []
        self.in_packet = False
        self.gap_errors = 0
        self.expected = {}
        # consumers
        self.desc_ready_p = 0.7
        self.consumers = {"rsp": Consumer("rsp", self), "rqc": Consumer("rqc", self)}
        self.descs = []
        # counters
        self.txb_cnt = [0] * NUM_COUNTERS
        self.rxp_cnt = [0] * NUM_COUNTERS
        self.arm_corrupt = False
        self.arm_bad = False
        self.cpl_reports = []
        self.cpl_log = []
        self.err_reports = []
        self.notes = deque()
        self.note_at = {}
        self.rd_first = {}
        self.start_at = None
        self.link_starts = []
        self.hold_frees = False
        self.rx_stalled_cycles = 0

    # ---------------------------------------------------------------- setup
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start())
        dut.rst_n.value = 0
        for name in ("push_ack", "push_retx", "push_rd", "push_req", "dbc_note_valid",
                     "rqc_note_valid", "sch_note_valid", "pay_rd_ready", "pay_beat_valid", "link_stall",
                     "corrupt_arm", "bad_arm", "ctx_req_ready", "ctx_rsp_valid",
                     "rsp_desc_ready", "rqc_desc_ready", "rsp_rd_valid", "rqc_rd_valid",
                     "rsp_free_valid", "rqc_free_valid", "pay_beat_error", "job_cpl_valid"):
            getattr(dut, name).value = 0
        dut.landed.value = 0
        dut.cfg_lid.value = LID
        dut.cfg_lmc.value = LMC
        dut.cfg_qp_limit.value = QP_LIMIT
        dut.pkey_table.value = words(PKEY_TABLE, 16)
        dut.gid_table.value = words(GID_TABLE, 128)
        self.drive_job(Job())
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.run_task = cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()

    async def wait_until(self, condition, limit):
        for _ in range(limit):
            if condition():
                return
            await FallingEdge(self.dut.clk)
        assert condition(), "condition not reached in time"

    # ----------------------------------------------------------------- jobs
    def new_ticket(self, job):
        job.ticket = self.free_tickets.popleft()
        self.rd_first.pop(job.ticket, None)
        lines = (job.pay_offset + len(job.payload) + 63) // 64
        junk = bytes(self.rng.getrandbits(8) for _ in range(lines * 64))
        job.host_lines = (junk[:job.pay_offset] + job.payload
                          + junk[job.pay_offset + len(job.payload):])
        self.tickets[job.ticket] = job

    def drive_job(self, job):
        dut = self.dut
        for name in ("qpn", "epoch", "dlid", "src_path_bits", "sl", "sgid_index", "dgid",
                     "flow_label", "tclass", "hop_limit", "opcode", "se", "pkey_index",
                     "dest_qp", "ack_req", "psn", "reth_va", "reth_rkey", "reth_len",
                     "deth_qkey", "deth_src_qp", "atomic_va", "atomic_rkey", "atomic_swap",
                     "atomic_compare", "aeth_syndrome", "aeth_msn", "atomic_orig", "imm",
                     "ticket", "pay_offset"):
            getattr(dut, "job_" + name).value = getattr(job, name) or 0
        dut.job_grh.value = int(job.grh)
        dut.job_landing.value = int(job.landing)
        dut.job_pay_len.value = len(job.payload)
        dut.job_cpl_valid.value = int(getattr(job, "cpl_valid", False))
        dut.job_cpl_sq_idx.value = getattr(job, "sq_idx", 0)

    def queue_job(self, job, land_delay=0):
        """Queue a job for pushing; its payload lands land_delay cycles after the push
        (None keeps it from landing until land() is called)."""
        job.land_delay = land_delay
        job.ticket = None
        self.jobs_to_push.append(job)
        self.expected[(job.dest_qp, job.psn)] = job

    def land(self, job):
        self.land_at[job.ticket] = self.cycle

    # --------------------------------------------------------------- drive
    def drive(self):
        dut = self.dut
        rng = self.rng
        # jobs
        dut.push_ack.value = 0
        dut.push_retx.value = 0
        dut.push_rd.value = 0
        dut.push_req.value = 0
        if self.push_current is None and self.jobs_to_push:
            job = self.jobs_to_push[0]
            needs_ticket = job.landing and job.payload and job.ticket is None
            if (job.queue != "ack" or self.ack_in_flight < 4) and \
                    (not needs_ticket or self.free_tickets):
                if needs_ticket:
                    self.new_ticket(job)
                self.push_current = self.jobs_to_push.popleft()
                self.drive_job(self.push_current)
        if self.push_current is not None:
            getattr(dut, "push_" + self.push_current.queue).value = 1
        # epoch notes, and retire notes from the scheduler ("sch", with a PSN)
        dut.dbc_note_valid.value = 0
        dut.rqc_note_valid.value = 0
        dut.sch_note_valid.value = 0
        if self.notes or self.cycle in self.note_at:
            source, qpn, value = self.note_at.pop(self.cycle, None) or self.notes.popleft()
            getattr(dut, source + "_note_valid").value = 1
            getattr(dut, source + "_note_qpn").value = qpn
            getattr(dut, source + ("_note_psn" if source == "sch" else "_note_epoch")).value = value
        # landing buffer
        for ticket, at in list(self.land_at.items()):
            if self.cycle >= at:
                self.landed |= 1 << ticket
                del self.land_at[ticket]
        dut.landed.value = self.landed
        dut.pay_rd_ready.value = int(rng.random() < self.pay_rd_ready_p)
        if self.pay_delay > 0:
            self.pay_delay -= 1
        if self.pay_stream and self.pay_delay == 0:
            data, last, error = self.pay_stream[0]
            dut.pay_beat_valid.value = 1
            dut.pay_beat_data.value = data
            dut.pay_beat_last.value = int(last)
            dut.pay_beat_error.value = int(error)
        else:
            dut.pay_beat_valid.value = 0
        # link
        dut.link_stall.value = int(rng.random() < self.stall_p)
        dut.corrupt_arm.value = int(self.arm_corrupt)
        dut.bad_arm.value = int(self.arm_bad)
        self.arm_corrupt = False
        self.arm_bad = False
        # context
        dut.ctx_req_ready.value = int(not self.ctx_busy and rng.random() < 0.7)
        dut.ctx_rsp_valid.value = 0
        if self.ctx_pending and self.ctx_pending[0][0] <= self.cycle:
            _, num = self.ctx_pending.popleft()
            qp = self.qps.get(num, {"state": QPS_RESET, "svc": 0, "pkey_index": 0, "qkey": 0})
            dut.ctx_rsp_valid.value = 1
            dut.ctx_rsp_status.value = 0
            dut.ctx_rsp_state.value = qp["state"]
            dut.ctx_rsp_svc.value = qp["svc"]
            dut.ctx_rsp_pkey_index.value = qp["pkey_index"]
            dut.ctx_rsp_qkey.value = qp["qkey"]
            self.ctx_busy = False
        # consumers
        dut.rsp_desc_ready.value = int(rng.random() < self.desc_ready_p)
        dut.rqc_desc_ready.value = int(rng.random() < self.desc_ready_p)
        for consumer in self.consumers.values():
            consumer.drive()

    # -------------------------------------------------------------- sample
    def sample(self):
        dut = self.dut
        self.rd_pops += int(dut.rd_pop.value)
        # job handshakes
        if self.push_current is not None:
            job = self.push_current
            if job.queue == "ack" or int(getattr(dut, job.queue + "_ready").value):
                if job.queue == "ack":
                    self.ack_in_flight += 1
                if job.landing and job.payload and job.land_delay is not None:
                    self.land_at[job.ticket] = self.cycle + job.land_delay
                job.push_cycle = self.cycle
                self.push_current = None
        # payload reads
        if int(dut.pay_rd_valid.value):
            self.rd_first.setdefault(int(dut.pay_rd_ticket.value), self.cycle)
        if int(dut.pay_rd_valid.value) and int(dut.pay_rd_ready.value):
            ticket = int(dut.pay_rd_ticket.value)
            discard = int(dut.pay_rd_discard.value)
            assert (self.landed >> ticket) & 1, f"read of ticket {ticket} before it landed"
            self.pay_rd_log.append((ticket, discard))
            job = self.tickets.pop(ticket)
            self.landed &= ~(1 << ticket)
            self.free_tickets.append(ticket)
            if not discard:
                lines = job.host_lines
                if not self.pay_stream:
                    self.pay_delay = 3
                for start in range(0, len(lines), 64):
                    self.pay_stream.append((int.from_bytes(lines[start:start + 64], "little"),
                                            start + 64 >= len(lines), getattr(job, "pay_error", False)))
        if self.pay_stream and self.pay_delay == 0 and int(dut.pay_beat_valid.value) \
                and int(dut.pay_beat_ready.value):
            self.pay_stream.popleft()
        # link monitor
        valid = int(dut.tx_tvalid.value)
        if valid and not int(dut.tx_tready.value) and not int(dut.link_stall.value):
            self.rx_stalled_cycles += 1
        if self.in_packet and not valid:
            self.gap_errors += 1
        if valid and not self.in_packet and self.start_at is None:
            self.start_at = self.cycle
        if valid and int(dut.tx_tready.value):
            keep = int(dut.tx_tkeep.value)
            count = bin(keep).count("1")
            assert keep == (1 << count) - 1, "keep not contiguous"
            last = int(dut.tx_tlast.value)
            assert last or count == 64, "short beat inside a packet"
            self.link_beats.append(int(dut.tx_tdata.value).to_bytes(64, "little")[:count])
            self.in_packet = not last
            if last:
                packet = b"".join(self.link_beats)
                self.link_packets.append((packet, int(dut.corrupt_armed.value),
                                          int(dut.bad_armed.value)))
                self.link_beats = []
                self.link_starts.append(self.start_at)
                self.start_at = None
                if packet[8 + (40 if (packet[1] & 3) == 3 else 0)] == 0x11:
                    self.ack_in_flight -= 1
        # context peeks
        if int(dut.ctx_req_valid.value) and int(dut.ctx_req_ready.value):
            assert int(dut.ctx_req_op.value) == 3, "rxp sent a request other than a peek"
            self.ctx_busy = True
            self.peeks += 1
            self.ctx_pending.append((self.cycle + self.rng.randint(1, 4),
                                     int(dut.ctx_req_num.value)))
        # descriptors
        for name in ("rsp", "rqc"):
            if int(getattr(dut, name + "_desc_valid").value) and \
                    int(getattr(dut, name + "_desc_ready").value):
                desc = self.read_desc(name)
                self.descs.append(desc)
                self.consumers[name].take(desc)
        for consumer in self.consumers.values():
            consumer.sample()
        # reports
        if int(dut.txb_cpl_valid.value):
            self.cpl_reports.append(int(dut.txb_cpl_status.value))
            self.cpl_log.append((int(dut.txb_cpl_qpn.value), int(dut.txb_cpl_sq_idx.value),
                                 int(dut.txb_cpl_status.value), int(dut.txb_cpl_early.value)))
        if int(dut.txb_err_valid.value):
            self.err_reports.append(int(dut.txb_err_psn.value))
        # counters
        txb = int(dut.txb_cnt.value)
        rxp = int(dut.rxp_cnt.value)
        for index in range(NUM_COUNTERS):
            self.txb_cnt[index] += (txb >> index) & 1
            self.rxp_cnt[index] += (rxp >> index) & 1

    def read_desc(self, name):
        dut = self.dut
        fields = {"consumer": name, "cycle": self.cycle}
        for key in ("pkt", "word", "pay_off", "pay_len", "qpn", "slid", "sl", "grh", "sgid",
                    "opcode", "se", "pad_cnt", "pkey", "dest_qp", "ack_req", "psn", "reth",
                    "deth", "atomic_eth", "aeth", "atomic_orig", "imm", "pkey_index"):
            fields[key] = int(getattr(dut, "desc_" + key).value)
        return fields


class Consumer:
    """Takes descriptors, reads their payload through the ring read port and
    frees them, out of order now and then."""

    def __init__(self, name, bench):
        self.name = name
        self.bench = bench
        self.queue = deque()
        self.reads = deque()
        self.inflight = deque()
        self.current = None
        self.done = []
        self.to_free = []
        self.free_now = None

    def take(self, desc):
        self.queue.append(desc)

    def drive(self):
        dut = self.bench.dut
        rng = self.bench.rng
        if self.current is None and self.queue:
            desc = self.queue.popleft()
            span = desc["pay_off"] + desc["pay_len"]
            count = (span + 63) // 64 if desc["pay_len"] else 0
            self.current = {"desc": desc, "data": [], "words": count}
            self.reads = deque((desc["word"] + i) % 256 for i in range(count))
        valid = bool(self.reads) and rng.random() < 0.8
        getattr(dut, self.name + "_rd_valid").value = int(valid)
        if valid:
            getattr(dut, self.name + "_rd_word").value = self.reads[0]
        self.free_now = None
        if self.to_free and not self.bench.hold_frees and rng.random() < 0.5:
            self.free_now = self.to_free.pop(rng.randrange(len(self.to_free)))
        getattr(dut, self.name + "_free_valid").value = int(self.free_now is not None)
        if self.free_now is not None:
            getattr(dut, self.name + "_free_pkt").value = self.free_now

    def sample(self):
        dut = self.bench.dut
        cycle = self.bench.cycle
        while self.inflight and self.inflight[0] == cycle:
            self.inflight.popleft()
            self.current["data"].append(int(getattr(dut, self.name + "_rd_data").value))
        if int(getattr(dut, self.name + "_rd_valid").value) and \
                int(getattr(dut, self.name + "_rd_ready").value):
            self.reads.popleft()
            self.inflight.append(cycle + RD_LATENCY)
        if self.current is not None and not self.reads and not self.inflight \
                and len(self.current["data"]) == self.current["words"]:
            desc = self.current["desc"]
            blob = b"".join(word.to_bytes(64, "little") for word in self.current["data"])
            desc["payload"] = blob[desc["pay_off"]:desc["pay_off"] + desc["pay_len"]]
            self.done.append(desc)
            self.to_free.append(desc["pkt"])
            self.current = None


# ---------------------------------------------------------------------------
# Expected results
# ---------------------------------------------------------------------------

def random_job(rng, psn, opcode=None, pay_len=None, grh=None):
    opcode = rng.choice(ib_ref.ALL_OPCODES) if opcode is None else opcode
    job = Job()
    job.opcode = opcode
    job.psn = psn
    job.qpn = rng.randrange(1 << 16)
    job.epoch = rng.randrange(256)
    job.dest_qp = rng.randrange(2, QP_LIMIT)
    job.dlid = LID | rng.randrange(1 << LMC)
    job.src_path_bits = rng.randrange(128)
    job.sl = rng.randrange(16)
    job.grh = rng.random() < 0.5 if grh is None else grh
    job.sgid_index = rng.randrange(16)
    job.dgid = rng.choice(GID_TABLE)
    job.flow_label = rng.randrange(1 << 20)
    job.tclass = rng.randrange(256)
    job.hop_limit = rng.randrange(256)
    job.se = rng.randrange(2)
    job.pkey_index = rng.randrange(len(FULL_PKEYS))
    job.ack_req = rng.randrange(2)
    job.reth_va = rng.getrandbits(64)
    job.reth_rkey = rng.getrandbits(32)
    job.reth_len = rng.getrandbits(32)
    job.deth_qkey = rng.getrandbits(32)
    job.deth_src_qp = rng.getrandbits(24)
    job.atomic_va = rng.getrandbits(64)
    job.atomic_rkey = rng.getrandbits(32)
    job.atomic_swap = rng.getrandbits(64)
    job.atomic_compare = rng.getrandbits(64)
    job.aeth_syndrome = rng.choice([0x1F, 0x00, 0x60, 0x61, 0x20 | rng.randrange(32)])
    job.aeth_msn = rng.getrandbits(24)
    job.atomic_orig = rng.getrandbits(64)
    job.imm = rng.getrandbits(32)
    if ib_ref.has_payload(opcode):
        if pay_len is None:
            choice = rng.random()
            if choice < 0.15:
                pay_len = rng.randrange(0, 5)
            elif choice < 0.75:
                pay_len = rng.randrange(0, 300)
            else:
                pay_len = rng.randrange(300, 4097)
        job.payload = bytes(rng.getrandbits(8) for _ in range(pay_len))
        job.pay_offset = rng.randrange(64)
        job.landing = bool(job.payload) or rng.random() < 0.3
    if opcode & 0x1F == 0x11 and ib_ref.transport(opcode) == 0:
        # The responder sends ACKs with SE and AckReq clear
        job.queue = "ack"
        job.se = 0
        job.ack_req = 0
    elif ib_ref.is_response(opcode):
        job.queue = "rd"
    else:
        job.queue = "retx" if rng.random() < 0.1 else "req"
    return job


def context_for(job, **overrides):
    ctx = {"state": QPS_RTS, "svc": SVC_OF_TRANSPORT[ib_ref.transport(job.opcode)],
           "pkey_index": job.pkey_index, "qkey": job.deth_qkey}
    ctx.update(overrides)
    return ctx


def check_desc(bench, desc, job):
    """A dispatched descriptor against the job that made it."""
    mask = (1 << LMC) - 1
    code = job.opcode & 0x1F
    ud = ib_ref.transport(job.opcode) == 3
    hdr_len = ib_ref.header_length(job)
    assert desc["consumer"] == ("rqc" if ib_ref.is_response(job.opcode) else "rsp")
    assert desc["pay_len"] == len(job.payload)
    assert desc["pay_off"] == hdr_len % 64
    assert desc["qpn"] == job.dest_qp & 0xFFFF
    assert desc["slid"] == LID | (job.src_path_bits & mask)
    assert desc["sl"] == job.sl
    assert desc["grh"] == int(job.grh)
    assert desc["sgid"] == (GID_TABLE[job.sgid_index] if job.grh else 0)
    assert desc["opcode"] == job.opcode
    assert desc["se"] == job.se
    assert desc["pad_cnt"] == (4 - len(job.payload) % 4) % 4
    assert desc["pkey"] == PKEY_TABLE[job.pkey_index]
    assert desc["dest_qp"] == job.dest_qp
    assert desc["ack_req"] == job.ack_req
    assert desc["psn"] == job.psn
    reth = (job.reth_va << 64) | (job.reth_rkey << 32) | job.reth_len
    assert desc["reth"] == (reth if not ud and code in ib_ref.RETH_CODES else 0)
    assert desc["deth"] == ((job.deth_qkey << 32) | job.deth_src_qp if ud else 0)
    aeth = (job.aeth_syndrome << 24) | job.aeth_msn
    assert desc["aeth"] == (aeth if not ud and code in ib_ref.AETH_CODES else 0)
    assert desc["atomic_orig"] == (job.atomic_orig if not ud and code == 0x12 else 0)
    imm_present = (ud and code == 0x05) or (not ud and (code in ib_ref.IMM_CODES
                                                         or code in ib_ref.IETH_CODES))
    assert desc["imm"] == (job.imm if imm_present else 0)
    atomic_eth = ((job.atomic_va << 160) | (job.atomic_rkey << 128) | (job.atomic_swap << 64)
                  | job.atomic_compare)
    assert desc["atomic_eth"] == (atomic_eth if not ud and code in (0x13, 0x14) else 0)
    assert desc["pkey_index"] == bench.qps[job.dest_qp]["pkey_index"]
    assert desc["payload"] == job.payload, f"payload of psn {job.psn}"


def packet_key(packet):
    """(DestQP, PSN) of a link packet."""
    bth = 8 + (40 if (packet[1] & 3) == 3 else 0)
    return (int.from_bytes(packet[bth + 5:bth + 8], "big"),
            int.from_bytes(packet[bth + 9:bth + 12], "big"))


def check_link(bench):
    """Every link packet against its hand-built bytes."""
    for packet, _, _ in bench.link_packets:
        if len(packet) < 20:
            raise AssertionError("runt packet on the link")
        dest_qp, psn = packet_key(packet)
        job = bench.expected[(dest_qp, psn)]
        want = ib_ref.build_packet(job, LID, LMC, PKEY_TABLE, GID_TABLE)
        assert packet == want, f"link packet psn {psn} opcode {job.opcode:#x} differs"


async def watchdog(dut, cycles):
    await ClockCycles(dut.clk, cycles)
    assert False, f"watchdog expired after {cycles} cycles"


# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------

@cocotb.test()
async def random_loopback(dut):
    """Random jobs of every opcode, with and without GRH, payloads of 0 to
    4096 bytes: link bytes, descriptors, payload and counters."""
    cocotb.start_soon(watchdog(dut, 60000))
    bench = Bench(dut, seed=11)
    await bench.start()
    rng = bench.rng
    jobs = []
    psn = 100
    # every opcode with and without GRH, each pad count among the payload ones
    for opcode in ib_ref.ALL_OPCODES:
        for grh in (False, True):
            pay_len = None
            if ib_ref.has_payload(opcode):
                pay_len = rng.randrange(0, 200) * 4 + (psn % 4)
            jobs.append(random_job(rng, psn, opcode=opcode, pay_len=pay_len, grh=grh))
            psn += 1
    for pay_len in (0, 1, 2, 3, 4, 4093, 4094, 4095, 4096):
        jobs.append(random_job(rng, psn, opcode=0x04, pay_len=pay_len))
        psn += 1
    # last beats that hold only the ICRC, and packets that end on a beat
    for pay_len, grh in ((41, False), (105, False), (40, False), (4, True), (0, True), (64, True)):
        jobs.append(random_job(rng, psn, opcode=0x04, pay_len=pay_len, grh=grh))
        psn += 1
    for _ in range(60):
        jobs.append(random_job(rng, psn))
        psn += 1
    rng.shuffle(jobs)
    dest_qps = rng.sample(range(2, QP_LIMIT), len(jobs))
    for job, dest_qp in zip(jobs, dest_qps):
        job.dest_qp = dest_qp
        bench.qps[job.dest_qp] = context_for(job)
        bench.queue_job(job, land_delay=rng.choice([0, 0, 5, 40]))

    bench.stall_p = 0.2
    await bench.wait_until(lambda: len(bench.link_packets) == len(jobs)
                           and not bench.consumers["rsp"].queue
                           and not bench.consumers["rqc"].queue
                           and bench.consumers["rsp"].current is None
                           and bench.consumers["rqc"].current is None, 50000)
    await ClockCycles(dut.clk, 200)

    assert bench.gap_errors == 0, "gap inside a link packet"
    check_link(bench)
    by_key = {(d["dest_qp"], d["psn"]): d for d in bench.consumers["rsp"].done
              + bench.consumers["rqc"].done}
    passing = jobs
    for job in passing:
        assert (job.dest_qp, job.psn) in by_key, f"no descriptor for psn {job.psn}"
        check_desc(bench, by_key[(job.dest_qp, job.psn)], job)
    assert len(by_key) == len(passing)
    assert bench.txb_cnt[CNT["TxPackets"]] == len(jobs)
    assert bench.rxp_cnt[CNT["RxPackets"]] == len(passing)
    for name, index in CNT.items():
        if name.startswith("Drop"):
            assert bench.rxp_cnt[index] == 0, f"unexpected {name}"
    # every payload read was a real read, and each ticket read once
    assert sorted(t for t, d in bench.pay_rd_log if not d) == sorted(
        j.ticket for j in jobs if j.landing and j.payload)
    # the descriptor order follows the link order
    link_order = [packet_key(p) for p, _, _ in bench.link_packets]
    desc_order = [(d["dest_qp"], d["psn"]) for d in bench.descs]
    assert desc_order == link_order, "dispatch out of link order"
    # every packet freed, in any order, gave its slot and words back
    assert not bench.consumers["rsp"].to_free and not bench.consumers["rqc"].to_free
    assert int(dut.u_rxp.u_in.used_slots_q.value) == 0, "slots not reclaimed"
    assert int(dut.u_rxp.u_in.used_words_q.value) == 0, "ring words not reclaimed"


def rx_total(bench):
    names = [n for n in CNT if n.startswith("Drop")] + ["RxPackets"]
    return sum(bench.rxp_cnt[CNT[n]] for n in names)


async def send_one(bench, job, ctx=None, corrupt=False, bad=False):
    """Send one job alone and return the receive counters that moved."""
    bench.qps[job.dest_qp] = ctx if ctx is not None else context_for(job)
    before = list(bench.rxp_cnt)
    total = rx_total(bench)
    packets = len(bench.link_packets)
    bench.arm_corrupt = corrupt
    bench.arm_bad = bad
    await FallingEdge(bench.dut.clk)
    await FallingEdge(bench.dut.clk)
    bench.queue_job(job)
    await bench.wait_until(lambda: rx_total(bench) == total + 1
                           and len(bench.link_packets) == packets + 1, 3000)
    await ClockCycles(bench.dut.clk, 5)
    return [name for name, index in CNT.items() if bench.rxp_cnt[index] != before[index]]


@cocotb.test()
async def receive_drops(dut):
    """Each drop reason on its own, and the packets that must still pass."""
    cocotb.start_soon(watchdog(dut, 40000))
    bench = Bench(dut, seed=23)
    await bench.start()
    rng = bench.rng
    psn = iter(range(1000, 2000))
    qpn = iter(range(100, 4000))

    def job(opcode=0x04, pay_len=64, **fields):
        made = random_job(rng, next(psn), opcode=opcode, pay_len=pay_len)
        made.dest_qp = next(qpn)
        made.queue = "ack" if made.queue == "ack" else ("rd" if made.queue == "rd" else "req")
        for key, value in fields.items():
            setattr(made, key, value)
        return made

    async def expect(reason, made, **kwargs):
        moved = await send_one(bench, made, **kwargs)
        assert moved == [reason], f"psn {made.psn}: expected {reason}, counters moved {moved}"

    # Good packets of each kind first
    await expect("RxPackets", job())
    await expect("RxPackets", job(opcode=0x11, pay_len=None))
    await expect("RxPackets", job(opcode=0x64, grh=True))

    await expect("DropIcrc", job(), corrupt=True)
    await expect("DropIcrc", job(grh=True, pay_len=1000), corrupt=True)
    await expect("DropLinkBad", job(pay_len=300), bad=True)
    await expect("DropDlid", job(dlid=LID ^ 0x40))
    await expect("DropDlid", job(dlid=(LID + 4) & 0xFFFF))
    await expect("DropDgid", job(grh=True, dgid=0x1234))
    far = job()
    far.dest_qp = QP_LIMIT + 5
    await expect("DropDestQp", far)

    # P_Key: another key, then two limited members, then limited with full
    wrong = job(pkey_index=1)
    await expect("DropPkey", wrong, ctx=context_for(wrong, pkey_index=2))
    limited = job(pkey_index=LIMITED_A)
    await expect("DropPkey", limited, ctx=context_for(limited, pkey_index=LIMITED_B))
    mixed = job(pkey_index=LIMITED_A)
    await expect("RxPackets", mixed, ctx=context_for(mixed, pkey_index=FULL_OF_LIMITED))

    # Q_Key on UD, and UD with the right key
    ud = job(opcode=0x65, deth_qkey=0x11112222)
    await expect("DropQkey", ud, ctx=context_for(ud, qkey=0x11112223))
    ud_ok = job(opcode=0x65, deth_qkey=0x80000001)
    await expect("RxPackets", ud_ok)

    # QP state and service
    reset = job()
    await expect("DropQpState", reset, ctx=context_for(reset, state=QPS_RESET))
    rtr_req = job()
    await expect("RxPackets", rtr_req, ctx=context_for(rtr_req, state=QPS_RTR))
    rtr_rsp = job(opcode=0x11, pay_len=None)
    await expect("DropQpState", rtr_rsp, ctx=context_for(rtr_rsp, state=QPS_RTR))
    uc_on_rc = job(opcode=0x24)
    await expect("DropOpcode", uc_on_rc, ctx=context_for(uc_on_rc, svc=0))

    # READ and atomic requests pass on RC and are opcode drops on UC
    await expect("RxPackets", job(opcode=0x0C, pay_len=None))
    await expect("RxPackets", job(opcode=0x13, pay_len=None))
    await expect("RxPackets", job(opcode=0x14, pay_len=None))
    await expect("DropOpcode", job(opcode=0x2C, pay_len=None))

    check_link(bench)
    assert bench.gap_errors == 0
    # dropped packets gave their ring space back
    await ClockCycles(dut.clk, 50)
    rxp = dut.u_rxp
    passed = bench.rxp_cnt[CNT["RxPackets"]]
    assert int(rxp.u_in.used_slots_q.value) == 0, "slots not reclaimed"
    assert int(rxp.u_in.used_words_q.value) == 0, "ring words not reclaimed"
    assert len(bench.descs) == passed


@cocotb.test()
async def receive_backpressure(dut):
    """Consumers hold their packets until the ring or the slots run out; the
    parser stalls the link between packets and loses nothing."""
    cocotb.start_soon(watchdog(dut, 60000))
    bench = Bench(dut, seed=31)
    await bench.start()
    rng = bench.rng
    bench.hold_frees = True
    jobs = []
    dest_qps = rng.sample(range(2, QP_LIMIT), 120)
    for index in range(120):
        pay_len = 4096 if index % 10 == 0 else rng.randrange(0, 100)
        made = random_job(rng, 5000 + index, opcode=rng.choice([0x04, 0x0A, 0x24, 0x64]),
                          pay_len=pay_len)
        made.dest_qp = dest_qps[index]
        made.queue = "req"
        jobs.append(made)
        bench.qps[made.dest_qp] = context_for(made)
        bench.queue_job(made)
    await bench.wait_until(lambda: bench.rx_stalled_cycles > 200, 20000)
    stalled_at = len(bench.descs)
    assert stalled_at < len(jobs), "the ring never filled"
    bench.hold_frees = False
    await bench.wait_until(lambda: len(bench.consumers["rsp"].done) == len(jobs), 40000)
    check_link(bench)
    assert bench.gap_errors == 0
    done = {(d["dest_qp"], d["psn"]): d for d in bench.consumers["rsp"].done}
    for made in jobs:
        check_desc(bench, done[(made.dest_qp, made.psn)], made)
    assert bench.rxp_cnt[CNT["RxPackets"]] == len(jobs)


@cocotb.test()
async def transmit_rules(dut):
    """Stale jobs, the retransmission hold and ACK coalescing."""
    cocotb.start_soon(watchdog(dut, 40000))
    bench = Bench(dut, seed=41)
    await bench.start()
    rng = bench.rng
    psn = iter(range(9000, 9999))
    qpn = iter(range(200, 4000))

    def job(opcode=0x04, pay_len=64, queue="req", **fields):
        made = random_job(rng, next(psn), opcode=opcode, pay_len=pay_len)
        made.dest_qp = next(qpn)
        made.queue = queue
        for key, value in fields.items():
            setattr(made, key, value)
        bench.qps[made.dest_qp] = context_for(made)
        return made

    # Stale: a request waits for its payload, an epoch note for its QP comes
    # from each source, and only the matching-epoch job is sent
    stale = job(qpn=77, epoch=5, pay_len=500)
    fresh = job(qpn=78, epoch=9, pay_len=200)
    bench.queue_job(stale, land_delay=None)
    bench.queue_job(fresh, land_delay=None)
    await ClockCycles(dut.clk, 20)
    bench.notes.append(("dbc", 77, 6))
    bench.notes.append(("rqc", 78, 9))
    await ClockCycles(dut.clk, 5)
    bench.land(stale)
    bench.land(fresh)
    await bench.wait_until(lambda: len(bench.link_packets) == 1, 2000)
    await ClockCycles(dut.clk, 50)
    assert len(bench.link_packets) == 1
    assert (stale.ticket, 1) in bench.pay_rd_log, "stale payload not discarded"
    assert (fresh.ticket, 0) in bench.pay_rd_log
    assert bench.txb_cnt[CNT["StaleJobs"]] == 1
    del bench.expected[(stale.dest_qp, stale.psn)]

    # A requester rewind leaves read responses alone, the command unit's note does not
    kept = job(qpn=79, epoch=3, pay_len=300, opcode=0x10, queue="rd")
    gone = job(qpn=80, epoch=3, pay_len=100, opcode=0x10, queue="rd")
    bench.queue_job(kept, land_delay=None)
    bench.queue_job(gone, land_delay=None)
    await ClockCycles(dut.clk, 20)
    bench.notes.append(("rqc", 79, 4))
    bench.notes.append(("dbc", 80, 4))
    await ClockCycles(dut.clk, 5)
    bench.land(kept)
    bench.land(gone)
    await bench.wait_until(lambda: len(bench.link_packets) == 2, 2000)
    await ClockCycles(dut.clk, 50)
    assert len(bench.link_packets) == 2
    assert packet_key(bench.link_packets[1][0]) == (kept.dest_qp, kept.psn)
    assert bench.txb_cnt[CNT["StaleJobs"]] == 2
    assert bench.rd_pops == 2, "a read-response job left its queue without a pop note"
    del bench.expected[(gone.dest_qp, gone.psn)]

    # Retransmission hold: requests wait while a retransmission is queued
    retx = job(queue="retx", pay_len=700)
    bench.queue_job(retx, land_delay=None)
    await ClockCycles(dut.clk, 5)
    held = [job(pay_len=rng.randrange(1, 500)) for _ in range(3)]
    for made in held:
        bench.queue_job(made)
    ack = job(opcode=0x11, pay_len=None, queue="ack")
    bench.queue_job(ack)
    sent = len(bench.link_packets)
    await ClockCycles(dut.clk, 300)
    assert len(bench.link_packets) == sent + 1, "only the ACK may pass a waiting retransmission"
    bench.land(retx)
    await bench.wait_until(lambda: len(bench.link_packets) == sent + 5, 3000)
    order = [packet_key(p)[1] for p, _, _ in bench.link_packets[sent:]]
    assert order[0] == ack.psn and order[1] == retx.psn, f"order {order}"

    # ACK coalescing: a 4 KB request keeps the builder busy while ACKs and a
    # NAK of one QP queue up behind it
    big = [job(pay_len=4096) for _ in range(3)]
    for made in big:
        bench.queue_job(made)
    await bench.wait_until(lambda: not bench.jobs_to_push and bench.push_current is None, 500)
    await ClockCycles(dut.clk, 3)
    syndromes = [0x1F, 0x1F, 0x1F, 0x60, 0x1F, 0x1F, 0x1F]
    acks = []
    for syndrome in syndromes:
        made = job(opcode=0x11, pay_len=None, queue="ack", qpn=555, aeth_syndrome=syndrome)
        acks.append(made)
        bench.expected[(made.dest_qp, made.psn)] = made
        bench.ack_in_flight = 0
        bench.jobs_to_push.append(made)
        made.land_delay = 0
    # a burst of ACKs of other QPs overflows the queue
    others = []
    for _ in range(12):
        made = job(opcode=0x11, pay_len=None, queue="ack")
        others.append(made)
        bench.expected[(made.dest_qp, made.psn)] = made
        made.land_delay = 0
        bench.jobs_to_push.append(made)
    while bench.jobs_to_push or bench.push_current is not None:
        bench.ack_in_flight = 0
        await FallingEdge(dut.clk)
    await ClockCycles(dut.clk, 1500)
    check_link(bench)
    assert bench.gap_errors == 0
    seen = [packet_key(p)[1] for p, _, _ in bench.link_packets]
    qp_acks = [psn for psn in seen if psn in {a.psn for a in acks}]
    assert qp_acks == sorted(qp_acks), "coalesced ACKs out of order"
    assert acks[3].psn in qp_acks, "the NAK was replaced"
    assert acks[-1].psn in qp_acks, "the newest ACK was lost"
    assert len(qp_acks) < len(acks), "no ACK was coalesced"
    other_seen = [psn for psn in seen if psn in {a.psn for a in others}]
    dropped = bench.txb_cnt[CNT["AckQueueFull"]]
    assert dropped > 0, "the ACK queue never filled"
    assert len(other_seen) + dropped == len(others)


@cocotb.test()
async def note_at_pick(dut):
    """An epoch note at each cycle around the pick of a waiting job. The payload is read as a
    discard exactly when the note comes no later than the cycle the job enters the header stage,
    which is the cycle before its payload read is first seen. Every note of the sweep comes before
    the packet's first beat could leave, so no packet is sent."""
    cocotb.start_soon(watchdog(dut, 20000))
    bench = Bench(dut, seed=53)
    await bench.start()
    bench.pay_rd_ready_p = 1.0
    rng = bench.rng
    outcomes = []
    for delay in range(-3, 6):
        made = random_job(rng, 7000 + delay, opcode=0x04, pay_len=100)
        made.dest_qp = 300 + delay
        made.queue = rng.choice(["req", "retx"])
        bench.qps[made.dest_qp] = context_for(made)
        bench.queue_job(made, land_delay=None)
        await bench.wait_until(lambda: getattr(made, "push_cycle", None) is not None, 200)
        # The job is picked as its payload lands
        land_cycle = bench.cycle + 6
        note_cycle = land_cycle + delay
        bench.land_at[made.ticket] = land_cycle
        bench.note_at[note_cycle] = (rng.choice(["dbc", "rqc"]), made.qpn, (made.epoch + 1) % 256)
        await bench.wait_until(lambda: made.ticket not in bench.tickets and not bench.note_at, 500)
        stale = note_cycle < bench.rd_first[made.ticket]
        assert (made.ticket, int(stale)) in bench.pay_rd_log, \
            f"note {delay} cycles after the landing: expected {'a discard' if stale else 'a send'}"
        outcomes.append(stale)
        await ClockCycles(dut.clk, 60)
    assert set(outcomes) == {True, False}, "the sweep did not cross the pick"
    assert not bench.link_packets and not bench.pay_stream
    assert bench.txb_cnt[CNT["StaleJobs"]] == len(outcomes)


@cocotb.test()
async def notes_after_take(dut):
    """A note that hits a packet the builder has already taken drops it whole, with its payload
    drained, when the note comes before the packet's first beat is valid on the link. The payload
    read is a discard only for a job that was stale at its pick, because an offered read stays as
    it is. The sweep moves a retire note, a requester epoch note and a command epoch note from
    before the pick to past the first beat, for a two-beat and a 17-beat packet. A read response
    that has been taken is never dropped. A packet whose payload read waits for the DMA, and one in
    the link FIFO behind a stalled packet, are dropped too, and the packets after it are sent."""
    cocotb.start_soon(watchdog(dut, 60000))
    bench = Bench(dut, seed=61)
    await bench.start()
    bench.pay_rd_ready_p = 1.0
    rng = bench.rng
    psn = iter(range(0x700000, 0x701000))
    qpn = iter(range(500, 4000))
    sources = {"sch": lambda made: made.psn + 1, "rqc": lambda made: (made.epoch + 1) % 256,
               "dbc": lambda made: (made.epoch + 1) % 256}
    dropped = 0

    def job(pay_len, opcode=0x04, queue="retx"):
        made = random_job(rng, next(psn), opcode=opcode, pay_len=pay_len, grh=False)
        made.dest_qp = next(qpn)
        made.qpn = made.dest_qp
        made.queue = queue
        made.landing = True
        made.pay_offset = 8
        bench.qps[made.dest_qp] = context_for(made)
        return made

    async def run(made, source=None, delay=0, hits=True):
        """Land the job's payload six cycles on and put the note delay cycles after that. Returns
        the landing cycle, the note's cycle and the cycle the first beat was valid (None if the
        packet was dropped)."""
        bench.queue_job(made, land_delay=None)
        await bench.wait_until(lambda: getattr(made, "push_cycle", None) is not None, 200)
        land = bench.cycle + 6
        bench.land_at[made.ticket] = land
        note = land + delay
        if source is not None:
            bench.note_at[note] = (source, made.qpn, sources[source](made))
        ticket = made.ticket
        await bench.wait_until(lambda: ticket not in bench.tickets and not bench.note_at, 500)
        await ClockCycles(dut.clk, 120)
        assert not bench.pay_stream, "payload beats left in the stream"
        keys = [packet_key(p) for p, _, _ in bench.link_packets]
        key = (made.dest_qp, made.psn)
        start = bench.link_starts[keys.index(key)] if key in keys else None
        discard = (ticket, 1) in bench.pay_rd_log
        assert discard == (source is not None and hits and note < bench.rd_first[ticket]), \
            f"{source} note {delay} cycles after the landing: read {'a discard' if discard else 'a send'}"
        return land, note, start

    for pay_len in (100, 1000):
        # Reference: the cycles from the landing to the first beat
        land, _, start = await run(job(pay_len))
        offset = start - land
        dut._log.info(f"{pay_len} B: first beat {offset} cycles after the landing")
        for source in sources:
            outcomes = []
            for delay in range(-2, offset + 3):
                made = job(pay_len, queue="retx" if source == "sch" else rng.choice(["req", "retx"]))
                land, note, start = await run(made, source, delay)
                expect_drop = delay < offset
                if start is None:
                    assert expect_drop, f"{pay_len} B, {source} note {delay} cycles after the " \
                        f"landing: dropped, but its first beat was due at {offset}"
                    del bench.expected[(made.dest_qp, made.psn)]
                    dropped += 1
                else:
                    assert not expect_drop, f"{pay_len} B, {source} note {delay} cycles after " \
                        f"the landing: first beat at {start - land}, {land + offset - note} " \
                        f"cycles after the note"
                    assert start - land == offset
                outcomes.append(start is None)
            assert outcomes.count(True) == offset + 2 and outcomes.count(False) == 3

    # A read response is not a request, so no note drops it once it has been taken
    for source in sources:
        made = job(1000, opcode=0x10, queue="rd")
        _, _, start = await run(made, source, 5, hits=False)
        assert start is not None, f"read response dropped after its take by a {source} note"

    # A note while the payload read waits for the DMA leaves the read as offered, and the packet
    # is built with its payload and dropped
    made = job(1000)
    bench.pay_rd_ready_p = 0.0
    bench.queue_job(made, land_delay=None)
    await bench.wait_until(lambda: getattr(made, "push_cycle", None) is not None, 200)
    land = bench.cycle + 6
    bench.land_at[made.ticket] = land
    bench.note_at[land + 3] = ("rqc", made.qpn, (made.epoch + 1) % 256)
    await bench.wait_until(lambda: bench.cycle >= land + 8, 100)
    assert bench.rd_first.get(made.ticket, land + 8) <= land + 1, "the read was not waiting"
    bench.pay_rd_ready_p = 1.0
    await bench.wait_until(lambda: made.ticket not in bench.tickets, 100)
    assert (made.ticket, 0) in bench.pay_rd_log, "the offered read changed"
    await ClockCycles(dut.clk, 120)
    assert (made.dest_qp, made.psn) not in [packet_key(p) for p, _, _ in bench.link_packets]
    assert not bench.pay_stream
    del bench.expected[(made.dest_qp, made.psn)]
    dropped += 1

    # A packet built behind a stalled one waits in the link FIFO and is dropped there. Ten more
    # one-beat packets behind it fill the list of taken packets, which then holds the header stage.
    bench.stall_p = 1.0
    first = job(0)
    first.landing = False
    bench.queue_job(first)
    await bench.wait_until(lambda: bench.start_at is not None, 500)
    held = job(100)
    bench.queue_job(held)
    await bench.wait_until(lambda: held.ticket is not None and held.ticket not in bench.tickets, 500)
    behind = []
    for _ in range(10):
        made = job(0, queue="req")
        made.landing = False
        bench.queue_job(made)
        behind.append(made)
    await bench.wait_until(lambda: not int(dut.u_txb.u_kill.room_o.value), 500)
    await ClockCycles(dut.clk, 20)
    bench.notes.append(("sch", held.qpn, held.psn + 1))
    await ClockCycles(dut.clk, 5)
    bench.stall_p = 0.0
    await bench.wait_until(lambda: (behind[-1].dest_qp, behind[-1].psn) in
                           [packet_key(p) for p, _, _ in bench.link_packets], 1000)
    keys = [packet_key(p) for p, _, _ in bench.link_packets]
    assert (held.dest_qp, held.psn) not in keys, "the packet in the link FIFO was sent"
    for made in [first] + behind:
        assert (made.dest_qp, made.psn) in keys
    del bench.expected[(held.dest_qp, held.psn)]
    dropped += 1

    await ClockCycles(dut.clk, 100)
    check_link(bench)
    assert bench.gap_errors == 0
    assert not bench.pay_stream
    assert bench.txb_cnt[CNT["StaleJobs"]] == dropped
    assert bench.txb_cnt[CNT["TxPackets"]] == len(bench.link_packets)
    assert len(bench.consumers["rsp"].done) + len(bench.consumers["rqc"].done) == len(bench.link_packets)


@cocotb.test()
async def payload_errors(dut):
    """A request whose payload read failed goes out with a bad ICRC, so the parser drops it, and
    is reported: a UC or UD send with its completion at status 2, an RC request by its PSN. A
    clean send reports status 0, and a clean RC request nothing."""
    cocotb.start_soon(watchdog(dut, 40000))
    bench = Bench(dut, seed=57)
    await bench.start()
    rng = bench.rng
    cases = [(0x64, True, True), (0x64, True, False), (0x04, False, True), (0x04, False, False),
             (0x24, True, True)]
    for k, (opcode, cpl, error) in enumerate(cases):
        made = random_job(rng, 4000 + k, opcode=opcode, pay_len=300 + 64 * k, grh=False)
        made.dest_qp = 300 + k
        made.landing = True
        made.cpl_valid = cpl
        made.pay_error = error
        moved = await send_one(bench, made)
        assert moved == (["DropIcrc"] if error else ["RxPackets"]), f"case {k}: counters {moved}"
    assert bench.cpl_reports == [2, 0, 2], f"completion reports {bench.cpl_reports}"
    assert bench.err_reports == [4002], f"failed-read reports {bench.err_reports}"


@cocotb.test()
async def uc_message_errors(dut):
    """A UC packet other than the last whose read failed completes its message at once: the
    completion names the QP and the WQE, has status 2 and early set, and nothing is reported by
    PSN. The message's last packet still posts its own completion with early clear. Failures of
    eight QPs' messages at once each complete this way, and so does each failed packet of one
    message. An RC request is reported by its PSN, and a failed UD send completes with status 2
    and early clear."""
    cocotb.start_soon(watchdog(dut, 120000))
    bench = Bench(dut, seed=59)
    await bench.start()
    rng = bench.rng
    psn = [6000]

    async def send(qpn, sq_idx, opcode, cpl, error):
        made = random_job(rng, psn[0], opcode=opcode, pay_len=256, grh=False)
        psn[0] += 1
        made.qpn = qpn
        made.sq_idx = sq_idx
        made.dest_qp = 400 + qpn % 64
        made.landing = True
        made.cpl_valid = cpl
        made.pay_error = error
        moved = await send_one(bench, made)
        assert moved == (["DropIcrc"] if error else ["RxPackets"]), \
            f"QP {qpn} opcode {opcode:#x}: counters {moved}"
        return made.psn

    # First fails, Middle and Last are clean, then the next message is clean
    await send(77, 5, 0x20, False, True)
    assert bench.cpl_log == [(77, 5, 2, 1)], bench.cpl_log
    await send(77, 5, 0x21, False, False)
    await send(77, 5, 0x22, True, False)
    await send(77, 6, 0x24, True, False)
    assert bench.cpl_log[1:] == [(77, 5, 0, 0), (77, 6, 0, 0)], bench.cpl_log
    assert bench.err_reports == []

    # Two failed packets of one WRITE, and its failed last packet
    bench.cpl_log.clear()
    await send(78, 40, 0x26, False, True)
    await send(78, 40, 0x27, False, True)
    await send(78, 40, 0x28, True, True)
    assert bench.cpl_log == [(78, 40, 2, 1), (78, 40, 2, 1), (78, 40, 2, 0)], bench.cpl_log

    # An RC request is reported by its PSN, a UD send by its completion
    bench.cpl_log.clear()
    rc_psn = await send(79, 3, 0x00, False, True)
    assert bench.err_reports == [rc_psn] and bench.cpl_log == []
    await send(79, 9, 0x64, True, True)
    assert bench.cpl_log == [(79, 9, 2, 0)], bench.cpl_log

    # Messages of eight QPs fail at once, then their last packets go out
    bench.cpl_log.clear()
    qpns = list(range(80, 88))
    for qpn in qpns:
        await send(qpn, qpn * 3, 0x20, False, True)
    for qpn in qpns:
        await send(qpn, qpn * 3, 0x22, True, False)
    assert bench.cpl_log == [(q, q * 3, 2, 1) for q in qpns] + [(q, q * 3, 0, 0) for q in qpns], \
        bench.cpl_log
    assert bench.err_reports == [rc_psn]


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in the middle of traffic empties both units; jobs pushed from
    the first cycle after it are sent and received intact."""
    cocotb.start_soon(watchdog(dut, 40000))
    bench = Bench(dut, seed=53)
    await bench.start()
    rng = bench.rng
    dest_qps = iter(rng.sample(range(2, QP_LIMIT), 80))
    for index in range(30):
        made = random_job(rng, 7000 + index, opcode=0x04, pay_len=rng.randrange(0, 3000))
        made.dest_qp = next(dest_qps)
        made.queue = "req"
        bench.qps[made.dest_qp] = context_for(made)
        bench.queue_job(made)
    bench.stall_p = 0.2
    await bench.wait_until(lambda: bench.in_packet and len(bench.link_packets) > 5, 5000)

    # Reset mid-packet, and let the models start over
    dut.rst_n.value = 0
    for name in ("push_ack", "push_retx", "push_rd", "push_req", "pay_beat_valid",
                 "ctx_rsp_valid", "rsp_rd_valid", "rqc_rd_valid", "rsp_free_valid",
                 "rqc_free_valid"):
        getattr(dut, name).value = 0
    fresh = Bench(dut, seed=54)
    fresh.cycle = bench.cycle
    bench.run_task.cancel()
    await ClockCycles(dut.clk, 3)
    for _ in range(3):
        await ReadOnly()
        assert int(dut.tx_tvalid.value) == 0 and int(dut.req_ready.value) == 0
        assert int(dut.rsp_desc_valid.value) == 0 and int(dut.ctx_req_valid.value) == 0
        await FallingEdge(dut.clk)
    jobs = []
    for index in range(20):
        made = random_job(rng, 8000 + index, opcode=rng.choice([0x04, 0x0A, 0x10]),
                          pay_len=rng.randrange(0, 2000))
        made.dest_qp = next(dest_qps)
        made.queue = "rd" if made.opcode == 0x10 else "req"
        fresh.qps[made.dest_qp] = context_for(made)
        fresh.queue_job(made)
        jobs.append(made)
    fresh.stall_p = 0.2
    dut.rst_n.value = 1
    fresh.run_task = cocotb.start_soon(fresh.run())
    await fresh.wait_until(lambda: len(fresh.consumers["rsp"].done)
                           + len(fresh.consumers["rqc"].done) == len(jobs), 20000)
    check_link(fresh)
    assert fresh.gap_errors == 0
    done = {(d["dest_qp"], d["psn"]): d for d in fresh.consumers["rsp"].done
            + fresh.consumers["rqc"].done}
    for made in jobs:
        check_desc(fresh, done[(made.dest_qp, made.psn)], made)
    assert fresh.txb_cnt[CNT["TxPackets"]] == len(jobs)
    assert fresh.rxp_cnt[CNT["RxPackets"]] == len(jobs)
