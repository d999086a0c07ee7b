# Layout settings of Rottnest-NVMe for the stock flow

export PLATFORM        = asap7
export DESIGN_NAME     = rnv_top
export DESIGN_NICKNAME = rnv

# Netlist from synthesis and the shared constraints
SYN_DIR  := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
SYN_OUT  ?= $(abspath $(SYN_DIR)/../build/syn/synth)
export SYNTH_NETLIST_FILES = $(SYN_OUT)/synth.v
export SDC_FILE            = $(SYN_DIR)constraints.sdc

# Memory macros
RNV_MACROS = fakeram_256x64 fakeram7_256x256 fakeram7_256x32 fakeregfile_128x64
export ADDITIONAL_LEFS  = $(foreach macro,$(RNV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(RNV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 7 7

# Register file placed by hand
# The placer puts a macro at any x. Where an M5 track crosses the register
# file's pins, the router lands vias there that reach the file's own power
# straps, so the file goes to a checked x and the other macros to the placer.
export MACRO_PLACEMENT_TCL = $(SYN_DIR)macro_place.tcl

# Corners, slow for setup and fast for hold
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold repair margin, in ps
# Routing takes back 5 to 22 ps of hold slack after the last repair, and a
# repair to zero left 13 to 16 ps at the fast corner, so hold is repaired to 50 ps.
export HOLD_SLACK_MARGIN = 50

# Floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN      = 2
export PLACE_DENSITY    = 0.50
