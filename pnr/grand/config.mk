# =============================================================================
# config.mk : layout settings of hdo_grand_top on ASAP7
# =============================================================================

PROJECT_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)
ASAP7_DIR    := $(FLOW_HOME)/platforms/asap7

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM        = asap7
export DESIGN_NAME     = hdo_grand_top
export DESIGN_NICKNAME = hdo_grand_top
export SDC_FILE        = $(PROJECT_DIR)/syn/hdo_grand_top.sdc

# The synthesized netlist is given on the command line as SYNTH_NETLIST_FILES
ifeq ($(strip $(SYNTH_NETLIST_FILES)),)
  $(error SYNTH_NETLIST_FILES must name the synthesized netlist)
endif

# -----------------------------------------------------------------------------
# RAM macros
# -----------------------------------------------------------------------------
# The 64 x 312 column memory is a pair of 64 x 256 macros side by side
MACROS                 = fakeram7_64x256
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(ASAP7_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(ASAP7_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# The macro Liberty file holds one corner only, so both corners time it alike
export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 2 2

# -----------------------------------------------------------------------------
# Repair and reports
# -----------------------------------------------------------------------------
# Hold is repaired 10 ps past zero because the final timing uses extracted
# wires, which differ a little from the estimates that repair works on.
export HOLD_SLACK_MARGIN = 10

export PRE_FLOORPLAN_TCL     = $(PROJECT_DIR)/pnr/floorplan_timing.tcl
export POST_FLOORPLAN_TCL    = $(PROJECT_DIR)/pnr/floorplan_restore.tcl
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/pnr/signoff.tcl
