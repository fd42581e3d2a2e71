"""Completion events: CQ arming, the event queues with their overflow rule, and MSI writes."""

from dataclasses import dataclass

# Event queue registers of queue 0 and fields; queue n is REG_EQ_STRIDE * n further on
REG_EQ_BASE_LO = 0x080
REG_EQ_BASE_HI = 0x084
REG_EQ_CTRL = 0x088
REG_EQ_CI = 0x08C
REG_MSI_ADDR_LO = 0x090
REG_MSI_ADDR_HI = 0x094
REG_MSI_DATA = 0x098
REG_EQ_STRIDE = 0x20
NUM_EQS = 4
REG_SRQ_ARM = 0x414
EQ_EN = 1 << 8
MSI_EN = 1 << 9
EQ_ERR = 1 << 10  # read-only, an entry write failed; cleared with EQ_EN
MSI_ERR = 1 << 11  # read-only, an MSI write failed; cleared with EQ_EN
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
    eqn: int = 0  # the queue it was written to

    def encode(self):
        word = self.event_type | (self.number & 0xFFFFFF) << 8 | (self.cause & 0xF) << 32 | self.owner << 127
        return word.to_bytes(EVENT_BYTES, "little")

    @classmethod
    def decode(cls, raw):
        word = int.from_bytes(raw, "little")
        return cls(word & 0xFF, (word >> 8) & 0xFFFFFF, (word >> 32) & 0xF, word >> 127)


def eq_register(addr):
    """(queue, register of queue 0) for an event queue register, else None."""
    queue, offset = divmod(addr - REG_EQ_BASE_LO, REG_EQ_STRIDE)
    if 0 <= queue < NUM_EQS and offset < REG_MSI_DATA - REG_EQ_BASE_LO + 4:
        return queue, REG_EQ_BASE_LO + offset
    return None


class EventQueueState:
    def __init__(self):
        self.base = 0
        self.ctrl = 0
        self.ci = 0
        self.pi = 0
        self.msi_addr = 0
        self.msi_data = 0
        self.flags = 0  # EQ_ERR and MSI_ERR

    @property
    def log_size(self):
        return self.ctrl & 0xF


class EventUnit:
    def reset_events(self):
        self.eqs = [EventQueueState() for _ in range(NUM_EQS)]
        self.events = []  # entries written, in order, over every queue
        self.events_dropped = []

    def event_reg_write(self, addr, value):
        hit = eq_register(addr)
        if hit is None:
            return False
        eq = self.eqs[hit[0]]
        reg = hit[1]
        if reg == REG_EQ_BASE_LO:
            eq.base = (eq.base & ~0xFFFFFFFF) | value
        elif reg == REG_EQ_BASE_HI:
            eq.base = (eq.base & 0xFFFFFFFF) | (value << 32)
        elif reg == REG_EQ_CTRL:
            eq.ctrl = value & (0xF | EQ_EN | MSI_EN)
            if not eq.ctrl & EQ_EN:
                eq.pi = 0
                eq.flags = 0
        elif reg == REG_EQ_CI:
            eq.ci = value & 0xFFFF
        elif reg == REG_MSI_ADDR_LO:
            eq.msi_addr = (eq.msi_addr & ~0xFFFFFFFF) | (value & ~3)
        elif reg == REG_MSI_ADDR_HI:
            eq.msi_addr = (eq.msi_addr & 0xFFFFFFFF) | (value << 32)
        else:
            eq.msi_data = value
        self.regs[addr] = value
        return True

    def event_reg_read(self, addr):
        """EQ_CTRL reads back its fields with the two failure flags; None for other registers."""
        hit = eq_register(addr)
        if hit is None or hit[1] != REG_EQ_CTRL:
            return None
        eq = self.eqs[hit[0]]
        return eq.ctrl | eq.flags

    def event_queue_of(self, event_type, number):
        """A CQ's eqn picks the queue of its events, and a QP event goes to the queue of the QP's
        send CQ. SRQ_LIMIT goes to queue 0, as does the event of a QP or CQ that the model does
        not hold."""
        if event_type == EV_SRQ_LIMIT:
            return 0
        if event_type in (EV_COMPLETION, EV_CQ_ERROR):
            cqn = number
        else:
            qp = self.qps.get(number)
            cqn = qp.c["send_cqn"] if qp is not None else None
        cq = self.cqs.get(cqn)
        return cq["eqn"] % NUM_EQS if cq is not None else 0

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

    def raise_event(self, event_type, number, cause=0, cqe_addr=None, eqn=None):
        if eqn is None:
            eqn = self.event_queue_of(event_type, number)
        eq = self.eqs[eqn]
        if not eq.ctrl & EQ_EN:
            return
        size = 1 << eq.log_size
        # A queue whose entry write failed drops every event until EQ_EN is set again
        if eq.flags & EQ_ERR or (eq.pi - eq.ci) & 0xFFFF == size:
            self.count("CntEventDrops")
            self.events_dropped.append(Event(event_type, number, cause, eqn=eqn))
            return
        owner = 0 if (eq.pi >> eq.log_size) & 1 else 1
        event = Event(event_type, number, cause, owner, cqe_addr, self._now(), eqn)
        addr = (eq.base & ~0xF) + EVENT_BYTES * (eq.pi & (size - 1))
        eq.pi = (eq.pi + 1) & 0xFFFF
        if self.host_write_fails(addr, EVENT_BYTES):
            eq.flags |= EQ_ERR
            self.count("CntHostErrors")
        else:
            self.mem.write(addr, event.encode())
            self.events.append(event)
        if eq.ctrl & MSI_EN:
            if self.host_write_fails(eq.msi_addr, 4):
                eq.flags |= MSI_ERR
                self.count("CntHostErrors")
            else:
                self.mem.write(eq.msi_addr, eq.msi_data.to_bytes(4, "little"))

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
