# Layout of one unit or build on ASAP7, from a netlist of our own synthesis.
# The caller names the netlist and its top:
#   LAYOUT_TOP      top module of the netlist
#   LAYOUT_NAME     run name, which names the results folder
#   LAYOUT_NETLIST  synthesized netlist
LAYOUT_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM         = asap7
export DESIGN_NAME      = $(LAYOUT_TOP)
export DESIGN_NICKNAME  = $(LAYOUT_NAME)

export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export VERILOG_FILES       = $(LAYOUT_NETLIST)
export SDC_FILE            = $(abspath $(LAYOUT_DIR)/../chw_hbmc.sdc)

# Timing corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
#
# The fakeregfile macros have a single Liberty view, so both corners read
# the same one.
MACRO_NAMES = fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS  = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# Repair
#
# Every violating endpoint is repaired, not only the worst share, because
# the sign-off check asks for no negative slack at all.
export TNS_END_PERCENT   = 100
export HOLD_SLACK_MARGIN = 5
export POST_CTS_TCL = $(abspath $(LAYOUT_DIR)/hold_repair.tcl)
export POST_FINAL_REPORT_TCL = $(abspath $(LAYOUT_DIR)/corner_report.tcl)
