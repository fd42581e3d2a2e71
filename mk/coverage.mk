# Line and branch coverage of rtl/ from the runs of make test
#
# With CPS_COVERAGE=1 in its environment, make test builds every model with Verilator's line and
# user coverage into $(BUILD_DIR)/cov/sim, and each run leaves its coverage.dat beside its results.
# make coverage only merges and reports, so the suite runs once.

COVERAGE_DIR := $(abspath $(BUILD_DIR))/cov
COVERAGE_TOOLS := verilator_coverage

.PHONY: coverage coverage-tools

coverage: coverage-tools
	$(PYTHON) dv/coverage/report.py $(COVERAGE_DIR)/sim $(COVERAGE_DIR)/report \
	  --exclusions dv/coverage/exclusions.txt --known doc/known_issues.rst

coverage-tools:
	@for tool in $(COVERAGE_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "coverage: $$tool not found" >&2; exit 1; }; \
	done

tools-check: coverage-tools
