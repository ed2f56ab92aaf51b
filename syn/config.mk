# =============================================================================
# config.mk : layout settings of the HYP cluster on ASAP7
# =============================================================================

SYN_DIR := $(dir $(abspath $(DESIGN_CONFIG)))

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export DESIGN_NAME          = pt_top
export DESIGN_NICKNAME     ?= hyp4
export PLATFORM             = asap7
export SDC_FILE             = $(SYN_DIR)pt_top.sdc

# -----------------------------------------------------------------------------
# RAM macros behind the RAM wrapper
# -----------------------------------------------------------------------------
RAM_MACROS                  = fakeram_256x128 fakeram7_256x32 fakeram7_64x28

export ADDITIONAL_LEFS      = $(foreach ram,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(ram).lef)
export ADDITIONAL_LIBS      = $(foreach ram,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(ram).lib)
export GDS_ALLOW_EMPTY      = fakeram.*

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# The macros have one Liberty file each, so both corners time them with it.
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION     = 40
export CORE_ASPECT_RATIO    = 1
export CORE_MARGIN          = 2
export PLACE_DENSITY        = 0.58
export MACRO_PLACE_HALO     = 2 2

# -----------------------------------------------------------------------------
# Repair and routing
# -----------------------------------------------------------------------------
export TNS_END_PERCENT      = 100
export NUM_CORES           ?= 6

# Hold is repaired on estimated wires. The repair after the clock tree and
# after global route aims 15 ps past the requirement, and any endpoint that
# the routed wires take below it is mended on the routed layout. The margin
# is small because the repair after the clock tree already comes close to its
# buffer limit when it aims at 60 ps.
export HOLD_SLACK_MARGIN    = 15

# -----------------------------------------------------------------------------
# Hooks
# -----------------------------------------------------------------------------
export PRE_FLOORPLAN_TCL     = $(SYN_DIR)pnr_floorplan.tcl
export PRE_GLOBAL_PLACE_TCL  = $(SYN_DIR)pnr_data_pins.tcl
export POST_DETAIL_ROUTE_TCL = $(SYN_DIR)pnr_route_repair.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)pnr_report.tcl
