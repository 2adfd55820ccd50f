# =============================================================================
# dvm_config.mk : place and route of the reduced-size DVM node on ASAP7
# =============================================================================

BH_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME     = bh_dvm
export DESIGN_NICKNAME = bh_dvm_reduced
export PLATFORM        = asap7

# =============================================================================
# Netlist and constraints
# =============================================================================
# The netlist comes from synthesis of the reduced size, never from the flow
BH_NETLIST                 ?= $(BH_ROOT)/build/dvm/synth-reduced/bh_dvm.v
export SYNTH_NETLIST_FILES  = $(BH_NETLIST)
export SDC_FILE             = $(BH_ROOT)/syn/bh_dvm.sdc

# =============================================================================
# Corners
# =============================================================================
# The node holds no RAM macro, so each corner reads the standard cells only
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# =============================================================================
# Floorplan and placement
# =============================================================================
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
export TNS_END_PERCENT   = 100

# =============================================================================
# Sign-off reports
# =============================================================================
# Slack per corner, unrouted nets and the delays of every port
export POST_FINAL_REPORT_TCL = $(BH_ROOT)/syn/pnr_report.tcl
