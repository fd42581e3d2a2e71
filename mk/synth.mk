# Synthesis at the slow corner: the whole engine, or each unit alone from the same constraints

SYNTH_DIR := $(BUILD_DIR)/synth
SYNTH_SDC := $(abspath syn/cps_engine.sdc)
SYNTH_MARGIN := $(abspath syn/synth_margin.sdc)
SYNTH_SCRIPT := $(abspath tools/synth.tcl)
SYNTH_THREADS ?= $(JOBS)
SYNTH_PARAMS ?= $(PARAMS_default)
SYNTH_UNITS := dbc ctx sch rqc txb rxp rsp rdr mtt dma cqe
# Set to keep the inner stages that guide the equivalence check (make pnr sets it)
SYNTH_STAGES ?=

# Units stay modules in the engine's netlist, so each gets its own figures
synth_comma := ,
synth_empty :=
synth_space := $(synth_empty) $(synth_empty)
SYNTH_KEEP := $(subst $(synth_space),$(synth_comma),$(addprefix cps_,$(SYNTH_UNITS)))

.PHONY: synth synth-units $(addprefix synth-,$(SYNTH_UNITS))

synth:
	mkdir -p $(SYNTH_DIR)/$(TOP)
	cd rtl && $(SYNTH_TOOL) $(SYNTH_SCRIPT) top=$(TOP) files=$(DESIGN_F) sdc=$(SYNTH_SDC) \
	  margin=$(SYNTH_MARGIN) out=$(abspath $(SYNTH_DIR))/$(TOP) keep=$(SYNTH_KEEP) threads=$(SYNTH_THREADS) \
	  $(SYNTH_PARAMS) > $(abspath $(SYNTH_DIR))/$(TOP)/synth.log 2>&1 \
	  || { tail -n 40 $(abspath $(SYNTH_DIR))/$(TOP)/synth.log; exit 1; }
	cd rtl && verilator --json-only --top-module $(TOP) -Wno-fatal -Wno-lint -Wno-style \
	  $(addprefix -G,$(SYNTH_PARAMS)) -f $(DESIGN_F) --Mdir $(abspath $(SYNTH_DIR))/tree \
	  > /dev/null
	$(PYTHON) syn/ram_report.py --tree $(SYNTH_DIR)/tree/V$(TOP).tree.json --top $(TOP) \
	  --macros $(SYNTH_DIR)/$(TOP)/macros.tsv --registers $(SYNTH_DIR)/$(TOP)/registers.txt \
	  -o $(SYNTH_DIR)/$(TOP)/ram.md
	cat $(SYNTH_DIR)/$(TOP)/results.txt $(SYNTH_DIR)/$(TOP)/parts.tsv

synth-units: $(addprefix synth-,$(SYNTH_UNITS))

$(addprefix synth-,$(SYNTH_UNITS)): synth-%:
	mkdir -p $(SYNTH_DIR)/units/$*
	cd rtl && $(SYNTH_TOOL) $(SYNTH_SCRIPT) top=cps_$* files=$*/$*.f sdc=$(SYNTH_SDC) \
	  margin=$(SYNTH_MARGIN) out=$(abspath $(SYNTH_DIR))/units/$* threads=$(SYNTH_THREADS) \
	  $(if $(SYNTH_STAGES),stages=$(abspath $(SYNTH_DIR))/units/$*/stages) \
	  > $(abspath $(SYNTH_DIR))/units/$*/synth.log 2>&1 \
	  || { tail -n 40 $(abspath $(SYNTH_DIR))/units/$*/synth.log; exit 1; }
	cat $(SYNTH_DIR)/units/$*/results.txt
