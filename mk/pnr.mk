# Layout of each unit from one config and one SDC, and timing at the slow and fast corners

PNR_DIR := $(abspath $(BUILD_DIR))/pnr
PNR_CONFIG := $(abspath syn/pnr/config.mk)
PNR_THREADS ?= 3
PNR_UNITS ?= $(SYNTH_UNITS)
TIMING_DIR := $(abspath $(BUILD_DIR))/timing

.PHONY: pnr timing timing-units $(addprefix pnr-,$(SYNTH_UNITS)) $(addprefix timing-,$(SYNTH_UNITS))

pnr: $(addprefix pnr-,$(PNR_UNITS))

$(addprefix pnr-,$(SYNTH_UNITS)): SYNTH_STAGES := 1

# The unit's netlist from synthesis is taken as it is, and the flow carries it to a routed
# and timed layout. The routed netlist is then proved equal to the RTL, and the summary is
# read from the flow's own reports. The flow is told never to remake its netlist, and so
# it would keep every stage of an earlier run as well. The unit's folder is cleared first
# to avoid that.
$(addprefix pnr-,$(SYNTH_UNITS)): pnr-%: synth-%
	rm -rf $(PNR_DIR)/$*
	mkdir -p $(PNR_DIR)/$*/results/asap7/$*/base
	cp $(abspath $(SYNTH_DIR))/units/$*/netlist.v $(PNR_DIR)/$*/results/asap7/$*/base/1_2_yosys.v
	cp $(SYNTH_SDC) $(PNR_DIR)/$*/results/asap7/$*/base/1_2_yosys.sdc
	PNR_UNIT=$* PNR_NETLIST=$(PNR_DIR)/$*/results/asap7/$*/base/1_2_yosys.v PNR_SDC=$(SYNTH_SDC) \
	  $(call pnr_flow,$(PNR_CONFIG),$(PNR_DIR)/$*,$(PNR_DIR)/$*/results/asap7/$*/base,finish) \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -n 40 $(PNR_DIR)/$*/flow.log; exit 1; }
	mkdir -p $(PNR_DIR)/$*/timing
	$(call timing_run,cps_$*,$(PNR_DIR)/$*/results/asap7/$*/base/6_final.sdc,$(PNR_DIR)/$*/timing,$(PNR_DIR)/$*/results/asap7/$*/base/6_final.def,$(PNR_DIR)/$*/results/asap7/$*/base/6_final.spef) \
	  || { tail -n 40 $(PNR_DIR)/$*/timing/timing.log; exit 1; }
	cd rtl && $(call equivalence_run,cps_$*,$*/$*.f,$(PNR_DIR)/$*/results/asap7/$*/base/6_final.v,$(abspath $(SYNTH_DIR))/units/$*/stages,$(PNR_DIR)/$*/equivalence)
	$(PYTHON) syn/pnr_summary.py --unit $* --work $(PNR_DIR)/$* --timing $(PNR_DIR)/$*/timing/summary.tsv

# Synthesized netlists with ideal clocks: setup at the slow corner, hold at the fast one. A
# negative slack or a port without both delays fails the target.
timing:
	mkdir -p $(TIMING_DIR)/$(TOP)
	$(call timing_run,$(TOP),$(SYNTH_SDC),$(TIMING_DIR)/$(TOP),$(abspath $(SYNTH_DIR))/$(TOP)/netlist.v) \
	  || { tail -n 40 $(TIMING_DIR)/$(TOP)/timing.log; exit 1; }
	$(PYTHON) syn/pnr_summary.py --unit $(TOP) --timing $(TIMING_DIR)/$(TOP)/summary.tsv

timing-units: $(addprefix timing-,$(SYNTH_UNITS))

$(addprefix timing-,$(SYNTH_UNITS)): timing-%:
	mkdir -p $(TIMING_DIR)/units/$*
	$(call timing_run,cps_$*,$(SYNTH_SDC),$(TIMING_DIR)/units/$*,$(abspath $(SYNTH_DIR))/units/$*/netlist.v) \
	  || { tail -n 40 $(TIMING_DIR)/units/$*/timing.log; exit 1; }
	$(PYTHON) syn/pnr_summary.py --unit cps_$* --timing $(TIMING_DIR)/units/$*/summary.tsv
