# Commands of the synthesis, simulation, router and equivalence tools.
# Included by the top Makefile; the rest of the project calls these variables only.

SYNTH_TOOL ?= gatesyn
SIM_TOOL ?= poppy

# Synthesis lint: refuses latches, combinational loops, undriven and multiply driven nets.
# $(1) is the top, $(2) the design file list, $(3) the parameter overrides as NAME=VALUE
# words, $(4) the RAM macro models, which are read as trusted and not judged.
synth_lint = $(SYNTH_TOOL) lint --top $(1) --rules chip --no-latches $(addprefix -G ,$(3)) \
  $(addprefix --ours ,$(4)) -f $(2)

# Simulation with assertions: $(1) file list, $(2) top, $(3) seed.
sim_run = $(SIM_TOOL) sim -f $(1) --top $(2) --seed $(3)

# Gate-level simulation without timing, from unknown register values: $(1) file list, $(2) top.
gate_sim_run = $(SIM_TOOL) sim -f $(1) --top $(2) --seed 1 -nospecify --timescale 1ns/1ps \
  --threads 1

# Static timing at both corners, by the router's own timer: $(1) top, $(2) SDC, $(3) output
# folder, $(4) a netlist, or $(4) a DEF and $(5) its SPEF for a routed design.
PNR_TOOL ?= laypnr
timing_run = TIMING_TOP=$(1) TIMING_SDC=$(2) TIMING_OUT=$(3) \
  $(if $(5),TIMING_DEF=$(4) TIMING_SPEF=$(5),TIMING_NETLIST=$(4)) \
  $(PNR_TOOL) -no_init -no_splash -threads $(PNR_THREADS) -exit $(abspath tools/timing.tcl) \
  > $(3)/timing.log 2>&1

# Equivalence of a routed unit with its RTL, run from rtl/: $(1) top, $(2) file list, $(3) the
# routed netlist, $(4) the stages folder of its synthesis, $(5) the work folder.
equivalence_run = bash $(abspath tools/equivalence.sh) $(1) $(2) $(3) $(4) $(5)

# Layout of one unit under OpenROAD-flow-scripts, with the router standing in for openroad:
# $(1) the layout config, $(2) the unit's work folder, $(3) its results folder, $(4) extra
# words for the flow's make. The netlist and SDC are placed in the results folder beforehand,
# and -o keeps the flow from running its own synthesis over them.
pnr_flow = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(1) WORK_HOME=$(2) OPENROAD_EXE=$(shell command -v $(PNR_TOOL)) \
  NUM_CORES=$(PNR_THREADS) -o $(3)/1_2_yosys.v -o $(3)/1_2_yosys.sdc $(4)

# Tools that CI runs: ours above, and the open ones that the Makefile lists in CI_TOOLS
.PHONY: tools-check
tools-check:
	@for tool in $(SYNTH_TOOL) $(CI_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "tools: $$tool not found" >&2; exit 1; }; \
	done
	@echo "tools: $(SYNTH_TOOL) $(CI_TOOLS) found"
