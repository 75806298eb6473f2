# Ionia-EMB layout settings for OpenROAD-flow-scripts on ASAP7

ION_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# Design
# The Makefile's pnr target names the top (the block or one unit) and the
# netlist that synthesis wrote for it.
export PLATFORM         = asap7
export DESIGN_NAME     ?= ion_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SYNTH_NETLIST_FILES = $(ION_NETLIST)
export SDC_FILE         = $(ION_SYN_DIR)/ion_layout.sdc

# Corners
export CORNER  = WC
export CORNERS = WC BC

# Register-file macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeregfile_128x64.lib
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Pins
# Units laid out alone have up to some 10,000 pins (the job table crosses
# between them), so pins go on two layers each way at every track.
export IO_PLACER_H      = M4 M6
export IO_PLACER_V      = M5 M7
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 6
export PLACE_DENSITY    ?= 0.60

# Repair
# Every failing endpoint is repaired, not only the worst share.
export TNS_END_PERCENT = 100

# Hooks
# The clock tree step starts timing the reset, and the final report adds the
# slack of each corner and the routed net count.
export PRE_CTS_TCL          = $(ION_SYN_DIR)/ion_layout_reset.tcl
export POST_FINAL_REPORT_TCL = $(ION_SYN_DIR)/ion_layout_signoff.tcl
