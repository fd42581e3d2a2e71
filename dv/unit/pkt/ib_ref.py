"""Reference packet builder: IBA headers, pad and ICRC, written from the
packet format and the ICRC rule of the interface specification."""

import zlib
from dataclasses import dataclass, field

LRH_BYTES = 8
GRH_BYTES = 40
BTH_BYTES = 12

RC_OPCODES = list(range(0x00, 0x15)) + [0x16, 0x17]
UC_OPCODES = [0x20 + code for code in range(0x00, 0x0C)]
UD_OPCODES = [0x64, 0x65]
ALL_OPCODES = RC_OPCODES + UC_OPCODES + UD_OPCODES

RETH_CODES = {0x06, 0x0A, 0x0B, 0x0C}
IMM_CODES = {0x03, 0x05, 0x09, 0x0B}
IETH_CODES = {0x16, 0x17}
AETH_CODES = {0x0D, 0x0F, 0x10, 0x11, 0x12}
ATOMIC_CODES = {0x13, 0x14}
NO_PAYLOAD_CODES = {0x0C, 0x11, 0x12, 0x13, 0x14}
RESPONSE_CODES = set(range(0x0D, 0x13))


def transport(opcode):
    return opcode >> 5


def has_payload(opcode):
    return (opcode & 0x1F) not in NO_PAYLOAD_CODES or transport(opcode) == 3


def is_response(opcode):
    return transport(opcode) == 0 and (opcode & 0x1F) in RESPONSE_CODES


@dataclass
class Job:
    qpn: int = 0
    epoch: int = 0
    dlid: int = 0
    src_path_bits: int = 0
    sl: int = 0
    grh: bool = False
    sgid_index: int = 0
    dgid: int = 0
    flow_label: int = 0
    tclass: int = 0
    hop_limit: int = 0
    opcode: int = 0
    se: int = 0
    pkey_index: int = 0
    dest_qp: int = 0
    ack_req: int = 0
    psn: int = 0
    reth_va: int = 0
    reth_rkey: int = 0
    reth_len: int = 0
    deth_qkey: int = 0
    deth_src_qp: int = 0
    atomic_va: int = 0
    atomic_rkey: int = 0
    atomic_swap: int = 0
    atomic_compare: int = 0
    aeth_syndrome: int = 0
    aeth_msn: int = 0
    atomic_orig: int = 0
    imm: int = 0
    landing: bool = False
    ticket: int = 0
    pay_offset: int = 0
    payload: bytes = b""
    queue: str = "req"
    host_lines: bytes = field(default=b"", repr=False)


def ext_headers(job):
    """Extension headers in IBA order."""
    code = job.opcode & 0x1F
    out = b""
    if transport(job.opcode) == 3:
        out += job.deth_qkey.to_bytes(4, "big") + b"\x00" + job.deth_src_qp.to_bytes(3, "big")
        if code == 0x05:
            out += job.imm.to_bytes(4, "big")
        return out
    if code in RETH_CODES:
        out += job.reth_va.to_bytes(8, "big") + job.reth_rkey.to_bytes(4, "big")
        out += job.reth_len.to_bytes(4, "big")
    if code in ATOMIC_CODES:
        out += job.atomic_va.to_bytes(8, "big") + job.atomic_rkey.to_bytes(4, "big")
        out += job.atomic_swap.to_bytes(8, "big") + job.atomic_compare.to_bytes(8, "big")
    if code in AETH_CODES:
        out += bytes([job.aeth_syndrome]) + job.aeth_msn.to_bytes(3, "big")
    if code == 0x12:
        out += job.atomic_orig.to_bytes(8, "big")
    if code in IMM_CODES or code in IETH_CODES:
        out += job.imm.to_bytes(4, "big")
    return out


def icrc(packet_without_icrc, grh):
    masked = bytearray(packet_without_icrc)
    masked[0] |= 0xF0
    if grh:
        masked[8] |= 0x0F
        masked[9] = masked[10] = masked[11] = 0xFF
        masked[15] = 0xFF
        masked[LRH_BYTES + GRH_BYTES + 4] = 0xFF
    else:
        masked[LRH_BYTES + 4] = 0xFF
    return zlib.crc32(bytes(masked))


def build_packet(job, lid, lmc, pkey_table, gid_table):
    """Whole link packet, LRH through ICRC."""
    ext = ext_headers(job)
    hdr_len = LRH_BYTES + (GRH_BYTES if job.grh else 0) + BTH_BYTES + len(ext)
    pay_len = len(job.payload)
    pad = (4 - pay_len % 4) % 4
    total = hdr_len + pay_len + pad + 4
    mask = (1 << lmc) - 1
    slid = lid | (job.src_path_bits & mask)
    lnh = 3 if job.grh else 2
    lrh = bytes([0x00, (job.sl << 4) | lnh]) + job.dlid.to_bytes(2, "big")
    lrh += (total // 4).to_bytes(2, "big") + slid.to_bytes(2, "big")
    grh = b""
    if job.grh:
        word0 = (6 << 28) | (job.tclass << 20) | job.flow_label
        grh = word0.to_bytes(4, "big") + (total - LRH_BYTES - GRH_BYTES).to_bytes(2, "big")
        grh += bytes([0x1B, job.hop_limit])
        grh += gid_table[job.sgid_index].to_bytes(16, "big") + job.dgid.to_bytes(16, "big")
    bth = bytes([job.opcode, (job.se << 7) | (pad << 4)])
    bth += pkey_table[job.pkey_index].to_bytes(2, "big") + b"\x00"
    bth += job.dest_qp.to_bytes(3, "big") + bytes([job.ack_req << 7]) + job.psn.to_bytes(3, "big")
    body = lrh + grh + bth + ext + job.payload + bytes(pad)
    assert len(body) + 4 == total
    return body + icrc(body, job.grh).to_bytes(4, "little")


def header_length(job):
    return LRH_BYTES + (GRH_BYTES if job.grh else 0) + BTH_BYTES + len(ext_headers(job))
