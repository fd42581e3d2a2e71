# cps_engine build and test targets

BUILD_DIR ?= build
PYTHON ?= python3
JOBS ?= $(shell nproc)

include tools/tools.mk
include mk/model.mk
include mk/formal.mk
include mk/sva.mk
include mk/synth.mk
include mk/pnr.mk
include mk/gate.mk
include mk/mutants.mk
include mk/coverage.mk

TOP := cps_engine
# File lists name files relative to rtl/, so every tool runs there
DESIGN_F := cps_engine.f
CHECK_F := cps_chk.f
MACRO_FILES := $(shell cat rtl/common/macros.f)
LINT_CFG := lint/verilator.vlt
# Open tools that CI runs; tools/tools.mk adds ours and checks them all in tools-check
CI_TOOLS := verilator slang verible-verilog-format tshark shuf flock timeout eqy

PARAMS_default :=
PARAMS_min := CTX_ENTRIES=32 MAX_QPS=64 RESP_RESOURCES=1 XLATE_ENTRIES=64
PARAMS_max := CTX_ENTRIES=1024 MAX_QPS=65536 RESP_RESOURCES=16 XLATE_ENTRIES=2048
BUILDS := default min max

VERILATOR_LINT := verilator --lint-only -Wall --timing --top-module $(TOP)
# Waived for slang: a cast that is only useless at some parameter values, and a default arm in
# a unique case, which we keep so that an unexpected value still gives a defined result.
SLANG_LINT := slang --top $(TOP) -Wextra -Wno-useless-cast -Wno-case-redundant-default \
  --error-limit=50

.PHONY: all ci lint elab test perf model formal format format-check clean

all: ci

# The suite runs once, with coverage, and make coverage reports from those runs
ci: lint elab
	CPS_COVERAGE=1 $(MAKE) test
	$(MAKE) formal coverage mutants

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	cd rtl && $(VERILATOR_LINT) $(addprefix -G,$(PARAMS_$*)) $(LINT_CFG) -f $(DESIGN_F) -f $(CHECK_F)
	cd rtl && $(SLANG_LINT) $(addprefix -G,$(PARAMS_$*)) -f $(DESIGN_F) -f $(CHECK_F)

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	cd rtl && $(call synth_lint,$(TOP),$(DESIGN_F),$(PARAMS_$*),$(MACRO_FILES))

test:
	CPS_BUILD_DIR=$(abspath $(BUILD_DIR)) $(PYTHON) -m pytest -n $(JOBS) -m "not perf" \
	  --junitxml=$(BUILD_DIR)/test-results.xml dv

# The log is kept, and the run's own exit status is the target's, so a missed target fails it
perf:
	mkdir -p $(BUILD_DIR)
	CPS_BUILD_DIR=$(abspath $(BUILD_DIR)) $(PYTHON) -m pytest -m perf -s dv > $(BUILD_DIR)/perf.log 2>&1; \
	  status=$$?; cat $(BUILD_DIR)/perf.log; exit $$status

format:
	verible-verilog-format --inplace $(shell find rtl dv -name '*.sv')

format-check:
	@for file in $(shell find rtl dv -name '*.sv'); do \
	  verible-verilog-format --verify $$file > /dev/null || { echo "format: $$file"; failed=1; }; \
	done; exit $${failed:-0}

clean:
	rm -rf $(BUILD_DIR)
