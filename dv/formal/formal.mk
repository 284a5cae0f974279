# =============================================================================
# formal.mk : SymbiYosys proofs, one result line per task
# =============================================================================
# Included by the top Makefile, or run alone from the repository root with
# make -f dv/formal/formal.mk formal.

BUILD        ?= build
FORMAL_DIR   := $(BUILD)/formal
FORMAL_TIME  ?= 600

# -----------------------------------------------------------------------------
# Tasks, named <sby file>.<task>
# -----------------------------------------------------------------------------
FORMAL_TASKS := osd_ctx_sched.nsc2 \
                osd_ctx_sched.nsc3 \
                osd_ctx_sched.nsc4 \
                osd_mimo_bank.bank \
                osd_ctx_iso.nsc2 \
                osd_ctx_iso.nsc4 \
                osd_upd_cap.iso \
                osd_upd_cap.pair \
                osd_upd_cap.pair_jump

FORMAL_RESULTS := $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_TASKS))) \
                  $(FORMAL_DIR)/tb_fv_iso.verilator.result

# Concurrent forms of the miter properties, run in Verilator
FORMAL_SIM_SRC := rtl/osd_pkg.sv \
                  rtl/osd_ctx_sched.sv \
                  rtl/osd_ctx_fsm.sv \
                  rtl/osd_ctx.sv \
                  rtl/osd_upd_cap.sv \
                  dv/formal/fv_osd_ctx_iso.sv \
                  dv/formal/fv_osd_upd_cap.sv \
                  dv/formal/tb_fv_iso.sv

.PHONY: formal formal-force

formal: $(FORMAL_RESULTS)
	@cat $(FORMAL_RESULTS)
	@pass=$$(grep -c ' PASS ' $(FORMAL_RESULTS) /dev/null | awk -F: '{s += $$2} END {print s}'); \
	total=$(words $(FORMAL_RESULTS)); \
	fail=$$((total - pass)); \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

# -----------------------------------------------------------------------------
# One task
# -----------------------------------------------------------------------------
# A task passes only when sby ends with DONE (PASS) and exit code 0 within
# FORMAL_TIME seconds. The osd_mimo_bank file has no task section, so its task
# name is dropped on the command line.
$(FORMAL_DIR)/%.result: formal-force
	@mkdir -p $(FORMAL_DIR)
	@name=$*; sby_file=dv/formal/$${name%%.*}.sby; task=$${name#*.}; \
	if ! grep -q '^\[tasks\]' $$sby_file; then task=; fi; \
	start=$$(date +%s); \
	timeout $(FORMAL_TIME) sby -f -d $(FORMAL_DIR)/$$name $$sby_file $$task \
	  > $(FORMAL_DIR)/$$name.log 2>&1; \
	rc=$$?; \
	secs=$$(( $$(date +%s) - start )); \
	status=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(FORMAL_DIR)/$$name.log | tail -1); \
	if [ $$rc -eq 124 ]; then status=TIMEOUT; \
	elif [ -z "$$status" ]; then status=ERROR; \
	elif [ $$rc -ne 0 ] && [ "$$status" = PASS ]; then status=ERROR; fi; \
	printf '%-28s %-8s %5d s\n' $$name $$status $$secs > $@

# -----------------------------------------------------------------------------
# Miter harnesses in Verilator
# -----------------------------------------------------------------------------
$(FORMAL_DIR)/tb_fv_iso.verilator.result: formal-force
	@mkdir -p $(FORMAL_DIR)/sim
	@start=$$(date +%s); \
	status=FAIL; \
	if timeout $(FORMAL_TIME) verilator --binary --timing --assert -Irtl -Wall -Wno-fatal \
	     --x-assign unique --x-initial unique -O1 -CFLAGS -O1 --build-jobs 2 \
	     -Mdir $(FORMAL_DIR)/sim $(FORMAL_SIM_SRC) --top-module tb_fv_iso -o Vtb_fv_iso \
	     > $(FORMAL_DIR)/sim/build.log 2>&1; then \
	  ( cd $(FORMAL_DIR)/sim && timeout $(FORMAL_TIME) ./Vtb_fv_iso +verilator+rand+reset+2 \
	      +verilator+seed+1 > run.log 2>&1 ) \
	    && grep -q '^TEST PASSED' $(FORMAL_DIR)/sim/run.log && status=PASS; \
	else \
	  status=ERROR; \
	fi; \
	secs=$$(( $$(date +%s) - start )); \
	printf '%-28s %-8s %5d s\n' tb_fv_iso.verilator $$status $$secs > $@

formal-force:
