# Layout of the block or of one top-level unit on ASAP7
PNR_SETUP_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
HDC_ROOT := $(abspath $(PNR_SETUP_DIR)/..)

# The macro list, the libraries of the slow corner and the barred cells are
# those of synthesis.
include $(HDC_ROOT)/syn/config.mk

export PLATFORM = asap7
export PLATFORM_DIR
export DESIGN_NAME ?= hdc_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# NETLIST AND CONSTRAINTS
ifeq ($(strip $(SYNTH_NETLIST_FILES)),)
  $(error SYNTH_NETLIST_FILES must name the netlist of the block or unit)
endif
export SYNTH_NETLIST_FILES
export SDC_FILE = $(HDC_ROOT)/syn/hdc_top.sdc

# Placement keeps the synthesis constraints, so that its slack compares with
# the synthesis report. Give LAYOUT_TIMING=1 to time recovery with the
# layout's smaller margin.
export LAYOUT_TIMING ?= 0

# CORNERS
# The macros have a single timing view, which both corners take.
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
export ADDITIONAL_LEFS
export ADDITIONAL_LIBS
export MACRO_PLACE_HALO = 10 10
export GDS_ALLOW_EMPTY = fakeram7_.*|fakeregfile_.*

# Units whose memories are placed in columns by script rather than by the
# automatic placer
MACRO_COLUMN_UNITS := hdc_dmi
ifneq ($(filter $(DESIGN_NAME),$(MACRO_COLUMN_UNITS)),)
  export MACRO_PLACEMENT_TCL = $(PNR_SETUP_DIR)/macro_columns.tcl
endif

# FLOORPLAN
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# The reset synchronizer holds five cells, too few for a core that the power
# grid can strap, so it gets a fixed outline.
ifeq ($(DESIGN_NAME),hdc_rst_sync)
  export CORE_UTILIZATION =
  export DIE_AREA = 0 0 16.2 16.2
  export CORE_AREA = 1.08 1.08 15.12 15.12
endif

# PINS
# The link's host channels have more pins than every second track of its
# edge holds at this utilization, so its pins may take every track.
WIDE_PIN_UNITS := hdc_link
ifneq ($(filter $(DESIGN_NAME),$(WIDE_PIN_UNITS)),)
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# CLOCK TREE AND HOLD
# A unit input arrives 94 ps after the ideal clock edge, while the unit's own
# clock tree reaches its registers 100 to 450 ps late, so nearly every input
# path needs delay for hold, and that delay costs about three times as much
# at the slow corner as it buys at the fast one. The clock and reset pins
# therefore sit at the middle of the top edge, and the tree is built with a
# bound on skew (the router's option, in the layout include of the tools).
# Setup and hold are repaired after global routing alone, on its parasitics,
# and not also after the tree on placement estimates, which padded the
# bank's inputs for hold up to 150 ps past need. The flow's repair after global routing stops at a fifth
# of the cell count in buffers, so a second hold pass after it may use more.
# Both aim 25 ps past zero, because extraction after routing took up to
# 17 ps of hold slack at the memories' pins. Hold cells land where short and
# long paths share a net, and global routing priced the long ones about 60 ps
# under the routed wires in the bank, so every repair also keeps 60 ps of setup
# slack in hand, and hold cells that would take it are not placed.
export IO_CONSTRAINTS = $(PNR_SETUP_DIR)/clock_pins.tcl
export SKIP_CTS_REPAIR_TIMING = 1
export HOLD_SLACK_MARGIN = 25
export SETUP_SLACK_MARGIN = 60
export POST_GLOBAL_ROUTE_TCL = $(PNR_SETUP_DIR)/global_route_hold.tcl

# HOOKS
export POST_DETAIL_PLACE_TCL = $(PNR_SETUP_DIR)/detail_place_report.tcl
export POST_REPAIR_TIMING_POST_PLACE_TCL = $(PNR_SETUP_DIR)/repair_timing_report.tcl
