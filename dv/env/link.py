"""Link model between the two endpoints: pacing, seeded faults, capture file and tshark check."""

import random
import shutil
import struct
import subprocess
from dataclasses import dataclass, field

from model import packet as pk

LINK_BYTES_PER_NS = 12.5  # 100 Gb/s, 37.5 B per 3 ns cycle
LINK_LATENCY_NS = 30.0

# Pcap link type 197 (ERF) with ERF record type 21, which is how tshark's InfiniBand dissector
# takes raw packets that start at the LRH. Link type 247 is reserved for InfiniBand but this
# tshark maps no dissector to it.
PCAP_LINKTYPE_ERF = 197
ERF_TYPE_INFINIBAND = 21

TSHARK_HEURISTICS = ["smcr_infiniband", "smb_direct_infiniband", "rpcrdma_infiniband", "nvme_rdma",
                     "lnet_ib", "iser_infiniband", "eth_over_ib", "mellanox_eoib", "sdp_infiniband",
                     "fc_infiniband", "drbd_rdma"]


@dataclass
class Faults:
    """Seeded fault rates per direction, and targeted faults by packet predicate."""

    seed: int = 1
    drop: float = 0.0
    corrupt: float = 0.0
    duplicate: float = 0.0
    link_bad: float = 0.0
    # (predicate(index, Packet), action, count); an action may also be a function that takes the
    # packet's bytes and returns the bytes to deliver in their place
    rules: list = field(default_factory=list)


@dataclass
class Record:
    time_ns: float
    direction: str
    data: bytes
    action: str


class Direction:
    """One way of the link. Counts what it did to each packet."""

    def __init__(self, name, faults: Faults):
        self.name = name
        self.faults = faults
        self.rng = random.Random(f"{name}-{faults.seed}")
        self.index = 0
        self.stats = dict(sent=0, dropped=0, corrupted=0, duplicated=0, link_bad=0, mutated=0)
        self.rules = [list(rule) for rule in faults.rules]
        self.mutation = None

    def decide(self, data: bytes):
        """Action for the next packet: pass, drop, corrupt, duplicate or link_bad."""
        self.index += 1
        self.stats["sent"] += 1
        action = "pass"
        try:
            decoded = pk.decode(data)
        except pk.DecodeError:
            decoded = None
        for rule in self.rules:
            predicate, rule_action, left = rule
            if left and decoded is not None and predicate(self.index, decoded):
                rule[2] = left - 1
                action = rule_action
                break
        if callable(action):
            # delivered through the corrupt path, which takes the mutation in its place
            self.mutation = action
            self.stats["mutated"] += 1
            return "corrupt"
        if action == "pass":
            roll = self.rng.random()
            f = self.faults
            if roll < f.drop:
                action = "drop"
            elif roll < f.drop + f.corrupt:
                action = "corrupt"
            elif roll < f.drop + f.corrupt + f.duplicate:
                action = "duplicate"
            elif roll < f.drop + f.corrupt + f.duplicate + f.link_bad:
                action = "link_bad"
        key = {"drop": "dropped", "corrupt": "corrupted", "duplicate": "duplicated",
               "link_bad": "link_bad"}.get(action)
        if key:
            self.stats[key] += 1
        return action

    def corrupt(self, data: bytes) -> bytes:
        if self.mutation is not None:
            change, self.mutation = self.mutation, None
            return change(data)
        out = bytearray(data)
        out[-1] ^= 0x5A
        return bytes(out)


def serialize_ns(length):
    return length / LINK_BYTES_PER_NS


class Capture:
    def __init__(self):
        self.records = []

    def add(self, time_ns, direction, data, action="pass"):
        self.records.append(Record(time_ns, direction, bytes(data), action))

    def write(self, path):
        with open(path, "wb") as f:
            f.write(struct.pack("<IHHiIII", 0xA1B2C3D4, 2, 4, 0, 0, 65535, PCAP_LINKTYPE_ERF))
            for rec in self.records:
                wire = rec.data + struct.pack(">H", pk.vcrc_of(rec.data))
                ns = int(rec.time_ns)
                seconds, frac_ns = divmod(ns, 1_000_000_000)
                erf_ts = (seconds << 32) | ((frac_ns << 32) // 1_000_000_000)
                port = 0 if rec.direction == "AB" else 1
                erf = struct.pack("<Q", erf_ts) + bytes([ERF_TYPE_INFINIBAND, port]) + struct.pack(
                    ">HHH", 16 + len(wire), 0, len(wire)) + wire
                f.write(struct.pack("<IIII", seconds, frac_ns // 1000, len(erf), len(erf)))
                f.write(erf)


def tshark_check(path, records, expected):
    """Decode the capture with tshark and compare each packet with the model's decode.

    expected: list of (opcode, psn, pkey, dest_qp), one per record. Returns a list of problems;
    a missing tshark is a problem, never a skip.
    """
    tshark = shutil.which("tshark")
    if tshark is None:
        return ["tshark not found"]
    cmd = [tshark, "-r", str(path), "-T", "fields", "-E", "separator=|", "-E", "occurrence=f",
           "-e", "frame.number", "-e", "infiniband.bth.opcode", "-e", "infiniband.bth.psn",
           "-e", "infiniband.bth.p_key", "-e", "infiniband.bth.destqp", "-e", "_ws.malformed",
           "-e", "_ws.expert.severity", "-e", "frame.protocols", "-e", "infiniband.variant.crc", "-e", "infiniband.invariant.crc"]
    for heuristic in TSHARK_HEURISTICS:
        cmd += ["--disable-heuristic", heuristic]
    proc = subprocess.run(cmd, capture_output=True, text=True, check=False)
    problems = []
    if proc.returncode != 0:
        return [f"tshark exit {proc.returncode}: {proc.stderr.strip()[:400]}"]
    lines = [line for line in proc.stdout.splitlines() if line.strip()]
    if len(lines) != len(records):
        problems.append(f"tshark decoded {len(lines)} packets, capture has {len(records)}")
    for line, exp in zip(lines, expected):
        fields = line.split("|")
        frame, opcode, psn, pkey, destqp, malformed, severity, protocols, vcrc, icrc = fields[:10]
        if malformed or "error" in severity.lower() or "malformed" in protocols:
            problems.append(f"frame {frame}: malformed ({protocols} {severity})")
            continue
        # The dissector leaves RDMA WRITE payload and its CRCs undissected, so the CRC fields are
        # checked only where it shows them.
        wire_icrc = struct.unpack("<I", records[int(frame) - 1].data[-4:])[0]
        if icrc and int(icrc, 0) not in (wire_icrc, int.from_bytes(wire_icrc.to_bytes(4, "little"), "big")):
            problems.append(f"frame {frame}: tshark ICRC {icrc} does not sit where the packet ends")
        got = (int(opcode, 0), int(psn, 0), int(pkey, 0), int(destqp, 0))
        if exp is not None and got != exp:
            problems.append(f"frame {frame}: tshark {got} model {exp}")
        if len(problems) > 20:
            break
    return problems
