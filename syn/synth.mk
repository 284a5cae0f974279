# =============================================================================
# synth.mk : hierarchical Yosys synthesis and OpenSTA timing on ASAP7
# =============================================================================

.PHONY: synth synth-unit synth-units syn-design gl-netlist syn-gl

FLOW_HOME      ?= /opt/orfs/flow
SYN_LIB_DIR    := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIBS       := $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  $(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
# RAM macros, those the RAM wrapper instantiates
SYN_MACROS     := $(sort $(shell grep -ow 'fake[a-z0-9]*_[0-9]*x[0-9]*' rtl/osd_ram_1r1w.sv))
SYN_MACRO_LIBS := $(foreach m,$(SYN_MACROS),$(SYN_LIB_DIR)/$(m).lib)
SYN_DONT_USE   := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# -----------------------------------------------------------------------------
# Build size, units and limits
# -----------------------------------------------------------------------------
NSC            ?= 4
P              ?= 8
NTAPS          ?= 11
SLOT_CYCLES    ?= 16
LEAD           ?= 4
UNIT           ?= osd_mimo
SYN_PERIOD     ?= 2500
SYN_UNITS      ?= osd_tr osd_mimo osd_cpr osd_demap osd_upd osd_acq osd_ctx osd_regs

# Modules mapped with the one-pass ABC script, where the speed script does
# not finish
SYN_FAST       ?= osd_tr_interp osd_cpr*

# Address space of one Yosys or OpenSTA job, in bytes, and the jobs that
# make synth and make synth-units run at once. OpenSTA on the largest units
# at the default size needs more than 6 GB.
SYN_MEM        ?= 14000000000
SYN_JOBS       ?= 3

# osd_cfg_t is five packed 32-bit fields: nsc, p, ntaps, slot_cycles, lead
syn_hex         = $(shell printf '%08x' $(1))
SYN_CFG        := 160'h$(call syn_hex,$(NSC))$(call syn_hex,$(P))$(call syn_hex,$(NTAPS))$(call syn_hex,$(SLOT_CYCLES))$(call syn_hex,$(LEAD))
SYN_DIR        := $(abspath $(BUILD))/synth/nsc$(NSC)_p$(P)_t$(NTAPS)
SYN_SOURCES    := rtl/osd.f $(shell cat rtl/osd.f)

SYN_ENV         = TMPDIR=/tmp FLOW_HOME=$(FLOW_HOME) SYN_ROOT=$(CURDIR) \
                  SYN_CFG="$(SYN_CFG)" SYN_PERIOD=$(SYN_PERIOD) \
                  SYN_LIBS="$(SYN_LIBS)" SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
                  SYN_DONT_USE="$(SYN_DONT_USE)" SYN_UNITS="$(SYN_UNITS)" \
                  SYN_SDC=$(CURDIR)/syn/constraint.sdc SYN_DIR=$(SYN_DIR)
syn_run         = /usr/bin/time -v -o $(1) prlimit --as=$(SYN_MEM)

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
# synth times the top from the unit netlists, synth-unit one unit or any
# module of the design alone. The elaboration is brought up to date first,
# so each unit is then rebuilt only when its own design file has changed.
synth: syn-design
	$(MAKE) -j$(SYN_JOBS) $(SYN_DIR)/osd_top/summary.txt

synth-units: syn-design
	$(MAKE) -j$(SYN_JOBS) $(foreach u,$(SYN_UNITS),$(SYN_DIR)/$(u)/summary.txt)

synth-unit: syn-design
	$(MAKE) $(SYN_DIR)/$(UNIT)/summary.txt

syn-design:
	$(MAKE) $(SYN_DIR)/design/shared.txt

# -----------------------------------------------------------------------------
# Elaboration, identical modules merged, one design file per unit
# -----------------------------------------------------------------------------
$(SYN_DIR)/design/shared.txt: $(SYN_SOURCES) syn/share.py
	mkdir -p $(@D)
	$(SYN_ENV) SYN_STEP=elab SYN_OUT=$(@D) $(call syn_run,$(@D)/yosys.time) \
	  yosys -q -l $(@D)/yosys.log -c syn/synth.tcl
	python3 syn/share.py $(@D)/elab.il $(@D)
	rm -f $(@D)/elab.il

$(SYN_DIR)/design/%.il:
	$(MAKE) $(SYN_DIR)/design/shared.txt

.PRECIOUS: $(SYN_DIR)/design/%.il $(SYN_DIR)/%/netlist.v

# -----------------------------------------------------------------------------
# Synthesis of one module and its submodules
# -----------------------------------------------------------------------------
$(SYN_DIR)/%/netlist.v: $(SYN_DIR)/design/%.il syn/synth.tcl
	mkdir -p $(@D)
	$(SYN_ENV) SYN_STEP=unit SYN_UNIT=$* SYN_OUT=$(@D) SYN_DESIGN=$< \
	  SYN_FAST="$(SYN_FAST)" \
	  $(call syn_run,$(@D)/yosys.time) yosys -q -l $(@D)/yosys.log -c syn/synth.tcl

# -----------------------------------------------------------------------------
# Timing of one module alone, and its timing model for the top
# -----------------------------------------------------------------------------
$(SYN_DIR)/%/summary.txt: $(SYN_DIR)/%/netlist.v syn/sta.tcl syn/summary.sh syn/paths.py \
                          syn/constraint.sdc
	$(SYN_ENV) SYN_UNIT=$* SYN_OUT=$(@D) SYN_MODELS= \
	  $(call syn_run,$(@D)/sta.time) sta -no_init -no_splash -exit syn/sta.tcl > $(@D)/sta.log 2>&1
	syn/summary.sh $(@D) > $@.tmp
	mv $@.tmp $@
	cat $@

# -----------------------------------------------------------------------------
# Top: the glue of osd_top timed with the models of every unit
# -----------------------------------------------------------------------------
$(SYN_DIR)/osd_top/summary.txt: $(SYN_DIR)/osd_top/netlist.v syn/sta.tcl syn/summary.sh \
                                syn/paths.py syn/constraint.sdc \
                                $(foreach u,$(SYN_UNITS),$(SYN_DIR)/$(u)/summary.txt)
	$(SYN_ENV) SYN_UNIT=osd_top SYN_OUT=$(@D) \
	  SYN_MODELS="$(foreach u,$(SYN_UNITS),$(SYN_DIR)/$(u)/model.lib)" \
	  $(call syn_run,$(@D)/sta.time) sta -no_init -no_splash -exit syn/sta.tcl > $(@D)/sta.log 2>&1
	syn/summary.sh $(@D) > $@.tmp
	mv $@.tmp $@
	cat $@

# -----------------------------------------------------------------------------
# Gate-level netlist of osd_top at the layout size
# -----------------------------------------------------------------------------
# One Yosys job takes the whole block, every module kept, to generic.v
# (generic gates and flops, just before cell mapping) and then to netlist.v
# (ASAP7 cells and register files). GL_MODE=generic stops after generic.v.
GL_SIZE        := NSC=1 P=2 NTAPS=7 SLOT_CYCLES=16 LEAD=4
GL_DIR         := $(abspath $(BUILD))/synth/nsc1_p2_t7/gl
GL_MODE        ?= cells
GL_FILE        := $(if $(filter generic,$(GL_MODE)),generic.v,netlist.v)
GL_MEM         ?= 8000000000

gl-netlist:
	$(MAKE) syn-gl $(GL_SIZE)

syn-gl: syn-design
	$(MAKE) $(SYN_DIR)/gl/$(GL_FILE)

$(SYN_DIR)/gl/generic.v $(SYN_DIR)/gl/netlist.v: $(SYN_DIR)/gl/%.v: $(SYN_DIR)/design/osd_top.il \
                                                     syn/synth.tcl
	mkdir -p $(@D)
	$(SYN_ENV) SYN_STEP=gl SYN_UNIT=osd_top SYN_OUT=$(@D) SYN_DESIGN=$< SYN_FAST= \
	  SYN_GL_MAP=$(if $(filter generic,$*),0,1) \
	  /usr/bin/time -v -o $(@D)/yosys_$*.time prlimit --as=$(GL_MEM) \
	  yosys -q -l $(@D)/yosys_$*.log -c syn/synth.tcl
