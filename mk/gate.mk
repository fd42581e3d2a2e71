# The synthesized engine in the simulator, started from unknown values

GATE_DIR := $(abspath $(BUILD_DIR))/gate
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS := $(sort $(wildcard $(GATE_CELL_DIR)/*_RVT_TT_*.v)) $(GATE_CELL_DIR)/empty.v

.PHONY: gate-reset

# The netlist of make synth with the platform's cell models and our RAM models
gate-reset:
	mkdir -p $(GATE_DIR)
	printf '%s\n' $(GATE_CELLS) $(addprefix $(abspath rtl)/,$(MACRO_FILES)) \
	  $(abspath rtl/pkg/cps_pkg.sv) $(abspath $(SYNTH_DIR))/$(TOP)/netlist.v \
	  $(abspath dv/gate/cps_reset_from_x_tb.sv) > $(GATE_DIR)/reset_from_x.f
	cd $(GATE_DIR) && $(call gate_sim_run,reset_from_x.f,cps_reset_from_x_tb) \
	  > reset_from_x.log 2>&1 || { tail -n 20 $(GATE_DIR)/reset_from_x.log; exit 1; }
	grep "reset_from_x:" $(GATE_DIR)/reset_from_x.log
