# ============================================================================
# config.mk
# Layout settings for the block and its units
# ============================================================================

export PLATFORM            = asap7
export DESIGN_NAME        ?= jlb_top
export DESIGN_NICKNAME     = $(DESIGN_NAME)

SYN_DIR                   := $(dir $(lastword $(MAKEFILE_LIST)))

# ----------------------------------------------------------------------------
# Netlist and constraints
# ----------------------------------------------------------------------------

# The synthesized netlist is handed over in SYNTH_NETLIST_FILES
ifeq ($(DESIGN_NAME),jlb_top)
export SDC_FILE            = $(abspath $(SYN_DIR)/jlb_top.sdc)
else
export SDC_FILE            = $(abspath $(SYN_DIR)/jlb_unit.sdc)
endif

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

export CORE_UTILIZATION    = 50
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.62

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------

# Repair every failing end, and keep a small margin so the extracted timing
# after routing still closes
export TNS_END_PERCENT     = 100
export SETUP_SLACK_MARGIN  = 20
export HOLD_SLACK_MARGIN   = 10

# ----------------------------------------------------------------------------
# Sign-off reports
# ----------------------------------------------------------------------------

export POST_FINAL_REPORT_TCL = $(abspath $(SYN_DIR)/signoff.tcl)

# ----------------------------------------------------------------------------
# GDS merge
# ----------------------------------------------------------------------------

# Only the platform's fake macros may stream out without a layout
export GDS_ALLOW_EMPTY     = fake.*
