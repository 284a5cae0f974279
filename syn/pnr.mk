# =============================================================================
# pnr.mk : layout of osd pieces with OpenROAD-flow-scripts
# =============================================================================

.PHONY: pnr pnr-piece pnr-report pnr-gl-reset

# -----------------------------------------------------------------------------
# Pieces and limits
# -----------------------------------------------------------------------------
# Each piece is one module at the layout size of syn/config.mk. Pieces run
# one after another, each under a limit on virtual memory (bytes).
PNR_BUILD    ?= $(abspath $(BUILD))/pnr
PNR_PIECES   ?= osd_regs osd_ctx osd_demap osd_tr_interp osd_mimo_slice
PNR_CORES    ?= 3
PNR_MEMORY   ?= 7516192768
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
