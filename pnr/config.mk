# one config for every unit, chosen by UNIT (the module name) and UNIT_NETLIST
export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export SDC_FILE = $(PROJECT_HOME)/syn/mft_top.sdc

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(BC_ADDITIONAL_LIBS)

# RAM macros
MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 fakeram7_64x21 fakeram7_256x32 \
  fakeram7_256x256 fakeram7_2048x39
# The 128x64 register file's abstract starts its M4 supply rectangles at 0.048 um, so the signal
# pins beside them are 24 nm from their corners and no wire onto such a pin meets the corner
# spacing. Its 64x64 and 32x46 siblings start them at 0.096 um, and layout reads a copy of the
# abstract, in MACRO_LEF_DIR, that does the same.
macro_lef = $(firstword $(wildcard $(MACRO_LEF_DIR)/$(1).lef) $(PLATFORM_DIR)/lef/$(1).lef)
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(call macro_lef,$(macro)))
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export BC_ADDITIONAL_LIBS = $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# floorplan
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Every unit has thousands of ports, far more than its edge holds at the usual pin pitch, so
# pins take every track on two layers in each direction.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Hold is repaired to 20 ps rather than to zero so that the small shifts of routing and
# extraction leave it positive at the fast corner.
export HOLD_SLACK_MARGIN = 20
export POST_FINAL_REPORT_TCL = $(PROJECT_HOME)/pnr/corners.tcl
export POST_CTS_TCL = $(PROJECT_HOME)/pnr/hold.tcl
