"""Top-level tests of the event queues that a CQ's eqn selects."""

from env.events import EventQueue, WriteMonitor, check_event_writes, event_keys
from env.scenarios import SEND, WRITE, MTU_CODES, _cq_ranges, _events_match, _events_setup
from model.endpoint import RTS, SQD, SVC_RC
from model.events import (ARM_ANY, EQ_EN, EVENT_BYTES, EV_COMPLETION, EV_QP_FATAL, EV_SQ_DRAINED, MSI_EN, NUM_EQS,
                          REG_EQ_BASE_HI, REG_EQ_BASE_LO, REG_EQ_CI, REG_EQ_CTRL, REG_MSI_ADDR_HI, REG_MSI_ADDR_LO,
                          REG_MSI_DATA)

EQ_REGISTERS = (REG_EQ_BASE_LO, REG_EQ_BASE_HI, REG_EQ_CTRL, REG_EQ_CI, REG_MSI_ADDR_LO, REG_MSI_ADDR_HI,
                REG_MSI_DATA)
# Queue 1 holds two entries, so that it overflows while the others go on
LOG_SIZES = (3, 1, 3, 4)
# B's CQs and their queues: each QP's send CQ and receive CQ use different queues
CQ_QUEUES = {60: 1, 61: 2, 62: 3, 63: 0}


def _entry_waiting(queue):
    """Whether the entry at software's consumer index has the owner bit of the current pass."""
    slot = queue.ci & ((1 << queue.log_size) - 1)
    owner = queue.driver.mem.read(queue.base + EVENT_BYTES * slot + EVENT_BYTES - 1, 1)[0] >> 7
    return owner == (0 if (queue.ci >> queue.log_size) & 1 else 1)


def _match(env, queues, expected, label):
    """Each queue's entries against the model's, and the model's against the test's intent.
    expected maps a queue to its events, and every other queue must have none."""
    for queue in queues:
        events = queue.model_events()
        model = event_keys(events[queue.model_cursor:])
        queue.model_cursor = len(events)
        got = event_keys(queue.poll())
        want = expected.get(queue.eqn, [])
        if model != want:
            env.problems.add(f"{label}: model raised {model} on queue {queue.eqn}, the test expects {want}")
        if got != model:
            env.problems.add(f"{label}: queue {queue.eqn} entries {got}, model {model}")


async def cq_events_eqn(env, build):
    """Four event queues on B, each with its own ring, size, consumer index and MSI. A COMPLETION
    goes to the queue of its CQ's eqn, and SQ_DRAINED and QP_FATAL to that of the QP's send CQ,
    never of its receive CQ. Queue 1 fills and drops events, counted in EVENT_DROPS, while queue 2
    keeps taking them, and queue 1 takes entries again once software consumes it. Every queue's
    MSIs follow its own entries."""
    await env.setup()
    dev = env.b.dev
    for eqn in range(1, NUM_EQS):
        for reg in EQ_REGISTERS:
            value = await dev.reg_read(reg + 0x20 * eqn)
            if value:
                env.problems.add(f"queue {eqn} register {reg:#x} reads {value:#x} after reset, expected 0")

    # Software's queues, and their registers read back
    queues = [EventQueue(env, "B", LOG_SIZES[eqn], eqn=eqn) for eqn in range(NUM_EQS)]
    monitor = WriteMonitor(env, "B") if env.mode == "rtl" else None
    for queue in queues:
        await queue.start()
        if monitor is not None:
            env.sides["B"].host.watched += [(queue.msi_addr, queue.msi_addr + 4),
                                            (queue.base, queue.base + (EVENT_BYTES << queue.log_size))]
        written = (queue.base & 0xFFFFFFFF, queue.base >> 32, queue.log_size | EQ_EN | MSI_EN, 0,
                   queue.msi_addr & 0xFFFFFFFF, queue.msi_addr >> 32, queue.msi_data)
        for reg, value in zip(EQ_REGISTERS, written):
            got = await dev.reg_read(queue.reg(reg))
            if got != value:
                env.problems.add(f"queue {queue.eqn} register {reg:#x} reads {got:#x}, written {value:#x}")

    for cqn, eqn in CQ_QUEUES.items():
        await env.b.create_cq(cqn, 10, eqn=eqn)
    qa, qb = await env.connect(SVC_RC, 210, 211, cqn_a=70, cqn_b=61, rcqn_b=60, mtu=MTU_CODES[1024])
    qc, qd = await env.connect(SVC_RC, 212, 213, cqn_a=71, cqn_b=62, rcqn_b=63, mtu=MTU_CODES[1024])

    async def message(src, qp, arm_cqn):
        await queues[CQ_QUEUES[arm_cqn]].arm(arm_cqn, ARM_ANY)
        env.post_message(src, qp, SEND, 256)
        await env.ring(src, qp)
        await env.drain()

    # A receive completion on queue 1 and a send completion on queue 2
    await message("A", qa, 60)
    _match(env, queues, {1: [(EV_COMPLETION, 60, 0)]}, "receive CQ 60")
    await message("B", qb, 61)
    _match(env, queues, {2: [(EV_COMPLETION, 61, 0)]}, "send CQ 61")

    # Queue 1 now holds one unread entry: one more fits, two are dropped, queue 2 goes on
    for _ in range(3):
        await message("A", qa, 60)
    await message("B", qb, 61)
    await env.expect_counter("B", "CntEventDrops", 2)
    _match(env, queues, {1: [(EV_COMPLETION, 60, 0)], 2: [(EV_COMPLETION, 61, 0)]}, "queue 1 full")
    await queues[1].consume()
    await message("A", qa, 60)
    _match(env, queues, {1: [(EV_COMPLETION, 60, 0)]}, "queue 1 consumed")

    # SQ_DRAINED of QP 211 goes to the queue of its send CQ
    await env.b.modify_qp(qb, SQD)
    waited = 0.0
    while not _entry_waiting(queues[2]) and waited < 200_000.0:
        await env.sim.sleep(1_000.0)
        waited += 1_000.0
    await env.sim.sleep(2_000.0)
    _match(env, queues, {2: [(EV_SQ_DRAINED, 211, 0)]}, "SQD on QP 211")
    await env.b.modify_qp(qb, RTS)

    # A WRITE with a bad R_Key moves QP 213 to ERR: its QP_FATAL goes to queue 3, that of send CQ 62,
    # and not to queue 0 of its receive CQ 63
    bad = env.b.reg_mr(512)
    good_key, bad.key = bad.key, bad.key ^ 0x01
    rec = env.post_message("A", qc, WRITE, 512, dst_mr=bad)
    bad.key = good_key
    rec.expect_status, rec.may_be_lost = 10, True
    await env.ring("A", qc)
    await env.drain()
    _match(env, queues, {3: [(EV_QP_FATAL, 213, 4)]}, "remote access error on QP 213")

    if monitor is not None:
        for queue in queues:
            check_event_writes(env, monitor, queue, _cq_ranges(env.b))
    await env.finish()


async def msi_at_issue(env, build, hold_ns=600.0):
    """B's event entries and MSIs go on AXI write IDs 16 to 31. Once an entry's data reaches the
    host, the host holds every B response for 600 ns, and software writes a register meanwhile. The
    MSI is issued after the entry's B, carries an MSI_DATA written while the B was held, and is not
    issued at all when MSI_EN was cleared meanwhile."""
    await env.setup()
    queues, monitors = await _events_setup(env, "B")
    # A model pair has no host port, so only the events themselves are checked there
    queue, monitor = queues["B"], monitors.get("B")
    qa, _ = await env.connect(SVC_RC, 216, 217, cqn_a=44, cqn_b=45, mtu=MTU_CODES[1024])
    side = env.sides["B"]
    entry_lo, entry_hi = queue.base, queue.base + (EVENT_BYTES << queue.log_size)

    # The B hold starts in the write of the entry's data, before its B is queued
    held_until = [0.0]
    note_write = side.host.note_write if monitor is not None else None

    def note_and_hold(addr, data):
        note_write(addr, data)
        if entry_lo <= addr < entry_hi:
            held_until[0] = env.sim.now() + hold_ns

    def pauses():
        while True:
            yield env.sim.now() < held_until[0]

    if monitor is not None:
        side.host.note_write = note_and_hold
        side.ram_write.b_channel.set_pause_generator(pauses())

    async def event(label, change, msi):
        start = env.sim.now()
        await queue.arm(45, ARM_ANY)
        env.post_message("A", qa, SEND, 256)
        await env.ring("A", qa)
        waited = 0.0
        while monitor is not None and held_until[0] < start and waited < 100_000.0:
            await env.sim.sleep(15.0)
            waited += 15.0
        if change is not None:
            await change()
        await env.drain()
        await env.sim.sleep(2 * hold_ns)
        _events_match(env, queue, [(EV_COMPLETION, 45, 0)], label)
        if monitor is None:
            return
        check_event_writes(env, monitor, queue, _cq_ranges(env.b), since=start, msi_expected=msi,
                           until=env.sim.now())
        line = queue.msi_addr & ~0x3F
        msis = monitor.within([(line, line + 64)], start)
        if len(msis) != int(msi):
            env.problems.add(f"{label}: {len(msis)} MSIs, expected {int(msi)}")
        for write in monitor.within([(entry_lo, entry_hi)], start) + msis:
            if write["id"] < 16:
                env.problems.add(f"{label}: event write at {write['addr']:#x} on AXI ID {write['id']}")

    async def new_data():
        queue.msi_data ^= 0x00770000
        await env.b.dev.reg_write(queue.reg(REG_MSI_DATA), queue.msi_data)

    async def msi_off():
        await queue.control(True, msi=False)

    await event("registers unchanged", None, True)
    await event("MSI_DATA written while the B is held", new_data, True)
    await event("MSI_EN cleared while the B is held", msi_off, False)
    await queue.control(True, msi=True)
    await event("MSI_EN set again", None, True)
    await env.finish()


SCENARIOS_EVENTS = {
    "cq_events_eqn": (cq_events_eqn, {}),
    "msi_at_issue": (msi_at_issue, {}),
}
