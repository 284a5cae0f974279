# =============================================================================
# pnr.mk : layout of osd pieces with OpenROAD-flow-scripts
# =============================================================================

.PHONY: pnr pnr-pieces pnr-piece pnr-report pnr-netlists pnr-gl-reset gl-smoke gl-reset

# -----------------------------------------------------------------------------
# Pieces and limits
# -----------------------------------------------------------------------------
# A unit of up to about 40,000 cells at the layout size of syn/config.mk is
# one piece, synthesized by the flow from RTL. A larger unit is laid out
# from its netlist of make synth at the layout size: its large submodules
# are pieces of their own (blocks), and the unit is then laid out with
# their abstract views as macros. PNR_BLOCKS_<piece> names the blocks of a
# piece and PNR_UNIT_<piece> the unit netlist it comes from.
PNR_BUILD    ?= $(abspath $(BUILD))/pnr
PNR_CORES    ?= 3
PNR_MEMORY   ?= 16000000000
# Standard cells of the largest piece that one run lays out within
# PNR_MEMORY: a piece of 45,000 cells peaked at 10 GB in detailed routing.
# A larger piece fails at once, before the flow starts.
PNR_MAX_CELLS ?= 52000
PNR_FLOW_FILES := $(PNR_CONFIG) syn/constraint.sdc syn/pnr_hold.tcl syn/pnr_corners.tcl \
                  syn/pnr_pdn.tcl syn/pnr_netlist.py
PNR_CONFIG   := $(CURDIR)/syn/config.mk
PNR_SYN_SIZE := NSC=1 P=2 NTAPS=7 SLOT_CYCLES=16 LEAD=4
PNR_SYN_DIR  := $(abspath $(BUILD))/synth/nsc1_p2_t7

PNR_RTL_PIECES := osd_regs osd_ctx osd_demap

# osd_tr
PNR_UNIT_osd_tr_interp     := osd_tr
PNR_UNIT_osd_tr_ted        := osd_tr
PNR_UNIT_osd_tr_nco        := osd_tr
PNR_UNIT_osd_tr            := osd_tr
PNR_BLOCKS_osd_tr          := osd_tr_interp osd_tr_ted osd_tr_nco

# osd_mimo
PNR_UNIT_osd_mimo_slice    := osd_mimo
PNR_UNIT_osd_mimo_rot      := osd_mimo
PNR_UNIT_osd_mimo_rot_upd  := osd_mimo
PNR_UNIT_osd_mimo          := osd_mimo
PNR_BLOCKS_osd_mimo        := osd_mimo_slice osd_mimo_rot osd_mimo_rot_upd

# osd_cpr
PNR_UNIT_osd_cpr_metric    := osd_cpr
PNR_UNIT_osd_cpr_window    := osd_cpr
PNR_BLOCKS_osd_cpr_window  := osd_cpr_metric
PNR_UNIT_osd_cpr_phase     := osd_cpr
PNR_UNIT_osd_cpr_track     := osd_cpr
PNR_UNIT_osd_cpr_repair    := osd_cpr
PNR_UNIT_osd_cpr_out       := osd_cpr
PNR_UNIT_osd_cpr           := osd_cpr
PNR_BLOCKS_osd_cpr         := osd_cpr_window osd_cpr_phase osd_cpr_track osd_cpr_repair \
                              osd_cpr_out

# osd_upd
PNR_UNIT_osd_upd_lane      := osd_upd
PNR_UNIT_osd_upd_err       := osd_upd
PNR_UNIT_osd_upd_out       := osd_upd
PNR_UNIT_osd_upd_grad      := osd_upd
PNR_BLOCKS_osd_upd_grad    := osd_upd_lane osd_upd_err osd_upd_out
PNR_UNIT_osd_upd_cap       := osd_upd
PNR_UNIT_osd_upd_cmd       := osd_upd
PNR_UNIT_osd_upd_post      := osd_upd
PNR_UNIT_osd_upd_rot       := osd_upd
PNR_UNIT_osd_upd           := osd_upd
PNR_BLOCKS_osd_upd         := osd_upd_cap osd_upd_cmd osd_upd_grad osd_upd_post osd_upd_rot

# osd_acq
PNR_UNIT_osd_acq_cmul      := osd_acq
PNR_UNIT_osd_acq_sdf       := osd_acq
PNR_BLOCKS_osd_acq_sdf     := osd_acq_cmul
PNR_UNIT_osd_acq_hdr       := osd_acq
PNR_UNIT_osd_acq_sing      := osd_acq
PNR_UNIT_osd_acq           := osd_acq
PNR_BLOCKS_osd_acq         := osd_acq_sdf osd_acq_cmul osd_acq_hdr osd_acq_sing

PNR_NETLIST_PIECES := $(patsubst PNR_UNIT_%,%,$(filter PNR_UNIT_%,$(.VARIABLES)))
PNR_ALL_PIECES     := $(PNR_RTL_PIECES) $(sort $(PNR_NETLIST_PIECES))
PNR_PIECES         ?= $(PNR_ALL_PIECES)
PNR_NETLIST_UNITS   = $(sort $(foreach p,$(PNR_PIECES),$(PNR_UNIT_$(p))))

# -----------------------------------------------------------------------------
# Every piece, then the report
# -----------------------------------------------------------------------------
# A piece is made after its blocks, and a piece from a unit netlist leaves
# its abstract view (LEF and a timing model per corner) for its parent.
# The flow runs once for both, because a second call would take its copy
# of the netlist as new and lay the piece out again. A run that finishes is kept even when
# it misses a goal, so that its parent can still be laid out, and the
# report at the end fails on every miss. make -jN runs N pieces at once,
# each on PNR_CORES cores under PNR_MEMORY bytes of address space.
pnr:
	status=0; \
	$(MAKE) -k pnr-netlists || status=1; \
	$(MAKE) -k pnr-pieces || status=1; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

pnr-pieces: $(addprefix $(PNR_BUILD)/,$(addsuffix /done,$(PNR_PIECES)))

pnr-report:
	$(PYTHON) scripts/pnr_report.py $(addprefix $(PNR_BUILD)/,$(PNR_PIECES))

# -----------------------------------------------------------------------------
# Unit netlists at the layout size
# -----------------------------------------------------------------------------
pnr-netlists:
	$(MAKE) syn-design $(PNR_SYN_SIZE)
	$(if $(PNR_NETLIST_UNITS),$(MAKE) -k -j$(SYN_JOBS) $(PNR_SYN_SIZE) \
	  $(foreach u,$(PNR_NETLIST_UNITS),$(PNR_SYN_DIR)/$(u)/netlist.v))

# Only pnr-netlists writes them, at the layout size
ifneq ($(SYN_DIR),$(PNR_SYN_DIR))
$(PNR_SYN_DIR)/%/netlist.v:
	@echo "$@: missing, make pnr-netlists writes it"; exit 1
endif

# -----------------------------------------------------------------------------
# One piece
# -----------------------------------------------------------------------------
# pnr-piece PNR_PIECE=<module> lays out one piece whose blocks are done.
# A leaf block keeps its supply pins on M7, one layer above its routing, and
# a piece holding blocks reaches one layer above the pins of its blocks.
# Trees deeper than two levels would need a layer above M9.
pnr_is_block  = $(filter $(1),$(foreach p,$(PNR_ALL_PIECES),$(PNR_BLOCKS_$(p))))
pnr_deep      = $(strip $(foreach b,$(PNR_BLOCKS_$(1)),$(PNR_BLOCKS_$(b))))
pnr_top_layer = $(if $(PNR_BLOCKS_$(1)),$(if $(call pnr_deep,$(1)),9,8),7)
$(foreach p,$(PNR_ALL_PIECES),$(foreach b,$(PNR_BLOCKS_$(p)),$(if $(call pnr_deep,$(b)), \
  $(error $(p): block $(b) is two levels deep))))

pnr_flow = cd $(PNR_BUILD)/$(1) && TMPDIR=/tmp prlimit --as=$(PNR_MEMORY) \
  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) PNR_PIECE=$(1) \
  NUM_CORES=$(PNR_CORES) $(if $(PNR_UNIT_$(1)),PNR_NETLIST=$(PNR_BUILD)/$(1)/piece.v \
  PNR_BLOCKS="$(PNR_BLOCKS_$(1))" PNR_BLOCK_ROOT=$(PNR_BUILD)) \
  $(if $(or $(call pnr_is_block,$(1)),$(PNR_BLOCKS_$(1))),PNR_TOP_LAYER=$(call pnr_top_layer,$(1)))

pnr-piece:
	test -n "$(PNR_PIECE)"
	rm -f $(PNR_BUILD)/$(PNR_PIECE)/done
	$(MAKE) pnr-netlists PNR_PIECES=$(PNR_PIECE)
	$(MAKE) $(PNR_BUILD)/$(PNR_PIECE)/done PNR_PIECES=$(PNR_PIECE)

.SECONDEXPANSION:
$(addprefix $(PNR_BUILD)/,$(addsuffix /done,$(PNR_ALL_PIECES))): $(PNR_BUILD)/%/done: \
    $$(addprefix $(PNR_BUILD)/,$$(addsuffix /done,$$(PNR_BLOCKS_$$*))) \
    $$(if $$(PNR_UNIT_$$*),$(PNR_SYN_DIR)/$$(PNR_UNIT_$$*)/netlist.v,$(SYN_SOURCES) \
    $$(wildcard syn/$$*_pnr.sv)) $(PNR_FLOW_FILES)
	rm -rf $(@D) && mkdir -p $(@D)
	$(if $(PNR_UNIT_$*),$(PYTHON) syn/pnr_netlist.py --max-cells $(PNR_MAX_CELLS) \
	  $(PNR_SYN_DIR)/$(PNR_UNIT_$*)/netlist.v $* $(@D)/piece.v $(PNR_BLOCKS_$*) > $(@D)/status 2>&1 \
	  || { cat $(@D)/status; exit 1; })
	$(call pnr_flow,$*) all $(if $(call pnr_is_block,$*),generate_abstract) > $(@D)/flow.log 2>&1 \
	  || { echo "flow failed, last step $$(ls -t $(@D)/logs/asap7/osd/base | head -1)" \
	       >> $(@D)/status; tail -20 $(@D)/flow.log; exit 1; }
	touch $@
	-$(PYTHON) scripts/pnr_report.py $(@D)

# -----------------------------------------------------------------------------
# Gate level: controls known after reset, started from X
# -----------------------------------------------------------------------------
# The routed netlist of each piece that drives a top-level control output
# runs in Icarus with the platform's cell models and the register-file
# models. dv/gl/tb_gl_<piece>.v holds the check.
PNR_GL_PIECES ?= osd_regs osd_demap
PNR_CELLS     ?= $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)

pnr-gl-reset:
	status=0; \
	for piece in $(PNR_GL_PIECES); do \
	  dir=$(PNR_BUILD)/$$piece; \
	  iverilog -g2012 -o $$dir/gl_reset.vvp dv/gl/tb_gl_$$piece.v \
	    $$dir/results/asap7/osd/base/6_final.v $(PNR_CELLS) dv/macro/*.sv \
	    > $$dir/gl_reset_build.log 2>&1 \
	    || { echo "$$piece: netlist does not build, see $$dir/gl_reset_build.log"; status=1; continue; }; \
	  vvp -n $$dir/gl_reset.vvp | tee $$dir/gl_reset.log; \
	  grep -q "^TEST PASSED" $$dir/gl_reset.log || status=1; \
	done; \
	exit $$status

# -----------------------------------------------------------------------------
# Gate level: osd_top at the layout size, from make gl-netlist
# -----------------------------------------------------------------------------
# gl-smoke runs the smoke test of tb_osd on the netlist in Verilator, with
# the testbench in its netlist mode (no unit probes, no cover points) and
# the chained model checking the ports. GL_MODE=generic runs the netlist in
# generic gates and flops of the same Yosys run instead of the cells.
# gl-reset starts the netlist from X in Icarus.
GL_BUILD      := $(GL_DIR)/$(GL_MODE)
GL_NETLIST    := $(GL_DIR)/$(GL_FILE)
GL_MODELS     := $(if $(filter generic,$(GL_MODE)),,$(PNR_CELLS)) $(wildcard dv/macro/*.sv)
GL_PACKAGES   := $(filter rtl/%_pkg.sv,$(shell cat rtl/osd.f))
GL_TB         := $(filter-out dv/tb/osd_%_probe.sv dv/tb/osd_cover.sv,$(shell cat dv/tb/tb.f))
GL_PARAMS     := -GNSC=1 -GP=2 -GNTAPS=7 -GSLOT_CYCLES=16 -GLEAD=4
GL_JOBS       ?= 2

gl-smoke: gl-netlist
	mkdir -p $(GL_BUILD)
	/usr/bin/time -v -o $(GL_BUILD)/build.time \
	  $(VERILATOR) --binary --timing --assert --timescale 1ps/1ps -Wno-fatal -Wno-lint \
	  -Wno-style -Wno-SPECIFYIGN -DOSD_TB_NETLIST -Irtl $(GL_PACKAGES) $(GL_NETLIST) \
	  $(GL_MODELS) $(GL_TB) -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model/cpp" \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0" --top-module tb_osd $(GL_PARAMS) \
	  -Mdir $(GL_BUILD) -o Vtb_osd --build-jobs $(GL_JOBS) > $(GL_BUILD)/build.log 2>&1 \
	  || { tail -40 $(GL_BUILD)/build.log; exit 1; }
	cd $(GL_BUILD) && /usr/bin/time -v -o smoke.time ./Vtb_osd +test=smoke +seed=1 | tee smoke.log
	grep -q "^TEST PASSED" $(GL_BUILD)/smoke.log

gl-reset: gl-netlist
	mkdir -p $(GL_BUILD)
	iverilog -g2012 -o $(GL_BUILD)/gl_reset.vvp dv/gl/tb_gl_osd_top.v $(GL_NETLIST) \
	  $(GL_MODELS) > $(GL_BUILD)/gl_reset_build.log 2>&1 \
	  || { tail -40 $(GL_BUILD)/gl_reset_build.log; exit 1; }
	cd $(GL_BUILD) && /usr/bin/time -v -o gl_reset.time vvp -n gl_reset.vvp | tee gl_reset.log
	grep -q "^TEST PASSED" $(GL_BUILD)/gl_reset.log
