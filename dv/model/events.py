"""Completion events: CQ arming, the event queue with its overflow rule, and MSI writes."""

from dataclasses import dataclass

# Event queue registers and fields
REG_EQ_CTRL = 0x088
REG_EQ_CI = 0x08C
REG_MSI_ADDR_LO = 0x090
REG_MSI_ADDR_HI = 0x094
REG_MSI_DATA = 0x098
REG_SRQ_ARM = 0x414
EQ_EN = 1 << 8
MSI_EN = 1 << 9
EVENT_BYTES = 16

EV_COMPLETION, EV_CQ_ERROR, EV_QP_FATAL = 0x00, 0x01, 0x02
EV_SQ_DRAINED, EV_SRQ_LIMIT, EV_LAST_WQE_REACHED = 0x03, 0x04, 0x05
EV_LAST_WQE = EV_LAST_WQE_REACHED
ARM_NONE, ARM_ANY, ARM_SOLICITED = 0, 1, 2

# QP_FATAL causes
CAUSE_REMOTE_NAK, CAUSE_RETRY, CAUSE_RNR_RETRY = 1, 2, 3
CAUSE_RESP_ACCESS, CAUSE_RESP_INVALID, CAUSE_CQ_OVERFLOW = 4, 5, 6
CAUSE_LOCAL_OP, CAUSE_LOCAL_PROT, CAUSE_LOCAL_LEN = 7, 8, 9

# completion status to QP_FATAL cause, for errors that the requester finds
STATUS_CAUSE = {1: CAUSE_LOCAL_LEN, 2: CAUSE_LOCAL_OP, 4: CAUSE_LOCAL_PROT, 7: CAUSE_LOCAL_OP,
                9: CAUSE_REMOTE_NAK, 10: CAUSE_REMOTE_NAK, 11: CAUSE_REMOTE_NAK, 12: CAUSE_RETRY, 13: CAUSE_RNR_RETRY}


@dataclass
class Event:
    event_type: int
    number: int
    cause: int = 0
    owner: int = 1
    cqe_addr: int = None  # the CQE that raised a COMPLETION, which its entry must not pass
    time_ns: float = None  # when the model raised it

    def encode(self):
        word = self.event_type | (self.number & 0xFFFFFF) << 8 | (self.cause & 0xF) << 32 | self.owner << 127
        return word.to_bytes(EVENT_BYTES, "little")

    @classmethod
    def decode(cls, raw):
        word = int.from_bytes(raw, "little")
        return cls(word & 0xFF, (word >> 8) & 0xFFFFFF, (word >> 32) & 0xF, word >> 127)


class EventUnit:
    def reset_events(self):
        self.eq_ctrl = 0
        self.eq_ci = 0
        self.eq_pi = 0
        self.msi_addr = 0
        self.msi_data = 0
        self.events = []  # entries written, in order
        self.events_dropped = []

    @property
    def eq_log_size(self):
        return self.eq_ctrl & 0xF

    @property
    def eq_base(self):
        return self.bases[8] & ~0xF

    def event_reg_write(self, addr, value):
        if addr == REG_EQ_CTRL:
            self.eq_ctrl = value & (0xF | EQ_EN | MSI_EN)
            if not self.eq_ctrl & EQ_EN:
                self.eq_pi = 0
        elif addr == REG_EQ_CI:
            self.eq_ci = value & 0xFFFF
        elif addr == REG_MSI_ADDR_LO:
            self.msi_addr = (self.msi_addr & ~0xFFFFFFFF) | (value & ~3)
        elif addr == REG_MSI_ADDR_HI:
            self.msi_addr = (self.msi_addr & 0xFFFFFFFF) | (value << 32)
        elif addr == REG_MSI_DATA:
            self.msi_data = value
        else:
            return False
        self.regs[addr] = value
        return True

    def cq_arm(self, cq, arm):
        # an arm never weakens one already set, and type 3 is ignored
        if arm == ARM_NONE:
            cq["arm"] = ARM_NONE
        elif arm == ARM_ANY or (arm == ARM_SOLICITED and cq["arm"] != ARM_ANY):
            cq["arm"] = arm

    def cqe_written(self, cqn, cq, cqe):
        solicited = (cqe.get("is_recv") and cqe.get("solicited")) or cqe.get("status")
        if cq["arm"] == ARM_ANY or (cq["arm"] == ARM_SOLICITED and solicited):
            cq["arm"] = ARM_NONE
            slot = (cq["pi"] - 1) & ((1 << cq["log_size"]) - 1)
            self.raise_event(EV_COMPLETION, cqn, cqe_addr=(cq["base"] << 5) + 32 * slot)

    def raise_event(self, event_type, number, cause=0, cqe_addr=None):
        if not self.eq_ctrl & EQ_EN:
            return
        size = 1 << self.eq_log_size
        if (self.eq_pi - self.eq_ci) & 0xFFFF == size:
            self.count("CntEventDrops")
            self.events_dropped.append(Event(event_type, number, cause))
            return
        owner = 0 if (self.eq_pi >> self.eq_log_size) & 1 else 1
        event = Event(event_type, number, cause, owner, cqe_addr, self._now())
        self.mem.write(self.eq_base + EVENT_BYTES * (self.eq_pi & (size - 1)), event.encode())
        self.eq_pi = (self.eq_pi + 1) & 0xFFFF
        self.events.append(event)
        if self.eq_ctrl & MSI_EN:
            self.mem.write(self.msi_addr, self.msi_data.to_bytes(4, "little"))

    def srq_taken(self, srqn, srq):
        """An armed SRQ left with fewer WQEs than its limit raises SRQ_LIMIT once and disarms."""
        if srq["limit"] and (srq["pi"] - srq["ci"]) & 0xFFFF < srq["limit"]:
            srq["limit"] = 0
            self.raise_event(EV_SRQ_LIMIT, srqn)

    def qp_fatal(self, qp, cause):
        """An error found by the engine moves the QP to ERR; QP_FATAL unless it was in RESET or ERR."""
        if qp.state not in (self.RESET_STATE, self.ERR_STATE):
            self.raise_event(EV_QP_FATAL, qp.qpn, cause)
        self.set_state(qp, self.ERR_STATE)
