# Unit tests on the simulator with assertions, every bound checker attached
#
# These are the cocotb tests that make test runs on Verilator. CPS_SIM picks the run script in
# tools/, and the results land beside Verilator's under $(BUILD_DIR)/sim. The set took 73 s of wall
# time with eight workers and 97 s with four, on a shared eight-core machine. The test times add
# up to about 220 s, and the context cache test alone takes about 50 s.

.PHONY: test-sva

test-sva:
	CPS_SIM=$(SIM_TOOL) CPS_BUILD_DIR=$(abspath $(BUILD_DIR)) $(PYTHON) -m pytest -n $(JOBS) \
	  --junitxml=$(BUILD_DIR)/test-sva-results.xml dv/unit

# The formal properties also stand as concurrent SVA in cps_psn_cmp_chk and cps_ctx_lock_chk. These
# unit tests hold the two modules, so make formal runs them here with the checkers bound.
SVA_FORMAL_TESTS := dv/unit/ctx/test_ctx.py::test_ctx dv/unit/rsp/test_rsp.py::test_rsp

.PHONY: test-sva-formal

test-sva-formal:
	CPS_SIM=$(SIM_TOOL) CPS_BUILD_DIR=$(abspath $(BUILD_DIR)) $(PYTHON) -m pytest -n 2 \
	  --junitxml=$(BUILD_DIR)/test-sva-formal-results.xml $(SVA_FORMAL_TESTS)
