# Layout of the reduced build on ASAP7, read by the OpenROAD flow scripts.
# The netlist comes from synthesis through SYNTH_NETLIST_FILES.

LAYOUT_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM    = asap7
export DESIGN_NAME = cla_top
export SDC_FILE    = $(abspath $(LAYOUT_DIR)cla_top.sdc)

# Macros of the RAM wrapper
LAYOUT_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
	fakeram7_256x34 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64

export ADDITIONAL_LEFS = $(foreach m,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners. The macros have one Liberty view, which both corners take.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.55
export MACRO_PLACE_HALO  = 2 2

# Timing repair
export SETUP_SLACK_MARGIN ?= 0
export HOLD_SLACK_MARGIN  ?= 10
export TNS_END_PERCENT    ?= 100

# The reset gets its buffer tree in placement and is timed from the clock
# tree on, whose SDC every later step reads
export PRE_CTS_TCL = $(abspath $(LAYOUT_DIR)reset_timing.tcl)

# Slack of each corner for the summary
export POST_FINAL_REPORT_TCL = $(abspath $(LAYOUT_DIR)corner_report.tcl)
