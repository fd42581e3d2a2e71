# Mutant runs: each row of dv/mutants/mutants.csv is planted in a copy of rtl/
# and run against its own unit test. A unit joins MUTANT_UNITS in the landing
# where its unit tests first pass.

MUTANT_UNITS ?= pkt dbc ctx sch rsp dma
MUTANT_TIMEOUT ?= 300
MUTANT_RUN := $(PYTHON) dv/mutants/run.py --build $(abspath $(BUILD_DIR))/mutants --jobs $(JOBS)

.PHONY: mutants mutants-equiv

mutants:
	$(MUTANT_RUN) --timeout $(MUTANT_TIMEOUT) --units $(MUTANT_UNITS)

# The equivalence proofs of the surviving rows, which take longer than CI allows
mutants-equiv:
	$(MUTANT_RUN) --prove --units $(MUTANT_UNITS)
