"""Model against model through the link model: checks the environment, capture and tshark path."""

import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(DV))

from env.env import Env  # noqa: E402
from env.link import Capture, tshark_check  # noqa: E402
from env.runner_support import build_dir  # noqa: E402
from env.scenarios import PERF, SCENARIOS, config_for  # noqa: E402
from model import packet as pk  # noqa: E402


def run_scenario(name, seed=1, shadowed=False, **overrides):
    fn, cfg = config_for(name, seed=seed, **overrides)
    cfg.capture = str(build_dir() / "model" / f"{name}{'_shadowed' if shadowed else ''}.pcap")
    env = Env.model_pair(cfg, shadowed=shadowed)
    env.sim.run_main(fn(env, {}), until_ns=200_000_000.0)
    return env


# Scenarios whose rule the endpoint model does not follow yet
MODEL_KNOWN = {}


@pytest.mark.parametrize("name", [pytest.param(n, marks=[pytest.mark.known_issue(reason=MODEL_KNOWN[n])]
                                               if n in MODEL_KNOWN else []) for n in sorted(SCENARIOS)])
def test_model_pair(name):
    run_scenario(name)


# The recovery scenarios with each model shadowed as an engine is, so the shadow's following of
# rewinds, timeouts and RNR waits is tested against an endpoint known to keep the rules
SHADOWED = ["lossy_random", "lossy_random_long", "nak_in_wrapped_message", "lost_ack", "lost_nak", "retry_exhaustion", "rnr_exhaustion",
            "rnr_srq_back_to_back", "rnr_ignores_seq_nak", "ack_range", "gaps_on_two_qps", "basic_ops", "duplicates",
            "read_atomic_basic", "read_psn_wrap", "read_duplicate_mid_response", "atomic_duplicate",
            "atomics_seventeen_qps", "rd_errors", "owed_ack_after_duplicate", "rnr_flag_before_read",
            "one_retry_per_lost_read_response", "lossy_random_rd", "atomics_every_mtu", "lossy_random_atomics",
            "duplicate_read_behind_atomics",
            "err_under_traffic", "err_on_srq", "err_mid_message", "fatal_then_flush", "flush_full_cq",
            "sqd_under_traffic", "sqe_uc_ud", "qp_recreate", "local_invalidate", "srq_limit", "host_error_outcomes",
            "uc_ud_send_completions"]


@pytest.mark.parametrize("name", SHADOWED)
def test_model_shadowed(name):
    run_scenario(name, shadowed=True)


# Requester NAK tests of the top level that the endpoint model passes as well. The others depend on
# the engine's own timing, such as a scheduler exit or a retransmission that waits for host reads.
REQUESTER_NAKS = ["error_nak_while_parked", "error_nak_during_rnr_wait", "implicit_nak_past_send_point_read"]


@pytest.mark.parametrize("name", REQUESTER_NAKS)
def test_model_requester_naks(name):
    from env.env import Config
    from env.scen_requester_naks import SCENARIOS_REQUESTER_NAKS

    fn, extra = SCENARIOS_REQUESTER_NAKS[name]
    cfg = Config(seed=1, **extra)
    cfg.capture = str(build_dir() / "model" / f"{name}.pcap")
    env = Env.model_pair(cfg)
    env.sim.run_main(fn(env, {}), until_ns=200_000_000.0)


@pytest.mark.perf
@pytest.mark.parametrize("name", sorted(PERF))
def test_model_perf(name):
    env = run_scenario(name)
    for key, value in env.result.items():
        print(f"RESULT model.{name}.{key} {value:.2f} {'Gb/s' if 'gbps' in key else 'Mpps'}")


def test_tshark_flags_a_malformed_packet(tmp_path):
    good = pk.encode(pk.Packet(opcode=pk.RC | pk.SEND_ONLY, psn=5, dest_qp=9, payload=b"abcd"))
    bad = good[:14]
    capture = Capture()
    capture.add(0.0, "AB", good)
    capture.add(10.0, "AB", bad)
    path = tmp_path / "bad.pcap"
    capture.write(path)
    problems = tshark_check(path, capture.records, [(0x04, 5, 0xFFFF, 9), (0x04, 5, 0xFFFF, 9)])
    assert any("frame 2" in p for p in problems), problems
    assert not any("frame 1" in p for p in problems), problems


def test_tshark_flags_a_wrong_field(tmp_path):
    good = pk.encode(pk.Packet(opcode=pk.RC | pk.WRITE_ONLY, psn=77, dest_qp=3, reth=(0x1000, 0x55, 4),
                               payload=b"wxyz"))
    capture = Capture()
    capture.add(0.0, "AB", good)
    path = tmp_path / "one.pcap"
    capture.write(path)
    assert tshark_check(path, capture.records, [(0x0A, 77, 0xFFFF, 3)]) == []
    assert tshark_check(path, capture.records, [(0x0A, 78, 0xFFFF, 3)])


def test_rnr_delays_follow_the_specification():
    from model.endpoint import rnr_ticks

    # ticks of 4.096 us from the interface specification's RNR NAK timer table
    table = {0: 160000, 1: 3, 2: 5, 3: 8, 4: 10, 5: 15, 8: 40, 9: 59, 11: 118, 13: 235, 15: 469, 16: 625,
             17: 938, 19: 1875, 24: 10000, 27: 30000, 28: 40000, 31: 120000}
    assert {code: rnr_ticks(code) for code in table} == table
