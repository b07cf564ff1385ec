# =============================================================================
# config.mk : layout settings of hdo_comb_top on ASAP7
# =============================================================================

PROJECT_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)
ASAP7_DIR    := $(FLOW_HOME)/platforms/asap7

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM        = asap7
export DESIGN_NAME     = hdo_comb_top
export DESIGN_NICKNAME = hdo_comb_top
export SDC_FILE        = $(PROJECT_DIR)/syn/hdo_comb_top.sdc

# The synthesized netlist is given on the command line as SYNTH_NETLIST_FILES
ifeq ($(strip $(SYNTH_NETLIST_FILES)),)
  $(error SYNTH_NETLIST_FILES must name the synthesized netlist)
endif

# -----------------------------------------------------------------------------
# RAM macros
# -----------------------------------------------------------------------------
# One 256 x 34 macro for each of the two banks
MACROS                 = fakeram7_256x34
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
