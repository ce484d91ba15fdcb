# ============================================================================
# config.mk  Layout flow settings for the subsystem on ASAP7
# ============================================================================

SYN_DIR    := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
MACRO_DIR  := $(SYN_DIR)../rtl/macros
MACROS     := $(sort $(basename $(notdir $(wildcard $(MACRO_DIR)/*.v $(MACRO_DIR)/*.sv))))

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export DESIGN_NAME     = hwd_dcls
export DESIGN_NICKNAME = hwd_dcls
export PLATFORM        = asap7
export SDC_FILE        = $(SYN_DIR)hwd_dcls.sdc

# The netlist comes from synthesis, given as SYNTH_NETLIST_FILES.
export VERILOG_FILES   = $(SYNTH_NETLIST_FILES)

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
export ADDITIONAL_LEFS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# The register files keep all signal pins on one side edge. With a 2 um halo
# the macro placer packed them side by side with about 2 um between a pin
# edge and the next macro, too narrow for their 210 pins to escape, so the x
# halo matches the row halo below.
export MACRO_PLACE_HALO = 8 2
export GDS_ALLOW_EMPTY  = fake.*

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
# A fixed die, the one that 35% utilization and a height of 1.2 times the
# width gave the first netlists. Spines moved off these positions to keep
# clear of the core straps left 2,282 router violations at the register
# files, where these positions routed clean.
export DIE_AREA          = 0 0 459.440 550.928
export CORE_AREA         = 1.026 1.080 458.406 549.720
export PLACE_DENSITY     = 0.60
export MACRO_PLACEMENT_TCL = $(SYN_DIR)macro_place.tcl

# At 40% utilization and the platform's 2 um row halo, 1,309 violations were
# left on M4 beside the pin edges of the 128x64 register files, so the rows
# stay further from the macros' sides.
export MACRO_ROWS_HALO_X = 8
export MACRO_ROWS_HALO_Y = 2
export TNS_END_PERCENT  = 100

# Hold is repaired on estimated wires, and on the extracted layout the
# fastest output paths came out about 57 ps earlier than the estimate, clock
# and data together, which left them short of hold. The margin covers that.
export HOLD_SLACK_MARGIN = 80

# ----------------------------------------------------------------------------
# Power grid
# ----------------------------------------------------------------------------
export PDN_TCL = $(SYN_DIR)pdn.tcl

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(SYN_DIR)final_checks.tcl
