"""Top-level tests of MSI register changes while the host holds awready low."""

from env.events import EventQueue, WriteMonitor, event_keys
from env.scenarios import MTU_CODES, WRITE
from model.endpoint import SVC_RC
from model.events import ARM_ANY, EQ_EN, EV_COMPLETION, EVENT_BYTES, REG_EQ_CTRL, REG_MSI_DATA

SEND = 0
CYCLE_NS = 3.0
# share of the cycles in which the host takes an AW
AW_TAKE = 0.02


async def entry_data(env, host, eq_range, since, limit_ns=200_000.0):
    """Wait until the host has taken the data of an event entry written after since."""
    start = env.sim.now()
    while not any(t >= since and eq_range[0] <= a < eq_range[1] for t, a, _, _ in host.watch_log):
        if env.sim.now() - start > limit_ns:
            return False
        await env.sim.cycles(1)
    return True


async def write_port_idle(env, side, cycles=200, limit_ns=40_000.0):
    """Wait until the engine has offered no AW for cycles in a row."""
    valid = getattr(env.dut, f"{side.lower()}_m_axi_awvalid")
    quiet, start = 0, env.sim.now()
    while quiet < cycles and env.sim.now() - start < limit_ns:
        await env.sim.cycles(1)
        quiet = 0 if valid.value.is_resolvable and int(valid.value) else quiet + 1


async def msi_registers_held_aw(env, build, kinds=("MSI_EN", "MSI_DATA"), offsets=range(0, 589, 12)):
    """Event queue 1 of B has EQ_EN and MSI_EN set, and RC QP 0x31 of B has its receive CQ armed on
    it. The host takes an AW of B in about 2% of the cycles and answers writes 120 cycles after
    their data. Each try, A sends eight 4,096 B WRITEs on QP 0x36 and, once their placement has
    started, a 16 B SEND on QP 0x31, so the MSI follows writes that the host holds. Software clears
    MSI_EN 0 to 588 cycles after the host took the COMPLETION entry's data, one try each 12
    cycles, and sets it again after each try. Then it changes MSI_DATA instead. No MSI is first
    offered on AW after the write that cleared MSI_EN was answered, an MSI first offered after the
    MSI_DATA write was answered carries the new value, and one offered before the write started
    carries the old one."""
    await env.setup()
    queue = EventQueue(env, "B", 7, msi=True, eqn=1)
    await queue.start()
    monitor = WriteMonitor(env, "B")
    host = env.sides["B"].host
    eq_range = (queue.base, queue.base + (EVENT_BYTES << queue.log_size))
    host.watched += [(queue.msi_addr, queue.msi_addr + 4), eq_range]
    # the shadow writes its MSI when it raises the event, which is earlier than the engine may
    env.memory_exempt["B"] = [(queue.msi_addr, 4)]
    await env.b.create_cq(0x31, 8, eqn=1)
    qa, _ = await env.connect(SVC_RC, 0x30, 0x31, mtu=MTU_CODES[1024], cqn_a=0x30, cqn_b=0x31)
    qw, _ = await env.connect(SVC_RC, 0x35, 0x36, mtu=MTU_CODES[1024], cqn_a=0x35, cqn_b=0x36)
    env.sides["B"].pace_aw(AW_TAKE, env.cfg.seed)
    control = queue.reg(REG_EQ_CTRL)
    line = (queue.msi_addr & ~0x3F, (queue.msi_addr & ~0x3F) + 64)
    outcomes = {}

    for kind in kinds:
        for offset in offsets:
            label = f"{kind} written {offset} cycles after the entry's data"
            since = env.sim.now()
            await queue.arm(0x31, ARM_ANY)
            for _ in range(8):
                env.post_message("A", qw, WRITE, 4096)
            await env.ring("A", qw)
            while not any(w["id"] < 16 for w in monitor.writes if w["aw"] >= since):
                await env.sim.sleep(30.0)
            env.post_message("A", qa, SEND, 16)
            await env.ring("A", qa)
            if not await entry_data(env, host, eq_range, since):
                env.problems.add(f"{label}: no COMPLETION entry")
                continue
            await env.sim.sleep(offset * CYCLE_NS)
            old_data, new_data = queue.msi_data, queue.msi_data ^ 0x00770000
            started = env.sim.now()
            if kind == "MSI_EN":
                await env.b.dev.reg_write(control, queue.log_size | EQ_EN)
            else:
                await env.b.dev.reg_write(queue.reg(REG_MSI_DATA), new_data)
                queue.msi_data = new_data
            answered = env.sim.now()
            await env.drain(timeout_ns=200_000.0, settle_ns=300.0)
            await write_port_idle(env, "B")

            entries = queue.poll()
            await queue.consume()
            if event_keys(entries) != [(EV_COMPLETION, 0x31, 0)]:
                env.problems.add(f"{label}: entries {event_keys(entries)}")
            msis = monitor.within([line], since)
            data = [int.from_bytes(d[:4], "little") for t, a, n, d in host.watch_log
                    if t >= since and a == queue.msi_addr]
            if len(msis) > 1 or len(data) != len(msis):
                env.problems.add(f"{label}: {len(msis)} MSI AWs and {len(data)} MSI data beats")
                continue
            for msi, value in zip(msis, data):
                offered = msi["offered"]
                where = f"MSI first offered at {offered:.0f} ns ({(offered - answered) / CYCLE_NS:+.0f} cycles from " \
                        f"the answer of the register write)"
                if kind == "MSI_EN" and offered > answered:
                    env.problems.add(f"{label}: {where}, after MSI_EN was cleared")
                elif offered > answered and value != new_data:
                    env.problems.add(f"{label}: {where} wrote {value:#x}, after MSI_DATA became {new_data:#x}")
                elif offered < started and value != old_data:
                    env.problems.add(f"{label}: {where} wrote {value:#x}, expected {old_data:#x}")
                early = [e for e in monitor.within([eq_range], since)
                         if e["aw"] < msi["aw"] and (e["b"] is None or e["b"] >= msi["aw"])]
                if early:
                    env.problems.add(f"{label}: MSI issued at {msi['aw']:.0f} ns before the B of its entry")
            if not msis:
                outcomes.setdefault(kind, set()).add("no MSI")
            elif msis[0]["offered"] < started:
                outcomes.setdefault(kind, set()).add("MSI before the write")
            elif msis[0]["offered"] > answered:
                outcomes.setdefault(kind, set()).add("MSI after the write")
            if kind == "MSI_EN":
                await queue.control(True, True)
    # Both orders must occur, or the sweep missed the time the MSI is held
    wanted = {"MSI_EN": {"MSI before the write", "no MSI"},
              "MSI_DATA": {"MSI before the write", "MSI after the write"}}
    for kind, want in ((k, wanted[k]) for k in kinds):
        if not want <= outcomes.get(kind, set()):
            env.problems.add(f"{kind}: the tries gave {sorted(outcomes.get(kind, set()))}, expected {sorted(want)}")
    await env.finish()


async def msi_enable_held_aw(env, build):
    """Clearing MSI_EN, as above."""
    await msi_registers_held_aw(env, build, kinds=("MSI_EN",))


async def msi_data_held_aw(env, build):
    """Changing MSI_DATA, as above."""
    await msi_registers_held_aw(env, build, kinds=("MSI_DATA",))


SCENARIOS_MSI_HELD_AW = {
    "msi_enable_held_aw": (msi_enable_held_aw, dict(host_write_latency_ns=360.0, host_latency_ns=150.0)),
    "msi_data_held_aw": (msi_data_held_aw, dict(host_write_latency_ns=360.0, host_latency_ns=150.0)),
}
