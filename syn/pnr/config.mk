# OpenROAD flow settings for one unit at the min build's sizes, or one AES round stage
export PLATFORM    = asap7
export DESIGN_NAME = $(SME_UNIT)
export DESIGN_NICKNAME = $(SME_UNIT)

# The project's own synthesis gives the netlist, mapped to the slow-corner cells
export SYNTH_NETLIST_FILES = $(SME_NETLIST)
export VERILOG_FILES       = $(SME_NETLIST)
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SDC_FILE            = $(dir $(DESIGN_CONFIG))constraint.sdc

# Slow and fast corners
export CORNER    = WC
export CORNERS   = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Register file macros behind the RAM wrapper
MACRO_DIR = $(PLATFORM_DIR)
export ADDITIONAL_LEFS = $(foreach macro,fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64,$(MACRO_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64,$(MACRO_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macros.tcl
export GDS_ALLOW_EMPTY  = fake.*
export ADDER_MAP_FILE   =

# Floorplan and placement. Blocks with over 2,000 port bits are limited by the
# pin positions on the die edge, so they get a larger die and pins one track apart.
PIN_LIMIT = 2000
export CORE_UTILIZATION = 40
ifeq ($(shell test "$(SME_PINS)" -gt $(PIN_LIMIT) && echo yes),yes)
export CORE_UTILIZATION = 15
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# The reset fans out unbuffered until placement, so the floorplan step removes
# the synthesis buffers instead of repairing timing on that net
export REMOVE_ABC_BUFFERS = 1

export HOLD_SLACK_MARGIN = 10
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))hold.tcl
export SETUP_SLACK_MARGIN = 0
