# Commands of the synthesis, simulation, router and equivalence tools.
# Included by the top Makefile; the rest of the project calls these variables only.

SYNTH_TOOL ?= gatesyn
SIM_TOOL ?= poppy

# Synthesis lint: refuses latches, combinational loops, undriven and multiply driven nets.
# $(1) is the top, $(2) the file list, $(3) the parameter overrides as NAME=VALUE words.
synth_lint = $(SYNTH_TOOL) lint --top $(1) --rules chip --no-latches $(addprefix -G ,$(3)) -F $(2)

# Simulation with assertions: $(1) file list, $(2) top, $(3) seed.
sim_run = $(SIM_TOOL) sim -F $(1) --top $(2) --seed $(3)
