# OpenROAD flow configuration, shared by every block; syn/run.sh sets DESIGN_NAME
# and VB_FILE_LIST
export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)

export VERILOG_FILES = $(shell grep -v '^\s*\#' $(VB_FILE_LIST) | sed 's|^|$(VB_ROOT)/|')
export SDC_FILE = $(VB_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_DEFINES = -DVB_MACROS
export SYNTH_HIERARCHICAL = 1

# Memory macros
FAKERAMS = fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(FAKERAMS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(FAKERAMS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
export ADDER_MAP_FILE :=

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55

# Pins one track apart. A unit laid out alone brings every port to its edge,
# and the sequencer's transform-memory ports need more pins than the default
# two-track spacing leaves room for.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Hold repair at clock-tree synthesis and after global routing
export PRE_CTS_TCL = $(VB_ROOT)/syn/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(VB_ROOT)/syn/hold_buffers.tcl
