# =============================================================================
# Makefile : lint, elaboration and tests of osd
# =============================================================================

SHELL        := /bin/bash
BUILD        ?= build
PYTHON       ?= python3
JOBS         ?= $(shell nproc)

RTL_F        := rtl/osd.f
RTL_SRC      := $(shell cat $(RTL_F)) rtl/osd_types.svh

VERILATOR    ?= verilator
COV_FLAGS    := --coverage-line --coverage-user
# Unit runs take seconds and their builds minutes, so the C++ is compiled
# without optimization. The mutant runs use the same flags, which lets every
# mutant baseline come from the compiler cache. Verilator would otherwise
# group the C++ by the job count, so two groups are fixed, and a mutant
# then recompiles only the group its line changes.
VFLAGS       := --binary --timing --assert -Irtl -Wall -Wno-fatal \
                --x-assign unique --x-initial unique -O2 $(COV_FLAGS) \
                -CFLAGS -O0 --output-groups 2 --build-jobs $(JOBS)

# Verilator's generated makefiles compile through ccache where it is
# installed, which makes the mutant builds and rebuilds of one unit cheap
ifneq ($(shell command -v ccache),)
export OBJCACHE   := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif

UNITS        := $(notdir $(wildcard dv/unit/*))

.PHONY: all ci lint elab elab-full test test-unit test-py test-top test-sweep test-dgd study-16qam \
        study-acq study-dgd study-fxp study-rot study-slips study-window \
        coverage cases frames test-acq $(addprefix unit-,$(UNITS))

all: lint elab test

# -----------------------------------------------------------------------------
# Generated constant tables
# -----------------------------------------------------------------------------
frames:
	$(PYTHON) scripts/gen_frame_tables.py

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint:
	$(VERILATOR) --lint-only -Wall -Irtl -f $(RTL_F) --top-module osd_top
	slang -Irtl -f $(RTL_F) --top osd_top

# -----------------------------------------------------------------------------
# Elaboration checks
# -----------------------------------------------------------------------------
# CI checks a reduced build flat. The default build takes about ten minutes
# and 12 GB flat, so it has its own target.
elab:
	mkdir -p $(BUILD)/elab
	ELAB_TOP=osd_top_reduced ELAB_FLAT=1 TMPDIR=/tmp yosys -q -l $(BUILD)/elab/reduced.log -c syn/elab.tcl

elab-full:
	mkdir -p $(BUILD)/elab
	ELAB_TOP=osd_top ELAB_FLAT=1 TMPDIR=/tmp yosys -q -l $(BUILD)/elab/default.log -c syn/elab.tcl

# -----------------------------------------------------------------------------
# Unit testbenches: dv/unit/<unit>/tb_<unit>.sv, extra sources in extra.f
# -----------------------------------------------------------------------------
define unit_rule
$(BUILD)/unit/$(1)/Vtb_$(1): $(RTL_SRC) $(wildcard dv/unit/$(1)/*)
	mkdir -p $(BUILD)/unit/$(1)
	$(VERILATOR) $(VFLAGS) -Mdir $(BUILD)/unit/$(1) -f $(RTL_F) \
	  $$(if $$(wildcard dv/unit/$(1)/extra.f),-f dv/unit/$(1)/extra.f) \
	  dv/unit/$(1)/tb_$(1).sv --top-module tb_$(1) -o Vtb_$(1) > $(BUILD)/unit/$(1)/build.log 2>&1 \
	  || (tail -40 $(BUILD)/unit/$(1)/build.log; exit 1)

unit-$(1): $(BUILD)/unit/$(1)/Vtb_$(1)
	cd $(BUILD)/unit/$(1) && ./Vtb_$(1) +verilator+rand+reset+2 +verilator+seed+1 | tee run.log
	grep -q "^TEST PASSED" $(BUILD)/unit/$(1)/run.log
endef
$(foreach u,$(UNITS),$(eval $(call unit_rule,$(u))))

test-unit: $(addprefix unit-,$(UNITS))

# -----------------------------------------------------------------------------
# Python models, held to theory
# -----------------------------------------------------------------------------
PYTEST       := $(PYTHON) -m pytest -q -p no:cacheprovider -rxXf

test-py:
	mkdir -p $(BUILD)/py
	cd dv/model && ( $(PYTEST) test_osd_float_rx.py > $(abspath $(BUILD))/py/float_rx.log 2>&1; \
	  echo $$? > $(abspath $(BUILD))/py/float_rx.rc ) & \
	cd dv/model && ( $(PYTEST) test_osd_chan.py test_osd_cases.py > $(abspath $(BUILD))/py/chan.log 2>&1; \
	  echo $$? > $(abspath $(BUILD))/py/chan.rc ) & \
	wait
	cat $(BUILD)/py/float_rx.log $(BUILD)/py/chan.log
	test "$$(cat $(BUILD)/py/float_rx.rc)" = 0 && test "$$(cat $(BUILD)/py/chan.rc)" = 0

# 16QAM penalty breakdown of the float receiver, three runs at a time
STUDY_ARGS   ?=

study-16qam:
	cd dv/model && $(PYTHON) osd_qam_study.py --jobs 3 $(STUDY_ARGS)

# Rotation of 50 krad/s before and after a DGD of T/2 and the static cases,
# with the rotator off and at the float receiver's setting
ROT_STUDY_ARGS ?= --hold --rot off,7/8:0,7/12,6/10

study-rot:
	mkdir -p $(BUILD)/study
	set -o pipefail; cd dv/model && $(PYTHON) osd_trk_study.py --jobs 2 $(ROT_STUDY_ARGS) | tee $(abspath $(BUILD))/study/rot.log

# Slips of the float receiver on the 16QAM BER cases, with and without the
# slip repair, and the 16QAM penalty against the phase-search window
study-slips:
	cd dv/model && $(PYTHON) osd_slip_study.py slips --jobs 2

study-window:
	cd dv/model && $(PYTHON) osd_slip_study.py window --jobs 2

# Output SNR at a DGD of 0, T/4 and T/2 with each stage made ideal, two runs at a time
study-dgd:
	cd dv/model && $(PYTHON) osd_qam_study.py --dgd --jobs 2 $(STUDY_ARGS)

# -----------------------------------------------------------------------------
# Acquisition steps of the chained model against the float receiver
# -----------------------------------------------------------------------------
# The three cases whose fixed-point penalty misses, as case:nsc:p:ntaps:
# superframes:test. A case is checked against its test's status dump when
# make test-top has left one in BUILD/top.
FXP_TRACE    := $(BUILD)/fxp/osd_chain_trace
FXP_CPP      := $(filter-out %/osd_dpi.cpp %/test_model.cpp %/osd_chain_run.cpp, \
                $(wildcard dv/model/cpp/*.cpp))
FXP_CASES    ?= dgd_half:2:4:7:10:corner_dgd_half \
                rot50k_after_dgd:2:4:7:10:fxp_rot50k_after_dgd \
                rot50k_after_16qam:4:8:11:16:fxp_rot50k_after_16qam_full
FXP_FLOAT    ?=

$(FXP_TRACE): $(FXP_CPP) $(wildcard dv/model/cpp/*.h)
	mkdir -p $(dir $@)
	$(CXX) -std=c++17 -O2 -Wall -o $@ $(FXP_CPP)

study-fxp: $(FXP_TRACE)
	set -o pipefail; ( rc=0; for entry in $(FXP_CASES); do \
	  IFS=: read -r name nsc p ntaps sfs test <<< "$$entry"; \
	  cases=$(BUILD)/fxp/cases_$${nsc}_$${p}_sf$${sfs}; \
	  sts=$(BUILD)/top/tb_$${nsc}_$${p}_$${ntaps}_16_4/$$test.sts; \
	  $(PYTHON) dv/tests/gen_cases.py --nsc $$nsc --p $$p --superframes $$sfs --out $$cases $$name > /dev/null && \
	  $(PYTHON) dv/tests/fxp_timeline.py --case-dir $$cases --case $$name --nsc $$nsc --p $$p \
	    --ntaps $$ntaps --trace $(FXP_TRACE) $$(test -f $$sts && echo --sts $$sts) \
	    $(if $(FXP_FLOAT),--float $(FXP_FLOAT)) || rc=1; \
	done; exit $$rc ) 2>&1 | tee $(BUILD)/fxp/timeline.log

# Acquisition steps of the chained model on the acquisition cases of the
# default build, every context alone and all at once, at eight enable times
ACQ_CASES    ?= acq_dgd_half acq_dgd_035 acq_singular acq_four_16qam acq_four_qpsk_dgd \
                dgd_half_psp0 dgd_half_psp22 dgd_half_psp45 half_symbol offset_350_ppm four_dgd \
                $(foreach k,1 2,$(addsuffix -r$(k),acq_dgd_half acq_dgd_035 acq_singular \
                  acq_four_16qam acq_four_qpsk_dgd))
ACQ_ARGS     ?= --starts 40,140,260,400,530,660,800,930

study-acq: $(FXP_TRACE)
	mkdir -p $(BUILD)/acq
	set -o pipefail; $(PYTHON) dv/tests/acq_study.py --trace $(FXP_TRACE) --out $(BUILD)/acq/cases \
	  --jobs 2 $(ACQ_ARGS) $(ACQ_CASES) | tee $(BUILD)/acq/study.log

# -----------------------------------------------------------------------------
# Stimulus cases for a build
# -----------------------------------------------------------------------------
CASE_NSC     ?= 4
CASE_P       ?= 8

cases:
	$(PYTHON) dv/tests/gen_cases.py --nsc $(CASE_NSC) --p $(CASE_P) --out $(BUILD)/cases/nsc$(CASE_NSC)_p$(CASE_P)

# -----------------------------------------------------------------------------
# Top-level tests and lane models, with the sweep builds that CI runs
# -----------------------------------------------------------------------------
TOP_LISTS    ?= dv/tests/top.list dv/tests/sweep_ci.list

test-top:
	$(PYTHON) dv/tb/run_top.py --build $(BUILD)/top --jobs $(JOBS) $(addprefix --list ,$(TOP_LISTS))

# Parameter sweep, CI builds and the rest
test-sweep:
	$(PYTHON) dv/tb/run_top.py --build $(BUILD)/sweep --jobs $(JOBS) \
	  --list dv/tests/sweep_ci.list --list dv/tests/sweep.list

# Held frame lock on the second half of the DGD of T/2 matrix
test-dgd:
	$(PYTHON) dv/tb/run_top.py --build $(BUILD)/top --jobs $(JOBS) --list dv/tests/dgd.list

# Lone acquisitions and held data at DGDs near T/2, default build
test-acq:
	$(PYTHON) dv/tb/run_top.py --build $(BUILD)/top --jobs $(JOBS) --list dv/tests/acq.list

test: test-unit test-py test-top

# -----------------------------------------------------------------------------
# Coverage of the RTL, from the instrumented unit and top-level runs
# -----------------------------------------------------------------------------
# Every unit and top-level build carries line and cover-point counters, so
# this target only merges what make test left behind. No data is a failure.
COV_DIR      := $(BUILD)/coverage
COV_DATA      = $(wildcard $(BUILD)/unit/*/coverage.dat $(BUILD)/top/*.dat)

coverage:
	mkdir -p $(COV_DIR)
	test -n "$(COV_DATA)" || { echo "coverage: no data, run make test first"; exit 1; }
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DATA)
	verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat > /dev/null
	$(PYTHON) scripts/coverage_report.py $(COV_DIR)/merged.dat dv/coverage/exclusions.tsv \
	  $(COV_DIR)/report.txt dv/coverage/known.tsv

# -----------------------------------------------------------------------------
# Continuous integration
# -----------------------------------------------------------------------------
# The default build's compile and its tests are the longest chain, so the
# top-level runs start first at normal priority. Lint, elaboration and the
# unit and model tests run beside them under nice and take the cores those
# runs leave idle. The proofs and the mutant runs have wall-clock limits,
# so they wait for both parts, which leaves them the whole machine. The
# mutants run one per core and take the unit builds' objects from the
# compiler cache. Every part runs to its end, and a part that fails leaves
# a mark in CI_DIR, which make ci names before it fails.
CI_DIR       := $(BUILD)/ci
CI_NICE      := nice -n 19

.PHONY: ci-top ci-checks ci-formal ci-mutants

ci:
	rm -rf $(CI_DIR)
	mkdir -p $(CI_DIR)
	$(MAKE) -j4 --output-sync=line --no-print-directory ci-formal ci-mutants
	$(MAKE) coverage || touch $(CI_DIR)/coverage.failed
	@failed=$$(cd $(CI_DIR) && ls *.failed 2>/dev/null | sed 's/\.failed$$//'); \
	if [ -n "$$failed" ]; then echo "ci: failed:" $$failed; exit 1; fi; \
	echo "ci: every part passed"

ci-top:
	$(MAKE) test-top || touch $(CI_DIR)/test-top.failed

ci-checks:
	$(CI_NICE) $(MAKE) lint || touch $(CI_DIR)/lint.failed
	$(CI_NICE) $(MAKE) elab || touch $(CI_DIR)/elab.failed
	$(CI_NICE) $(MAKE) -k -j4 JOBS=2 test-unit test-py || touch $(CI_DIR)/test-unit.failed

ci-formal: ci-top ci-checks
	$(MAKE) -k -j3 formal || touch $(CI_DIR)/formal.failed

ci-mutants: ci-top ci-checks
	$(MAKE) -k -j$(JOBS) mutants || touch $(CI_DIR)/mutants.failed

include dv/mutants/mutants.mk
include dv/formal/formal.mk
include syn/synth.mk
include syn/pnr.mk
