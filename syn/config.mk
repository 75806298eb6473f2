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

# Memory macros
# The gather engine's blocks hold register files, and the PQ engine also the
# one-port RAMs of its LUT. ION_MACRO_LEFS are the copies of the macros'
# abstracts that syn/regfile_lef.py writes outside the repository before each
# layout, with their M4 rails and obstruction moved back from the pin column so
# that the router can reach every pin.
ifeq ($(words $(ION_MACRO_LEFS)),0)
$(error ION_MACRO_LEFS must name the memory abstracts made by syn/regfile_lef.py)
endif
export ADDITIONAL_LEFS = $(ION_MACRO_LEFS)
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeregfile_128x64.lib $(LIB_DIR)/fakeregfile_32x46.lib \
	$(LIB_DIR)/fakeram7_256x32.lib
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
# Every failing endpoint is repaired, not only the worst share. Repair keeps
# 20 ps of setup slack in hand, because detailed routing took up to 13 ps from
# paths that it had left at zero, among them the reset net that hold repair
# lengthens for the removal check at BC.
export TNS_END_PERCENT = 100
export SETUP_SLACK_MARGIN = 20

# Hold at the register-file tiles
# The repair after global routing times the tiles' clock pins with 50 ps of
# hold uncertainty, the SDC's 10 ps and 40 ps more, and the routed layout is
# timed with the SDC's alone. Global-route estimates make the long wires into
# the tiles' data and address pins slower than they route, and read hold
# there up to 34 ps better at BC than the routed layout, so a path that
# repair left at zero slack ended 2 ps short, and a 10 ps margin on every
# endpoint was not enough. The clock tree step's repair gets no such margin,
# because its padding on placement estimates cost setup on paths that share
# a driver with the tiles. Registers get none either, because their
# endpoints that repair left near zero gained hold in routing.
export ION_TILE_HOLD_UNCERTAINTY = 50

# Hooks
# The clock tree step starts timing the reset, the global route step pads
# hold at the tiles for its repair and takes that margin back, and the final
# report adds the slack of each corner and the routed net count.
export PRE_CTS_TCL            = $(ION_SYN_DIR)/ion_layout_reset.tcl
export PRE_GLOBAL_ROUTE_TCL   = $(ION_SYN_DIR)/ion_layout_grt_pre.tcl
export POST_GLOBAL_ROUTE_TCL  = $(ION_SYN_DIR)/ion_layout_grt_post.tcl
export POST_FINAL_REPORT_TCL  = $(ION_SYN_DIR)/ion_layout_signoff.tcl
