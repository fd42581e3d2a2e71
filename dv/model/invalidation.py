"""Memory key invalidation as the responder sees it: SEND with Invalidate, DEREG_MR and the key
check that every WRITE packet makes."""

from . import packet as pk
from .events import CAUSE_LOCAL_PROT, CAUSE_RESP_ACCESS, CAUSE_RESP_INVALID, STATUS_CAUSE
from .pkgdefs import PKG_DEFS as P

KEY_VALID, KEY_INVALID = 1, 2
REMOTE_RIGHTS = 0xE
ST_LOC_PROT = 4
ST_REM_INV_REQ = 9
# causes of error NAKs that no failed receive buffer explains
RESPONDER_ERROR_CAUSE = {pk.NAK_INVALID_REQ: CAUSE_RESP_INVALID, pk.NAK_REMOTE_ACCESS: CAUSE_RESP_ACCESS}


class Invalidation:
    def key_live(self, key, entry):
        """A region that a WRITE First checked is still registered, under the same generation."""
        current, _ = self.key_entry(key)
        return (current["state"] == KEY_VALID and current["key_byte"] == key & 0xFF
                and current["generation"] == entry.get("generation"))

    def write_packet_allowed(self, msg):
        # Keys are checked on every packet, so an invalidation between two packets of one WRITE
        # stops the rest of the message.
        return not msg.get("key_checked") or self.key_live(msg["key"], msg["entry"])

    def invalidate_checked(self, key, pd=None, remote=False):
        """Invalidate the region if its entry passes the checks of the source; True if it did."""
        entry, addr = self.key_entry(key)
        if entry["state"] != KEY_VALID or entry["key_byte"] != key & 0xFF:
            return False
        if pd is not None and entry["pd"] != pd:
            return False
        if remote and not entry["rights"] & REMOTE_RIGHTS:
            return False
        # The engine writes bytes 3 to 6 of the entry. A failed write fails the invalidation and
        # leaves the region as it was.
        if self.host_write_fails(addr + 3, 4):
            self.count("CntHostErrors")
            return False
        entry["state"] = KEY_INVALID
        entry["generation"] = (entry["generation"] + 1) & 0xFF
        self.mem.write(addr, self.KEY_STRUCT.to_bytes(self.KEY_STRUCT.pack(**entry)))
        return True

    def dereg_key(self, key):
        return P.CmdStOk if self.invalidate_checked(key) else P.CmdStBadObject

    def send_invalidate(self, qp, key):
        """The receive CQE fields of a SEND with Invalidate. A failed check leaves the entry alone,
        completes the receive with a remote invalid request, and moves the QP to ERR once the SEND
        has been acknowledged."""
        if self.invalidate_checked(key, pd=qp.c["pd"], remote=True):
            return dict(inv_valid=1, imm_inv=key)
        qp.fatal_after_request = CAUSE_RESP_INVALID
        return dict(status=ST_REM_INV_REQ, inv_valid=0, imm_inv=key)

    def local_invalidate(self, qp, idx, wqe):
        """A local invalidate WQE starts once every earlier WQE of its QP is retired, and later WQEs
        wait for it, so its CQE sits in SQ order. A failed check completes it with a local
        protection error and moves the QP to ERR, or a UC QP to SQE."""
        from .endpoint import SentWqe

        if qp.outstanding:
            return False
        qp.send_idx = (idx + 1) & 0xFFFF
        qp.r["sq_ci"] = qp.send_idx
        w = SentWqe(idx, wqe, qp.r["next_psn"], length=0, signaled=bool(wqe["signaled"] or qp.c["sig_all"]),
                    done=True)
        if not self.invalidate_checked(wqe["imm_inv"], pd=qp.c["pd"]):
            self._send_cqe(qp, w, ST_LOC_PROT, force=True)
            if qp.c["svc"] == 0:
                self.qp_fatal(qp, CAUSE_LOCAL_PROT)
            else:
                self.set_state(qp, self.SQE_STATE)
            return False
        self._send_cqe(qp, w, 0)
        return True

    def receive_buffer_failed(self, qp, idx, status):
        """A receive buffer whose L_Key fails completes with a local protection error, and one that
        a SEND overruns with a local length error. The NAK that follows moves the QP to ERR with the
        matching local cause."""
        self._post_cqe(qp.c["recv_cqn"], qp, dict(opcode=0x80, status=status, is_recv=1, qpn=qp.qpn,
                                                  wqe_idx=idx))
        qp.error_cause = STATUS_CAUSE[status]

    def after_request(self, qp):
        cause = getattr(qp, "fatal_after_request", None)
        if cause is not None:
            qp.fatal_after_request = None
            self.qp_fatal(qp, cause)

    def responder_error(self, qp, code):
        """An error NAK moves the responder's QP to ERR, with the cause of a failed receive buffer
        when there was one."""
        cause = getattr(qp, "error_cause", None) or RESPONDER_ERROR_CAUSE.get(code)
        qp.error_cause = None
        if cause is not None and qp.c["svc"] == 0:
            self.qp_fatal(qp, cause)
