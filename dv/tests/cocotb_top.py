"""cocotb tests of cps_tb_top: two engines, the link model and the shadow models."""

import json
import os
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV))

from env import link as ln  # noqa: E402
from env.rtl import rtl_pair, reset_both, start_clock  # noqa: E402
from env.runner_support import build_dir  # noqa: E402
from env.scenarios import PERF, SCENARIOS, config_for  # noqa: E402
from env.scen_defects import SCENARIOS_DEFECTS  # noqa: E402
from env.scen_load import SCENARIOS_LOAD  # noqa: E402
from env.scen_hosterr import SCENARIOS_HOSTERR  # noqa: E402
from env.scen_responder import SCENARIOS_RESPONDER  # noqa: E402
from env.scen_requester import SCENARIOS_REQUESTER  # noqa: E402
from model import packet as pk  # noqa: E402
from model.endpoint import SVC_RC  # noqa: E402

BUILD = json.loads(os.environ.get("CPS_BUILD_PARAMS", "{}"))
BUILD_NAME = os.environ.get("CPS_BUILD_NAME", "default")
WATCHDOG_CYCLES = {"large_messages": 3_000_000, "busy_qps": 3_000_000, "lossy_rc": 3_000_000,
                   "perf_write_throughput": 6_000_000, "perf_message_rate_inline": 6_000_000,
                   "perf_message_rate_dma": 6_000_000, "perf_message_rate_shared": 6_000_000,
                   "lossy_random": 2_000_000, "lossy_random_long": 6_000_000, "perf_recovery": 3_000_000,
                   "read_large": 3_000_000, "reads_outstanding": 3_000_000, "lossy_random_rd": 2_000_000,
                   "lossy_random_atomics": 2_000_000, "lossy_reads_atomics_mixed": 2_000_000, "read_large_every_mtu": 3_000_000,
                   "long_read_16m_beside_others": 3_000_000, "send_last_over_mtu": 60_000,
                   "atomic_nak_keeps_msn": 60_000, "doubled_atomic_nak": 60_000,
                   "doubled_read_nak": 60_000, "doubled_error_naks": 300_000,
                   "create_qp_clears_run_time_fields": 60_000,
                   "qp_limit_lowered_and_restored": 100_000, "dereg_failed_key_write": 100_000,
                   "event_writes_on_completion_ids": 60_000, "msi_waits_for_entry_b": 150_000,
                   "msi_registers_at_issue": 80_000,
                   "msi_registers_swept": 600_000, "flushes_after_access_errors": 150_000,
                   "acks_in_order_across_rewind": 150_000, "access_nak_under_load": 300_000,
                   "late_responses_under_load": 900_000, "access_nak_three_rounds": 450_000}


async def watchdog(dut, cycles, name, env=None):
    await ClockCycles(dut.clk, cycles)
    detail = ""
    if env is not None:
        waiting = {k: v for k, v in env.outstanding().items() if v > 0}
        detail = f"; completions still awaited {waiting}; problems so far: {list(env.problems[:20])}"
        # keep the capture of a run that hangs, for its debugging
        env.capture.write(Path(env.cfg.capture))
    raise AssertionError(f"{name}: cycle watchdog expired after {cycles} cycles{detail}")


async def run_scenario(dut, name, **overrides):
    fn, cfg = config_for(name, seed=int(os.environ.get("CPS_SEED", "1")), max_qps=BUILD.get("MAX_QPS", 65536),
                         **overrides)
    cfg.capture = str(build_dir() / "sim" / f"tb_{BUILD_NAME}" / f"{name}.pcap")
    await start_clock(dut)
    await reset_both(dut)
    env = rtl_pair(dut, cfg)
    dog = cocotb.start_soon(watchdog(dut, WATCHDOG_CYCLES.get(name, 500_000), name, env))
    try:
        await fn(env, BUILD)
    finally:
        dog.cancel()
        # the capture is kept for a run that stopped early, such as one the watchdog ended
        env.capture.write(cfg.capture)
        # figures are reported even when a check of the same run failed
        result = getattr(env, "result", None)
        if result:
            for key, value in result.items():
                print(f"RESULT {name}.{key} {value:.3f} {_unit(key)}")
            if os.environ.get("CPS_RESULT_FILE"):
                Path(os.environ["CPS_RESULT_FILE"]).write_text(json.dumps(result))
    return env


def _unit(key):
    return "Gb/s" if "gbps" in key else "Mpps" if "mpps" in key else "us" if key.endswith("_us") else \
        "cycles" if key.endswith("_cycles") else "count"


def _make(name):
    @cocotb.test(name=f"test_{name}")
    async def scenario_test(dut):
        await run_scenario(dut, name)

    return scenario_test


SCENARIOS.update(SCENARIOS_DEFECTS)
SCENARIOS.update(SCENARIOS_LOAD)
SCENARIOS.update(SCENARIOS_HOSTERR)
SCENARIOS.update(SCENARIOS_RESPONDER)
SCENARIOS.update(SCENARIOS_REQUESTER)

for _name in list(SCENARIOS) + list(PERF):
    globals()[f"test_{_name}"] = _make(_name)


# ----------------------------------------------------------------------- ports
def _outputs(dut, prefix):
    names = ["s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
             "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
             "m_axis_tx_tvalid", "s_axis_rx_tready"]
    return {n: getattr(dut, f"{prefix}_{n}") for n in names}


def _drive_idle(dut):
    for prefix in ("a", "b"):
        for name in ("s_axil_awvalid", "s_axil_wvalid", "s_axil_bready", "s_axil_arvalid", "s_axil_rready",
                     "m_axi_awready", "m_axi_wready", "m_axi_bvalid", "m_axi_arready", "m_axi_rvalid",
                     "m_axis_tx_tready", "s_axis_rx_tvalid"):
            getattr(dut, f"{prefix}_{name}").value = 0


@cocotb.test()
async def test_ports_in_reset(dut):
    """Every valid and ready output is low in reset, and each input port accepts a transfer in the
    first cycle after the reset synchronizer lets go."""
    await start_clock(dut)
    _drive_idle(dut)
    dut.a_rst_n.value = 0
    dut.b_rst_n.value = 0
    for _ in range(16):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for prefix in ("a", "b"):
            high = [n for n, s in _outputs(dut, prefix).items() if s.value.is_resolvable and int(s.value)]
            assert not high, f"{prefix}: outputs high in reset: {high}"
    await RisingEdge(dut.clk)
    await _first_cycle_access(dut, "a", release_both=True)


async def _first_cycle_access(dut, prefix, release_both=False):
    """Release reset with AXI4-Lite write and read and an RX beat offered, and host R and B
    expected ready; each must be taken within the synchronizer delay plus one cycle."""
    sig = lambda n: getattr(dut, f"{prefix}_{n}")  # noqa: E731
    packet = pk.encode(pk.Packet(opcode=pk.RC | pk.SEND_ONLY, psn=1, dest_qp=3, dlid=0x1234, payload=b"1234"))
    offers = {
        "s_axil_awready": ("s_axil_awvalid", dict(s_axil_awaddr=0x0010, s_axil_awprot=0)),
        "s_axil_wready": ("s_axil_wvalid", dict(s_axil_wdata=0x0004_1234, s_axil_wstrb=0xF)),
        "s_axil_arready": ("s_axil_arvalid", dict(s_axil_araddr=0x0000, s_axil_arprot=0)),
        "s_axis_rx_tready": ("s_axis_rx_tvalid", dict(s_axis_rx_tdata=int.from_bytes(packet.ljust(64, b"\0"), "little"),
                                                      s_axis_rx_tkeep=(1 << len(packet)) - 1, s_axis_rx_tlast=1,
                                                      s_axis_rx_tuser=0)),
    }
    for ready, (valid, fields) in offers.items():
        for name, value in fields.items():
            sig(name).value = value
        sig(valid).value = 1
    sig("s_axil_bready").value = 1
    sig("s_axil_rready").value = 1
    sig("m_axis_tx_tready").value = 1
    await FallingEdge(dut.clk)
    sig("rst_n").value = 1
    if release_both:
        dut.b_rst_n.value = 1
    taken = {}
    got_b = got_r = False
    for cycle in range(1, 48):
        await FallingEdge(dut.clk)
        for ready, (valid, _) in offers.items():
            if ready not in taken and int(sig(ready).value):
                taken[ready] = cycle
        for ready in ("m_axi_rready", "m_axi_bready"):
            if ready not in taken and int(sig(ready).value):
                taken[ready] = cycle
        got_b |= bool(int(sig("s_axil_bvalid").value))
        if int(sig("s_axil_rvalid").value):
            got_r = True
            assert int(sig("s_axil_rdata").value) == 0x43500100, "ID register read in the first cycle"
        await RisingEdge(dut.clk)
        for ready, (valid, _) in offers.items():
            if ready in taken:
                sig(valid).value = 0
    late = {n: c for n, c in taken.items() if c > 3}
    missing = set(offers) | {"m_axi_rready", "m_axi_bready"}
    missing -= set(taken)
    assert not missing and not late, f"{prefix}: not taken {sorted(missing)}, taken late {late} (cycles after release)"
    assert got_b and got_r, f"{prefix}: AXI4-Lite write answered {got_b}, read answered {got_r}"


@cocotb.test()
async def test_reset_engine_mid_traffic(dut):
    """Engine A alone is reset while it sends. Its outputs stay low in reset, an AXI4-Lite write and
    read and an RX packet queued during reset are taken within three cycles of the release, and after
    software re-creates its objects new QPs on both sides run clean while B keeps its state."""
    fn, cfg = config_for("basic_ops", max_qps=BUILD.get("MAX_QPS", 65536))
    cfg.capture = str(build_dir() / "sim" / f"tb_{BUILD_NAME}" / "reset_mid_traffic.pcap")
    await start_clock(dut)
    await reset_both(dut)
    env = rtl_pair(dut, cfg)
    dog = cocotb.start_soon(watchdog(dut, 1_500_000, "reset_mid_traffic"))
    await env.setup()
    qa, qb = await env.connect(SVC_RC, 2, 3, mtu=1)
    for i in range(16):
        env.post_message("A", qa, (0, 1, 3, 4)[i % 4], 700 + 50 * i)
    await env.ring("A", qa)
    await ClockCycles(dut.clk, 900)
    dut.a_rst_n.value = 0
    for _ in range(20):
        await RisingEdge(dut.clk)
        await ReadOnly()
        high = [n for n, s in _outputs(dut, "a").items() if int(s.value)]
        assert not high, f"a: outputs high in reset: {high}"
    await FallingEdge(dut.clk)
    side = env.sides["A"]
    side.axil.init_write(0x0010, (0x0011).to_bytes(4, "little"))
    side.axil.init_read(0x0000, 4)
    probe = pk.encode(pk.Packet(opcode=pk.RC | pk.SEND_ONLY, psn=1, dest_qp=1, dlid=0x7777, payload=b"rst!"))
    side.rx.send_nowait(ln_frame(probe))
    monitor = cocotb.start_soon(_first_handshakes(dut, "a"))
    dut.a_rst_n.value = 1
    taken = await monitor
    late = {n: c for n, c in taken.items() if c is None or c > 3}
    assert not late, f"a: first transfers after reset release came late or never: {late}"

    # A's software and shadow start over; old QPs leave the checks
    for name in ("A", "B"):
        env.sides[name].driver.qps.clear()
    env.intent.messages.clear()
    old = side.driver
    side.renew(env, previous=old)
    await side.driver.init()
    env.next_ahn = 40
    qa, qb = await env.connect(SVC_RC, 12, 13, mtu=2, cqn_a=3, cqn_b=3)
    for i in range(8):
        env.post_message("A", qa, (0, 1, 3, 4)[i % 4], 300 + 90 * i)
        env.post_message("B", qb, (0, 3)[i % 2], 500)
    await env.ring("A", qa)
    await env.ring("B", qb)
    await env.drain()
    await env.finish(counters=False)
    dog.cancel()


def ln_frame(data):
    from cocotbext.axi import AxiStreamFrame

    return AxiStreamFrame(data, tuser=0)


async def _first_handshakes(dut, prefix):
    """Cycles from reset release to the first handshake on each engine input port."""
    sig = lambda n: getattr(dut, f"{prefix}_{n}")  # noqa: E731
    pairs = {"s_axil_aw": ("s_axil_awvalid", "s_axil_awready"), "s_axil_w": ("s_axil_wvalid", "s_axil_wready"),
             "s_axil_ar": ("s_axil_arvalid", "s_axil_arready"), "s_axis_rx": ("s_axis_rx_tvalid", "s_axis_rx_tready")}
    taken = {n: None for n in pairs}
    for cycle in range(1, 16):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name, (valid, ready) in pairs.items():
            if taken[name] is None and int(sig(valid).value) and int(sig(ready).value):
                taken[name] = cycle
    return taken


@cocotb.test()
async def test_random_initial_state(dut):
    """basic_ops from a random initial state (the run gives +verilator+rand+reset+2 and a seed)."""
    await run_scenario(dut, "basic_ops")


from env.scen_requester_naks import SCENARIOS_REQUESTER_NAKS  # noqa: E402

SCENARIOS.update(SCENARIOS_REQUESTER_NAKS)
for _name in SCENARIOS_REQUESTER_NAKS:
    globals()[f"test_{_name}"] = _make(_name)


# ------------------------------------------------- MSNs after failed requests
from env.scen_failed_msn import SCENARIOS_FAILED_MSN  # noqa: E402

WATCHDOG_CYCLES.update({"failed_reads_two_qps": 100_000, "failed_atomics_two_qps": 600_000,
                        "requests_behind_failed_read": 600_000, "failed_read_copy_back_to_back": 200_000})
SCENARIOS.update(SCENARIOS_FAILED_MSN)
for _name in SCENARIOS_FAILED_MSN:
    globals()[f"test_{_name}"] = _make(_name)


# ------------------------------------------- MSI registers under a slow host
from env.scen_msi_held_aw import SCENARIOS_MSI_HELD_AW  # noqa: E402

WATCHDOG_CYCLES.update({"msi_enable_held_aw": 1_500_000, "msi_data_held_aw": 1_500_000})
SCENARIOS.update(SCENARIOS_MSI_HELD_AW)
for _name in SCENARIOS_MSI_HELD_AW:
    globals()[f"test_{_name}"] = _make(_name)


# ------------------------------ implicit NAKs for a READ or atomic at una_psn
from env.scen_implicit_gap import SCENARIOS_IMPLICIT_GAP  # noqa: E402

SCENARIOS.update(SCENARIOS_IMPLICIT_GAP)
for _name in SCENARIOS_IMPLICIT_GAP:
    globals()[f"test_{_name}"] = _make(_name)


# ------------------------------------- error NAKs to rewound, draining or parked QPs
from env.scen_error_nak_states import SCENARIOS_ERROR_NAK_STATES  # noqa: E402

WATCHDOG_CYCLES.update({"error_nak_quantum_spent": 600_000, "error_nak_query_qp": 600_000,
                        "error_nak_leaving_for_park": 600_000})
SCENARIOS.update(SCENARIOS_ERROR_NAK_STATES)
for _name in SCENARIOS_ERROR_NAK_STATES:
    globals()[f"test_{_name}"] = _make(_name)


# ------------------------------------------ error NAKs swept over QP states
from env.scen_error_nak_sweep import SCENARIOS_ERROR_NAK_SWEEP  # noqa: E402

WATCHDOG_CYCLES.update({"error_nak_state_sweep": 1_500_000, "error_nak_state_sweep_long": 6_000_000})
SCENARIOS.update(SCENARIOS_ERROR_NAK_SWEEP)
for _name in SCENARIOS_ERROR_NAK_SWEEP:
    globals()[f"test_{_name}"] = _make(_name)


# ------------------------------------ MSNs around failed READs and atomics
from env.scen_msn_after_failure import SCENARIOS_MSN_AFTER_FAILURE  # noqa: E402

WATCHDOG_CYCLES.update({"failed_atomics_right_and_bounds": 600_000, "failed_reads_three_qps": 300_000,
                        "failed_read_behind_reads": 200_000, "failed_read_copy_while_busy": 400_000,
                        "request_behind_failed_read_swept": 1_500_000})
SCENARIOS.update(SCENARIOS_MSN_AFTER_FAILURE)
for _name in SCENARIOS_MSN_AFTER_FAILURE:
    globals()[f"test_{_name}"] = _make(_name)


# ------------------------------- error NAKs at READs and atomics after rewinds and exits
from env.scen_error_nak_read import SCENARIOS_ERROR_NAK_READ  # noqa: E402

SCENARIOS.update(SCENARIOS_ERROR_NAK_READ)
for _name in SCENARIOS_ERROR_NAK_READ:
    globals()[f"test_{_name}"] = _make(_name)
