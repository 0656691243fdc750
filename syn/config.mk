# =============================================================================
# config.mk : OpenROAD flow settings for the encoder and its units
# =============================================================================

SYN_HOME               := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_HOME              := $(abspath $(SYN_HOME)/..)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM              = asap7
export DESIGN_NAME          ?= wv_venc_top
export DESIGN_NICKNAME      ?= $(DESIGN_NAME)

# The flow starts from the synthesized netlist of make synth
export SYNTH_NETLIST_FILES  ?= $(REPO_HOME)/build/syn/$(DESIGN_NAME)/$(DESIGN_NAME).v
export VERILOG_FILES        ?= $(SYNTH_NETLIST_FILES)

# The top's own constraints for wv_venc_top, those of a unit for any other top
TOP_NAME                     = wv_venc_top
export SDC_FILE              = $(SYN_HOME)/$(if $(filter $(TOP_NAME),$(DESIGN_NAME)),top,unit).sdc

# -----------------------------------------------------------------------------
# Memory macros
# -----------------------------------------------------------------------------
MACRO_NAMES                  = fakeram_256x128 fakeram_256x64 fakeram7_128x64 \
                               fakeram7_256x32 fakeregfile_64x64

export ADDITIONAL_LEFS       = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS       = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# The macros have no layout of their own, only abstracts
export GDS_ALLOW_EMPTY       = fake.*
export MACRO_PLACE_HALO      = 2 2

# A netlist with macros takes the platform's grid with a ring round each
# macro, which keeps the core straps and signal wires off their M4 power pins
HAS_MACROS                  := $(shell grep -qsE '^ *fake(ram|regfile)' $(SYNTH_NETLIST_FILES) && echo 1)
ifeq ($(HAS_MACROS),1)
export PDN_TCL               = $(SYN_HOME)/pdn.tcl
# Room between core and die for the M5 and M6 ring of that grid
export CORE_MARGIN           = 4
endif

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER                = WC
export CORNERS               = WC BC
export WC_LIB_FILES          = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES          = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION     ?= 40
export CORE_ASPECT_RATIO    ?= 1
export PLACE_DENSITY        ?= 0.60

# -----------------------------------------------------------------------------
# Clock tree
# -----------------------------------------------------------------------------
# Left unbounded, the tree spent over 200 ps of skew on the data paths, which
# moved the clock of some flops 450 ps behind the port and left hold buffers in
# the middle of setup-critical register paths
export CTS_ARGS              = -sink_clustering_enable -repair_clock_nets -max_skew 50

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# Hold is repaired on wires estimated from the global route, and the extracted
# hold slack after detailed routing came out up to 13 ps lower, at macro data
# pins behind long nets. Repair keeps 20 ps in hand, so that hold still meets
# at the fast corner after routing.
export HOLD_SLACK_MARGIN    ?= 20
export POST_CTS_TCL          = $(SYN_HOME)/cts_hold.tcl

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(SYN_HOME)/corners.tcl
