# =============================================================================
# config.mk : place and route of the reduced-size slice on ASAP7
# =============================================================================

BH_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME     = bh_hnf
export DESIGN_NICKNAME = bh_hnf_reduced
export PLATFORM        = asap7

# =============================================================================
# Netlist and constraints
# =============================================================================
# The netlist comes from synthesis of the reduced size, never from the flow
BH_NETLIST                 ?= $(BH_ROOT)/build/synth-reduced/bh_hnf.v
export SYNTH_NETLIST_FILES  = $(BH_NETLIST)
export SDC_FILE             = $(BH_ROOT)/syn/bh_hnf.sdc

# =============================================================================
# RAM macros
# =============================================================================
BH_MACROS = fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
            fakeram7_64x256 fakeram7_256x256 \
            fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach macro,$(BH_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(BH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The macros have no layout of their own in the kit
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# =============================================================================
# Corners
# =============================================================================
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# Floorplan and placement
# =============================================================================
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
export TNS_END_PERCENT   = 100

# Hold repair aims 10 ps above zero, because detailed-route extraction moved a
# repaired macro write-data pin at the fast corner to -0.45 ps
export HOLD_SLACK_MARGIN = 10

# =============================================================================
# Sign-off reports
# =============================================================================
# Slack per corner, unrouted nets and the delays of every port
export POST_FINAL_REPORT_TCL = $(BH_ROOT)/syn/pnr_report.tcl
