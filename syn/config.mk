# ============================================================================
# config.mk : layout of one unit of Thyme-MMSE on ASAP7
# ============================================================================

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# The caller names the unit and its synthesized netlist
export PLATFORM            = asap7
export DESIGN_NAME        ?= thm_map
export DESIGN_NICKNAME     = $(DESIGN_NAME)
export SYNTH_NETLIST_FILES ?= $(THM_NETLIST)
export VERILOG_FILES       = $(SYNTH_NETLIST_FILES)
export SDC_FILE            = $(SYN_DIR)/thm.sdc
export NUM_CORES          ?= 4

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
MACRO_NAMES := $(shell grep -v '^\#' $(SYN_DIR)/macros.txt)

export ADDITIONAL_LEFS  = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# The LDL unit's covariance banks are placed by hand (see the file)
ifeq ($(DESIGN_NAME),thm_ldl)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/thm_ldl_macros.tcl
endif

# Array B's Whiten banks take a halo of 6 um and are placed by hand (see
# the file)
ifeq ($(DESIGN_NAME),thm_sub)
export MACRO_PLACE_HALO    = 6 6
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/thm_sub_macros.tcl
endif

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# The macros have one corner, so both corners read the same macro models
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# ----------------------------------------------------------------------------
# Hooks
# ----------------------------------------------------------------------------
export PRE_CTS_TCL          = $(SYN_DIR)/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff_report.tcl
