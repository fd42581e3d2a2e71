"""QP state changes: the flush on entering ERR, SQD drain, and SQE on UC and UD QPs."""

from .events import CAUSE_CQ_OVERFLOW, EV_LAST_WQE_REACHED, EV_SQ_DRAINED

RESET, INIT, RTR, RTS, SQD, SQE, ERR = range(7)
ST_FLUSH = 5
CQE_RECV = 0x80


class QpStates:
    def set_state(self, qp, state):
        old = qp.state
        qp.state = state
        qp.c["state"] = state
        if state in (RESET, SQE, ERR) and old != state:
            qp.epoch = (qp.epoch + 1) & 0xFF
            qp.c["epoch"] = qp.epoch
            self._cancel_timer(qp)
            self._end_rnr_wait(qp)
        # a QP that leaves RESET has nothing posted
        if state == ERR and old not in (ERR, RESET):
            self.flush_send(qp)
            self.flush_receive(qp)
        elif state == SQE and old != SQE:
            self.flush_send(qp)
            self.fatal_after_flush(qp)
        if state == SQD and old != SQD:
            qp.drain_reported = False
            self.check_drained(qp)
        if state == RTS and old in (RTR, SQD, SQE):
            qp.retry_left = qp.r["retry_init"]
            qp.rnr_left = qp.r["rnr_retry_init"]
            if not qp.outstanding:
                qp.sent_end = qp.r["next_psn"]
            self._pump(qp)

    # flush
    def flush_send(self, qp):
        """Every outstanding WQE, then every posted one, completes with a flush error in SQ order.
        A WQE that failed its own checks behind them is flushed too, in its place."""
        for w in qp.outstanding:
            if not w.done:
                w.done = True
                self._send_cqe(qp, w, ST_FLUSH, force=True)
        qp.outstanding.clear()
        qp.cursor = None
        if qp.local_error is not None:
            w, _ = qp.local_error
            qp.local_error = None
            w.done = True
            self._send_cqe(qp, w, ST_FLUSH, force=True)
        self.flush_posted_sends(qp)

    def flush_posted_sends(self, qp):
        idx = qp.send_idx
        while idx != qp.r["sq_pi"]:
            wqe = self._read_wqe(qp, idx)
            self._send_cqe(qp, self.flushed_wqe(qp, idx, wqe), ST_FLUSH, force=True)
            idx = (idx + 1) & 0xFFFF
        qp.send_idx = idx
        qp.r["sq_ci"] = idx

    def fatal_after_flush(self, qp):
        """A flush CQE that overflowed its CQ moves the QP from SQE to ERR."""
        if getattr(qp, "overflow_in_flush", False):
            qp.overflow_in_flush = False
            self.qp_fatal(qp, CAUSE_CQ_OVERFLOW)

    def flushed_wqe(self, qp, idx, wqe):
        from .endpoint import SentWqe

        return SentWqe(idx, wqe, 0, length=wqe["length"])

    def flush_receive(self, qp):
        """The receive WQE of a message in progress, then every posted one, in RQ order. A QP on an
        SRQ leaves the SRQ's WQEs alone and raises LAST_WQE_REACHED behind its flush CQEs.

        The specification flushes only the WQEs that rq_ci skips, which leaves out the WQE that a
        message in progress has taken. The requirements flush every outstanding WQE, so the model
        flushes that one too, ahead of the others."""
        taken = qp.rx_msg.get("recv") if qp.rx_msg is not None else None
        qp.rx_msg = None
        for held in (taken, qp.held_recv):
            if held is not None:
                self._flush_recv_cqe(qp, held[0])
        qp.held_recv = None
        if qp.c["use_srq"]:
            self.raise_event(EV_LAST_WQE_REACHED, qp.qpn)
        else:
            self.flush_posted_receives(qp)

    def flush_posted_receives(self, qp):
        while qp.c["rq_ci"] != qp.c["rq_pi"]:
            self._flush_recv_cqe(qp, qp.c["rq_ci"])
            qp.c["rq_ci"] = (qp.c["rq_ci"] + 1) & 0xFFFF

    def _flush_recv_cqe(self, qp, idx):
        self._post_cqe(qp.c["recv_cqn"], qp, dict(opcode=CQE_RECV, status=ST_FLUSH, is_recv=1, qpn=qp.qpn,
                                                  wqe_idx=idx))

    # doorbells to a QP whose queue is in error
    def sq_posted_in_error(self, qp):
        if qp.state in (ERR, SQE):
            self.flush_posted_sends(qp)
            self.fatal_after_flush(qp)
            return True
        return False

    def rq_posted_in_error(self, qp):
        if qp.state == ERR and not qp.c["use_srq"]:
            self.flush_posted_receives(qp)

    # SQD
    def check_drained(self, qp):
        """SQ_DRAINED once per entry into SQD, when no started WQE is left outstanding."""
        if (qp.state == SQD and not qp.drain_reported and not qp.outstanding and qp.cursor is None
                and not qp.rnr_wait and qp.r["next_psn"] == qp.sent_end):
            qp.drain_reported = True
            self.raise_event(EV_SQ_DRAINED, qp.qpn)
