"""IBA packet encode and decode, ICRC and VCRC."""

import struct
import zlib
from dataclasses import dataclass, field, replace

# Transport prefixes (opcode bits 7:5)
RC, UC, UD = 0x00, 0x20, 0x60

SEND_FIRST = 0x00
SEND_MIDDLE = 0x01
SEND_LAST = 0x02
SEND_LAST_IMM = 0x03
SEND_ONLY = 0x04
SEND_ONLY_IMM = 0x05
WRITE_FIRST = 0x06
WRITE_MIDDLE = 0x07
WRITE_LAST = 0x08
WRITE_LAST_IMM = 0x09
WRITE_ONLY = 0x0A
WRITE_ONLY_IMM = 0x0B
READ_REQUEST = 0x0C
READ_RESP_FIRST = 0x0D
READ_RESP_MIDDLE = 0x0E
READ_RESP_LAST = 0x0F
READ_RESP_ONLY = 0x10
ACKNOWLEDGE = 0x11
ATOMIC_ACK = 0x12
CMP_SWAP = 0x13
FETCH_ADD = 0x14
SEND_LAST_INV = 0x16
SEND_ONLY_INV = 0x17

RETH_OPS = {WRITE_FIRST, WRITE_ONLY, WRITE_ONLY_IMM, READ_REQUEST}
IMM_OPS = {SEND_LAST_IMM, SEND_ONLY_IMM, WRITE_LAST_IMM, WRITE_ONLY_IMM}
IETH_OPS = {SEND_LAST_INV, SEND_ONLY_INV}
AETH_OPS = {READ_RESP_FIRST, READ_RESP_LAST, READ_RESP_ONLY, ACKNOWLEDGE, ATOMIC_ACK}
ATOMIC_OPS = {CMP_SWAP, FETCH_ADD}
SEND_OPS = {SEND_FIRST, SEND_MIDDLE, SEND_LAST, SEND_LAST_IMM, SEND_ONLY, SEND_ONLY_IMM,
            SEND_LAST_INV, SEND_ONLY_INV}
WRITE_OPS = {WRITE_FIRST, WRITE_MIDDLE, WRITE_LAST, WRITE_LAST_IMM, WRITE_ONLY, WRITE_ONLY_IMM}
FIRST_OPS = {SEND_FIRST, WRITE_FIRST}
MIDDLE_OPS = {SEND_MIDDLE, WRITE_MIDDLE}
LAST_OPS = {SEND_LAST, SEND_LAST_IMM, SEND_LAST_INV, WRITE_LAST, WRITE_LAST_IMM}
ONLY_OPS = {SEND_ONLY, SEND_ONLY_IMM, SEND_ONLY_INV, WRITE_ONLY, WRITE_ONLY_IMM}
RESPONSE_OPS = {READ_RESP_FIRST, READ_RESP_MIDDLE, READ_RESP_LAST, READ_RESP_ONLY,
                ACKNOWLEDGE, ATOMIC_ACK}

# Opcodes allowed per service (low five bits)
ALLOWED = {
    RC: SEND_OPS | WRITE_OPS | {READ_REQUEST, READ_RESP_FIRST, READ_RESP_MIDDLE, READ_RESP_LAST,
                                READ_RESP_ONLY, ACKNOWLEDGE, ATOMIC_ACK, CMP_SWAP, FETCH_ADD},
    UC: (SEND_OPS | WRITE_OPS) - IETH_OPS,
    UD: {SEND_ONLY, SEND_ONLY_IMM},
}

# AETH syndrome kinds (bits 7:5)
AETH_ACK = 0
AETH_RNR = 1
AETH_NAK = 3
NAK_PSN_SEQ = 0
NAK_INVALID_REQ = 1
NAK_REMOTE_ACCESS = 2
NAK_REMOTE_OP = 3
CREDIT_INVALID = 0x1F

PSN_MASK = 0xFFFFFF


def psn_add(psn, n):
    return (psn + n) & PSN_MASK


def psn_diff(a, b):
    """Signed distance a - b with 24-bit wrap."""
    d = (a - b) & PSN_MASK
    return d - (1 << 24) if d >= (1 << 23) else d


@dataclass
class Packet:
    opcode: int
    psn: int = 0
    dest_qp: int = 0
    pkey: int = 0xFFFF
    dlid: int = 0
    slid: int = 0
    sl: int = 0
    vl: int = 0
    se: int = 0
    mig: int = 0
    ack_req: int = 0
    tver: int = 0
    lver: int = 0
    pad_cnt: int = None
    payload: bytes = b""
    reth: tuple = None  # (va, rkey, dma_len)
    deth: tuple = None  # (qkey, src_qp)
    aeth: tuple = None  # (syndrome, msn)
    imm: int = None
    ieth: int = None
    atomic_eth: tuple = None  # (va, rkey, swap_add, compare)
    atomic_ack: int = None
    grh: dict = None  # ipver, tclass, flow_label, next_hdr, hop_limit, sgid, dgid
    icrc: int = None
    icrc_ok: bool = True
    raw: bytes = field(default=None, repr=False)

    @property
    def service(self):
        return self.opcode & 0xE0

    @property
    def op(self):
        return self.opcode & 0x1F

    def copy(self, **kw):
        return replace(self, **kw)


def _ext_headers(p: Packet) -> bytes:
    out = b""
    op = p.op
    if p.service == UD:
        out += struct.pack(">II", p.deth[0], p.deth[1] & PSN_MASK)
    if op in RETH_OPS:
        out += struct.pack(">QII", *p.reth)
    if op in ATOMIC_OPS:
        out += struct.pack(">QIQQ", *p.atomic_eth)
    if op in AETH_OPS:
        out += struct.pack(">I", (p.aeth[0] << 24) | (p.aeth[1] & PSN_MASK))
    if op == ATOMIC_ACK:
        out += struct.pack(">Q", p.atomic_ack)
    if op in IMM_OPS:
        out += struct.pack(">I", p.imm)
    if op in IETH_OPS:
        out += struct.pack(">I", p.ieth)
    return out


def icrc_of(data: bytes, grh: bool) -> int:
    masked = bytearray(data)
    masked[0] |= 0xF0
    bth = 8
    if grh:
        masked[8] |= 0x0F
        masked[9] = 0xFF
        masked[10] = 0xFF
        masked[11] = 0xFF
        masked[15] = 0xFF
        bth = 48
    masked[bth + 4] = 0xFF
    return zlib.crc32(bytes(masked)) & 0xFFFFFFFF


def vcrc_of(data: bytes) -> int:
    """Link-layer CRC-16 (polynomial 0x100B), only for the capture file."""
    crc = 0xFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ 0xD008 if crc & 1 else crc >> 1
    return crc ^ 0xFFFF


def encode(p: Packet) -> bytes:
    payload = bytes(p.payload)
    pad = (-len(payload)) & 3 if p.pad_cnt is None else p.pad_cnt
    body = struct.pack(
        ">BBHBBBBB",
        p.opcode,
        (p.se << 7) | (p.mig << 6) | (pad << 4) | p.tver,
        p.pkey,
        0,
        (p.dest_qp >> 16) & 0xFF,
        (p.dest_qp >> 8) & 0xFF,
        p.dest_qp & 0xFF,
        p.ack_req << 7,
    ) + struct.pack(">I", p.psn & PSN_MASK)[1:]
    body += _ext_headers(p) + payload + bytes(pad)
    grh = b""
    if p.grh is not None:
        g = p.grh
        word0 = (g.get("ipver", 6) << 28) | (g.get("tclass", 0) << 20) | g.get("flow_label", 0)
        grh = struct.pack(">IHBB", word0, len(body) + 4, g.get("next_hdr", 0x1B),
                          g.get("hop_limit", 0)) + g["sgid"].to_bytes(16, "big") + g["dgid"].to_bytes(16, "big")
    length = 8 + len(grh) + len(body) + 4
    lnh = 3 if p.grh is not None else 2
    lrh = struct.pack(">BBHHH", (p.vl << 4) | p.lver, (p.sl << 4) | lnh, p.dlid,
                      (length // 4) & 0x7FF, p.slid)
    data = lrh + grh + body
    icrc = icrc_of(data, p.grh is not None) if p.icrc is None else p.icrc
    return data + struct.pack("<I", icrc)


def grh_bytes(grh: dict) -> bytes:
    """The 40 GRH bytes as received, from a decoded GRH."""
    word0 = (grh["ipver"] << 28) | (grh["tclass"] << 20) | grh["flow_label"]
    return struct.pack(">IHBB", word0, grh["pay_len"], grh["next_hdr"], grh["hop_limit"]) + \
        grh["sgid"].to_bytes(16, "big") + grh["dgid"].to_bytes(16, "big")


class DecodeError(Exception):
    pass


def decode(data: bytes) -> Packet:
    """Decode LRH..ICRC. Raises DecodeError on a header that cannot be parsed."""
    if len(data) < 24:
        raise DecodeError("runt packet")
    b0, b1, dlid, pktlen, slid = struct.unpack(">BBHHH", data[:8])
    lnh = b1 & 3
    pos = 8
    grh = None
    if lnh == 3:
        word0, paylen, nxt, hop = struct.unpack(">IHBB", data[8:16])
        grh = dict(ipver=word0 >> 28, tclass=(word0 >> 20) & 0xFF, flow_label=word0 & 0xFFFFF,
                   pay_len=paylen, next_hdr=nxt, hop_limit=hop,
                   sgid=int.from_bytes(data[16:32], "big"), dgid=int.from_bytes(data[32:48], "big"))
        pos = 48
    elif lnh != 2:
        raise DecodeError(f"LNH {lnh}")
    bth = data[pos:pos + 12]
    p = Packet(opcode=bth[0], vl=b0 >> 4, lver=b0 & 15, sl=b1 >> 4, dlid=dlid, slid=slid,
               se=bth[1] >> 7, mig=(bth[1] >> 6) & 1, pad_cnt=(bth[1] >> 4) & 3, tver=bth[1] & 15,
               pkey=(bth[2] << 8) | bth[3], dest_qp=int.from_bytes(bth[5:8], "big"),
               ack_req=bth[8] >> 7, psn=int.from_bytes(bth[9:12], "big"), grh=grh)
    pos += 12
    op = p.op
    try:
        if p.service == UD:
            qkey, src = struct.unpack(">II", data[pos:pos + 8])
            p.deth = (qkey, src & PSN_MASK)
            pos += 8
        if op in RETH_OPS:
            p.reth = struct.unpack(">QII", data[pos:pos + 16])
            pos += 16
        if op in ATOMIC_OPS:
            p.atomic_eth = struct.unpack(">QIQQ", data[pos:pos + 28])
            pos += 28
        if op in AETH_OPS:
            (word,) = struct.unpack(">I", data[pos:pos + 4])
            p.aeth = (word >> 24, word & PSN_MASK)
            pos += 4
        if op == ATOMIC_ACK:
            (p.atomic_ack,) = struct.unpack(">Q", data[pos:pos + 8])
            pos += 8
        if op in IMM_OPS:
            (p.imm,) = struct.unpack(">I", data[pos:pos + 4])
            pos += 4
        if op in IETH_OPS:
            (p.ieth,) = struct.unpack(">I", data[pos:pos + 4])
            pos += 4
    except struct.error as exc:
        raise DecodeError(f"short header: {exc}") from None
    end = len(data) - 4
    if end - pos < p.pad_cnt:
        raise DecodeError("payload shorter than PadCnt")
    p.payload = bytes(data[pos:end - p.pad_cnt])
    (p.icrc,) = struct.unpack("<I", data[end:])
    p.icrc_ok = icrc_of(data[:end], grh is not None) == p.icrc
    p.raw = bytes(data)
    return p


def header_errors(p: Packet) -> list:
    """Format checks a receiver makes that need no context."""
    errs = []
    if p.lver != 0:
        errs.append("LVer")
    if p.tver != 0:
        errs.append("TVer")
    if len(p.raw) % 4 or ((len(p.raw) // 4) & 0x7FF) != struct.unpack(">H", p.raw[4:6])[0] & 0x7FF:
        errs.append("PktLen")
    if ((len(p.payload) + p.pad_cnt) & 3) != 0:
        errs.append("PadCnt")
    if p.grh is not None and (p.grh["ipver"] != 6 or p.grh["next_hdr"] != 0x1B):
        errs.append("GRH")
    return errs
