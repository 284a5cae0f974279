# =============================================================================
# config.mk : OpenROAD-flow-scripts design configuration for osd
# =============================================================================

SYN_CONFIG_DIR          := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
OSD_ROOT                := $(abspath $(SYN_CONFIG_DIR)/..)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM          = asap7
export DESIGN_NAME       = osd_top
export DESIGN_NICKNAME  ?= osd

export VERILOG_FILES     = $(addprefix $(OSD_ROOT)/,$(shell cat $(OSD_ROOT)/rtl/osd.f))
export VERILOG_INCLUDE_DIRS = $(OSD_ROOT)/rtl
export SDC_FILE          = $(OSD_ROOT)/syn/constraint.sdc

# osd_cfg_t is five packed 32-bit fields: nsc, p, ntaps, slot_cycles, lead.
# The layout size is one subcarrier, 2 symbols per beat and 7 taps; the full
# size is set with OSD_CFG from the command line for synthesis only.
OSD_CFG                 ?= 160'h00000001_00000002_00000007_00000010_00000004
export VERILOG_TOP_PARAMS = CFG $(OSD_CFG)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS        = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE    :=

# -----------------------------------------------------------------------------
# ASAP7 corners
# -----------------------------------------------------------------------------
export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
# RAMs over 4,096 bits are fakeram or fakeregfile macros of the platform,
# named here with ADDITIONAL_LEFS and ADDITIONAL_LIBS when the RTL has one.
export ADDITIONAL_LEFS  ?=
export ADDITIONAL_LIBS  ?=
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
