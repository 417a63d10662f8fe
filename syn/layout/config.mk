# Handloom-TDC layout at the reduced size

export PLATFORM     = asap7
export DESIGN_NAME ?= hl_tdc
export LAYOUT_HOME := $(dir $(lastword $(MAKEFILE_LIST)))
export LAYOUT_HOME := $(abspath $(LAYOUT_HOME))

# Netlist from synthesis, given on the make command line
export SYNTH_NETLIST_FILES ?= $(error SYNTH_NETLIST_FILES must name the synthesized netlist)
export VERILOG_FILES        = $(SYNTH_NETLIST_FILES)
export SDC_FILE             = $(abspath $(LAYOUT_HOME)/../hl_tdc.sdc)

# One-port memory macros of the RAM wrappers
LAYOUT_MACROS         ?= fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN      = 2
export MACRO_PLACE_HALO = 4 4
export PLACE_DENSITY    = 0.42

# The reset port is left out of timing until the floorplan's repair is done,
# because its net reaches every register and gets buffers only in placement.
export PRE_FLOORPLAN_TCL  = $(LAYOUT_HOME)/reset_untimed.tcl
export POST_FLOORPLAN_TCL = $(LAYOUT_HOME)/reset_timed.tcl

# Cover the open M4 strip of each register-file macro
ifeq ($(MACRO_STRIP),1)
export POST_MACRO_PLACE_TCL = $(LAYOUT_HOME)/macro_strip.tcl
endif

# Bound the router's run time. A clean layout finishes well inside this many
# passes, and the figures script fails the layout on any violation left.
export DETAILED_ROUTE_END_ITERATION = 20

# Repair hold to a margin, so that the small changes of detailed routing and
# extraction leave no negative hold slack at the fast corner
export HOLD_SLACK_MARGIN = 20

# Figures of each corner for the report script
export POST_FINAL_REPORT_TCL = $(LAYOUT_HOME)/figures.tcl
