# =============================================================================
# config.mk : OpenROAD-flow-scripts design configuration for osd
# =============================================================================

SYN_CONFIG_DIR          := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
OSD_ROOT                := $(abspath $(SYN_CONFIG_DIR)/..)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
# PNR_PIECE names the module laid out. A unit with lane structs in its ports
# is built through its wrapper syn/<unit>_pnr.sv, which fixes the types.
PNR_PIECE               ?= osd_top
PNR_WRAPPER             := $(wildcard $(OSD_ROOT)/syn/$(PNR_PIECE)_pnr.sv)

# A piece given a netlist skips synthesis. Its blocks are pieces laid out
# before it, placed here as macros from their abstract views.
PNR_NETLIST             ?=
PNR_BLOCKS              ?=
PNR_BLOCK_ROOT          ?=
PNR_BLOCK_VIEW           = $(PNR_BLOCK_ROOT)/$(1)/results/asap7/osd/base/$(1)$(2)
PNR_BLOCK_GDS            = $(PNR_BLOCK_ROOT)/$(1)/results/asap7/osd/base/6_final.gds

export PLATFORM          = asap7
export DESIGN_NAME       = $(if $(PNR_NETLIST),$(PNR_PIECE),$(if $(PNR_WRAPPER),$(PNR_PIECE)_pnr,$(PNR_PIECE)))
export DESIGN_NICKNAME  ?= osd

export VERILOG_FILES     = $(addprefix $(OSD_ROOT)/,$(shell cat $(OSD_ROOT)/rtl/osd.f)) \
                           $(PNR_WRAPPER)
export VERILOG_INCLUDE_DIRS = $(OSD_ROOT)/rtl
export VERILOG_DEFINES   = -D OSD_RAM_MACRO
export SDC_FILE          = $(OSD_ROOT)/syn/constraint.sdc

# osd_cfg_t is five packed 32-bit fields: nsc, p, ntaps, slot_cycles, lead.
# The layout size is one subcarrier, 2 symbols per beat and 7 taps; the full
# size is set with OSD_CFG from the command line for synthesis only.
OSD_CFG                 ?= 160'h00000001_00000002_00000007_00000010_00000004
export VERILOG_TOP_PARAMS = CFG $(OSD_CFG)

ifneq ($(PNR_NETLIST),)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
endif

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
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) \
                           $(foreach b,$(PNR_BLOCKS),$(call PNR_BLOCK_VIEW,$(b),_WC.lib))
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) \
                           $(foreach b,$(PNR_BLOCKS),$(call PNR_BLOCK_VIEW,$(b),_BC.lib))

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
# RAMs over 4,096 bits are register-file macros of the platform behind
# osd_ram_1r1w. The unused ones are left out of the layout by the flow.
PNR_MACROS              ?= fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS   = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef) \
                           $(foreach b,$(PNR_BLOCKS),$(call PNR_BLOCK_VIEW,$(b),.lef))
export ADDITIONAL_LIBS   = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export ADDITIONAL_GDS    = $(foreach b,$(PNR_BLOCKS),$(call PNR_BLOCK_GDS,$(b)))
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
# The interpolator and the timing detector are dense in multipliers, and
# global routing of osd_tr_interp overflowed at 40 %.
PNR_SPARSE              := osd_tr_interp osd_tr_ted
export CORE_UTILIZATION ?= $(if $(filter $(PNR_PIECE),$(PNR_SPARSE)),30,40)
export PLACE_DENSITY    ?= 0.60

# -----------------------------------------------------------------------------
# Supply grid of blocks and of pieces holding blocks
# -----------------------------------------------------------------------------
# The grid of syn/pnr_pdn.tcl reaches PNR_TOP_LAYER, which pnr.mk sets to M7
# for a leaf block, M8 for a block of leaves or a piece holding leaves, and
# M9 for a piece holding such blocks. Other pieces keep the platform grid.
PNR_TOP_LAYER           ?=
export PNR_TOP_LAYER
ifneq ($(PNR_TOP_LAYER),)
export PDN_TCL           = $(OSD_ROOT)/syn/pnr_pdn.tcl
endif

# -----------------------------------------------------------------------------
# Hold repair
# -----------------------------------------------------------------------------
# The margin (ps) covers the change from estimated to extracted parasitics
# at the fast corner, where hold is not repaired again after routing.
export HOLD_SLACK_MARGIN = 10
export PNR_HOLD_BUFFER_PERCENT = 100
export PRE_CTS_TCL       = $(OSD_ROOT)/syn/pnr_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(OSD_ROOT)/syn/pnr_hold.tcl

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
# Routed nets, cells and the slack of each corner, read by pnr_report.py
export POST_FINAL_REPORT_TCL = $(OSD_ROOT)/syn/pnr_corners.tcl
