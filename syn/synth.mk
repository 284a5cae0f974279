# =============================================================================
# synth.mk : Yosys synthesis and OpenSTA timing on ASAP7
# =============================================================================

.PHONY: synth synth-unit

FLOW_HOME    ?= /opt/orfs/flow
SYN_LIB_DIR  := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIBS     := $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                $(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# -----------------------------------------------------------------------------
# Build size and sources
# -----------------------------------------------------------------------------
NSC          ?= 4
P            ?= 8
NTAPS        ?= 11
SLOT_CYCLES  ?= 16
LEAD         ?= 4
UNIT         ?= osd_top
SYN_ROOT     ?= $(CURDIR)
SYN_EXTRA    ?= $(filter-out $(shell cat $(SYN_ROOT)/rtl/osd.f) rtl/osd_types.svh, \
                  $(patsubst $(SYN_ROOT)/%,%,$(wildcard $(SYN_ROOT)/rtl/osd_*.sv)))
SYN_PERIOD   ?= 2500
SYN_ABC      ?= speed

# Modules built once and kept as hierarchy, also inside a flattened unit
SYN_KEEP     ?= osd_mimo_slice

# Units left as black boxes in the full build and linked from synth-unit runs
SYN_STUBS    ?=
SYN_NETLISTS ?= $(foreach u,$(SYN_STUBS),$(abspath $(BUILD))/synth/$(u)_nsc$(NSC)_p$(P)_t$(NTAPS)/netlist.v)

# osd_cfg_t is five packed 32-bit fields: nsc, p, ntaps, slot_cycles, lead
syn_hex       = $(shell printf '%08x' $(1))
SYN_CFG      := 160'h$(call syn_hex,$(NSC))$(call syn_hex,$(P))$(call syn_hex,$(NTAPS))$(call syn_hex,$(SLOT_CYCLES))$(call syn_hex,$(LEAD))
SYN_NAME     ?= $(UNIT)_nsc$(NSC)_p$(P)_t$(NTAPS)
SYN_OUT       = $(abspath $(BUILD))/synth/$(SYN_NAME)

SYN_ENV       = TMPDIR=/tmp FLOW_HOME=$(FLOW_HOME) SYN_ROOT=$(SYN_ROOT) \
                SYN_UNIT=$(UNIT) SYN_OUT=$(SYN_OUT) SYN_CFG="$(SYN_CFG)" \
                SYN_PERIOD=$(SYN_PERIOD) SYN_ABC=$(SYN_ABC) SYN_LIBS="$(SYN_LIBS)" \
                SYN_DONT_USE="$(SYN_DONT_USE)" SYN_EXTRA="$(SYN_EXTRA)" \
                SYN_SDC=$(CURDIR)/syn/constraint.sdc \
                SYN_STUBS="$(SYN_STUBS)" SYN_NETLISTS="$(SYN_NETLISTS)" \
                SYN_KEEP="$(SYN_KEEP)"

define syn_run
	mkdir -p $(SYN_OUT)
	$(SYN_ENV) /usr/bin/time -v -o $(SYN_OUT)/yosys.time \
	  yosys -q -l $(SYN_OUT)/yosys.log -c $(CURDIR)/syn/synth.tcl
	$(SYN_ENV) /usr/bin/time -v -o $(SYN_OUT)/sta.time \
	  sta -no_init -no_splash -exit $(CURDIR)/syn/sta.tcl > $(SYN_OUT)/sta.log 2>&1
	$(CURDIR)/syn/summary.sh $(SYN_OUT) | tee $(SYN_OUT)/summary.txt
endef

# -----------------------------------------------------------------------------
# Full build, hierarchy kept
# -----------------------------------------------------------------------------
synth: override UNIT = osd_top
synth:
	$(syn_run)

# -----------------------------------------------------------------------------
# One unit cut out of osd_top, flattened but for SYN_KEEP
# -----------------------------------------------------------------------------
synth-unit:
	$(syn_run)
