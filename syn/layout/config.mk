# Handloom-TDC layout at the reduced size

export PLATFORM     = asap7
export DESIGN_NAME ?= hl_tdc
export LAYOUT_HOME := $(dir $(lastword $(MAKEFILE_LIST)))
export LAYOUT_HOME := $(abspath $(LAYOUT_HOME))

# Netlist from synthesis, given on the make command line
export SYNTH_NETLIST_FILES ?= $(error SYNTH_NETLIST_FILES must name the synthesized netlist)
export VERILOG_FILES        = $(SYNTH_NETLIST_FILES)
export SDC_FILE             = $(abspath $(LAYOUT_HOME)/../hl_tdc.sdc)

# Register-file macros of the histogram bank and the channels
LAYOUT_MACROS         ?= fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN      = 2
export MACRO_PLACE_HALO = 2 2
export PLACE_DENSITY    = 0.60

# The reset port is left out of timing until the floorplan's repair is done,
# because its net reaches every register and gets buffers only in placement.
export PRE_FLOORPLAN_TCL  = $(LAYOUT_HOME)/reset_untimed.tcl
export POST_FLOORPLAN_TCL = $(LAYOUT_HOME)/reset_timed.tcl

# Cover the open M4 strip of each register-file macro
ifeq ($(MACRO_STRIP),1)
export POST_MACRO_PLACE_TCL = $(LAYOUT_HOME)/macro_strip.tcl
endif

# Stop the router after five passes. The pins of the register-file macros lie
# end to end with the macros' own M4 power straps, closer than the end-of-line
# rule allows, so every pin wired there is a violation that no further pass
# removes. The figures script still fails the layout on every violation.
export DETAILED_ROUTE_END_ITERATION = 5

# Figures of each corner for the report script
export POST_FINAL_REPORT_TCL = $(LAYOUT_HOME)/figures.tcl
