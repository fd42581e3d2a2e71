# Layout of one unit on ASAP7, from its synthesized netlist
# The make target sets PNR_UNIT, PNR_NETLIST and PNR_SDC for the unit in hand.

export PLATFORM = asap7
export DESIGN_NAME = cps_$(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# Corners
# Setup is repaired at the slow corner and hold at the fast one. The RAM macros have a
# single typical library, which is read at both corners.
export CORNER = WC
export CORNERS = WC BC
export MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_2048x39 \
  fakeram_256x128 fakeram_256x64 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
# A unit has thousands of border ports (4,198 on the completion unit), so the die is sized
# for its pins as much as for its cells. Pins take every track of M4 and M5, and the core
# is filled to 30%. Macros sit on a 2 um halo, as the platform's grid for macros assumes.
export CORE_UTILIZATION = 30
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# Macros
# Each placed macro is moved by less than a track so that the router's vias land just
# outside its pins. On the receive parser's register files this took the router from
# 1,723 violations to none.
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))snap_macros.tcl

# Clock tree
# Left to itself the tree builder skews the clock by up to 270 ps where a unit has RAM
# macros, and the hold buffers on the border inputs then overran repair's buffer limit (the
# responder). A 40 ps bound keeps the tree balanced.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 40

# Repair
# Hold is repaired with 25 ps to spare, which covers the gap between the router's
# estimate and extraction at the fast corner (10 ps left the context cache's RAM write
# data 10.8 ps short after routing). Setup is repaired with 50 ps to spare, because the
# hold buffers that repair then puts on border inputs, and the routed wires, eat into
# paths that repair left just met. Hold repair after the clock tree goes on past the
# flow's own cap on buffers.
export HOLD_SLACK_MARGIN = 25
export SETUP_SLACK_MARGIN = 50
export TNS_END_PERCENT = 100
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))hold_repair.tcl
