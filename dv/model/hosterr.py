"""Failed host accesses: a payload read of a request packet, a CQE write and a READ response or
atomic result write at the requester, on the ranges that a test makes fail."""

from . import packet as pk

ST_LOC_QP_OP = 2
CAUSE_HOST_BUS = 10


def _overlaps(ranges, addr, length):
    return any(addr < hi and lo < addr + length for lo, hi in ranges)


class HostErrors:
    def reset_host_errors(self):
        # physical (start, end) ranges whose reads or writes the host answers with an error
        self.read_errors = []
        self.write_errors = []

    def cqe_write_fails(self, addr):
        return _overlaps(self.write_errors, addr, 32)

    def host_write_fails(self, addr, length):
        return _overlaps(self.write_errors, addr, length)

    def place_response(self, entry, va, data):
        """A READ response or atomic result written at the requester. The host keeps no byte of a
        failed piece. True if a piece failed."""
        failed, pos = False, 0
        for a, n in self.translate(entry, va, len(data)):
            if _overlaps(self.write_errors, a, n):
                failed = True
            else:
                self.mem.write(a, data[pos:pos + n])
            pos += n
        return failed

    def place_request(self, entry, va, data):
        """A SEND or WRITE payload placed at the responder. The host keeps no byte of a failed
        piece. True if a piece failed."""
        return self.place_response(entry, va, data)

    def spoil_request(self, qp, wqe, offset, p):
        """A packet whose payload read failed leaves with its ICRC inverted. True if it did."""
        if not p.payload or (wqe["inline_data"] and wqe["length"] <= 64) or not self.read_errors:
            return False
        entry = self.check_key(wqe["lkey"], wqe["laddr"], wqe["length"], qp.c["pd"], 0)
        pieces = self.translate(entry, wqe["laddr"] + offset, len(p.payload))
        if not any(_overlaps(self.read_errors, a, n) for a, n in pieces):
            return False
        p.icrc = int.from_bytes(pk.encode(p)[-4:], "little") ^ 0xFFFFFFFF
        p.spoiled = True
        return True

    def request_payload_failed(self, qp, w, last):
        """RC: the oldest unacknowledged WQE fails and the QP goes to ERR. UC and UD: the message
        goes out to its last packet, then its WQE completes with status 2 and the QP goes to SQE,
        whichever of its packets failed. An engine may stop the message at the failed packet, and
        the peer drops the rest either way."""
        if qp.c["svc"] == 0:
            self._fail_head(qp, ST_LOC_QP_OP)
            return
        w.read_failed = True
        if not last:
            return
        w.done = True
        qp.outstanding.remove(w)
        qp.r["sq_ci"] = qp.send_idx
        self._send_cqe(qp, w, ST_LOC_QP_OP, force=True)
        self.set_state(qp, self.SQE_STATE)
