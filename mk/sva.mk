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
