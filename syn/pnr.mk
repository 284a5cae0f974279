# =============================================================================
# pnr.mk : layout of osd pieces with OpenROAD-flow-scripts
# =============================================================================

.PHONY: pnr pnr-piece pnr-report pnr-gl-reset gl-smoke gl-reset

# -----------------------------------------------------------------------------
# Pieces and limits
# -----------------------------------------------------------------------------
# Each piece is one module at the layout size of syn/config.mk. Pieces run
# one after another, each under a limit on virtual memory (bytes).
PNR_BUILD    ?= $(abspath $(BUILD))/pnr
PNR_PIECES   ?= osd_regs osd_ctx osd_demap osd_tr_interp osd_mimo_slice
PNR_CORES    ?= 3
PNR_MEMORY   ?= 14000000000
PNR_CONFIG   := $(CURDIR)/syn/config.mk

# -----------------------------------------------------------------------------
# Every piece, then the report
# -----------------------------------------------------------------------------
pnr:
	status=0; \
	for piece in $(PNR_PIECES); do \
	  $(MAKE) --no-print-directory pnr-piece PNR_PIECE=$$piece || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

pnr-report:
	$(PYTHON) scripts/pnr_report.py $(addprefix $(PNR_BUILD)/,$(PNR_PIECES))

# -----------------------------------------------------------------------------
# One piece, PNR_PIECE=<module>
# -----------------------------------------------------------------------------
pnr-piece:
	test -n "$(PNR_PIECE)"
	mkdir -p $(PNR_BUILD)/$(PNR_PIECE)
	cd $(PNR_BUILD)/$(PNR_PIECE) && TMPDIR=/tmp prlimit --as=$(PNR_MEMORY) \
	  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	  PNR_PIECE=$(PNR_PIECE) NUM_CORES=$(PNR_CORES) > flow.log 2>&1 \
	  || { tail -20 flow.log; exit 1; }
	$(PYTHON) scripts/pnr_report.py $(PNR_BUILD)/$(PNR_PIECE)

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
