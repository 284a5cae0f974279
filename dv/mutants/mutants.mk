# =============================================================================
# mutants.mk : mutant runs, included by the main Makefile
# =============================================================================
# The rows of the table are deliberate test bugs, applied to copies of rtl/.
# `mutants` runs the rows of the units in ci_units.txt and `mutants-all` runs
# every row. Each row builds with one C++ job, so run make with -j2 at most
# on a shared machine.

MUT_TABLE    := dv/mutants/mutants.tsv
MUT_CI_FILE  := dv/mutants/ci_units.txt
MUT_WAIVERS  := dv/mutants/waivers.tsv
MUT_BUILD    ?= $(BUILD)/mutants
MUT_SCRIPT   := scripts/mutants_run.sh

MUT_CI_UNITS := $(shell grep -v '^\s*\#' $(MUT_CI_FILE) 2>/dev/null)
MUT_ROWS     := $(shell awk -F'\t' '!/^\#/ && $$1 != "id" {print $$1 ":" $$2}' \
                  $(MUT_TABLE) 2>/dev/null)
MUT_ALL_IDS  := $(foreach r,$(MUT_ROWS),$(firstword $(subst :, ,$(r))))
MUT_CI_IDS   := $(foreach r,$(MUT_ROWS),$(if $(filter $(lastword $(subst :, ,$(r))),\
                  $(MUT_CI_UNITS)),$(firstword $(subst :, ,$(r)))))
MUT_ALL_UNITS := $(sort $(foreach r,$(MUT_ROWS),$(lastword $(subst :, ,$(r)))))

# Rows with an equivalence proof run the proof instead of the unit test.
# The proofs take about a quarter of the mutant time on two cores, so the
# CI target records them as not run and make mutants-equiv runs them.
MUT_EQUIV_IDS := $(sort $(basename $(notdir $(wildcard dv/mutants/equiv/M*.eqy dv/mutants/equiv/M*.sby))))
mut_target    = $(if $(filter $(1),$(MUT_EQUIV_IDS)),mutant-equiv-$(1),mutant-$(1))
mut_ci_target = $(if $(filter $(1),$(MUT_EQUIV_IDS)),mutant-noproof-$(1),mutant-$(1))

.PHONY: mutants mutants-all mutants-equiv

# -----------------------------------------------------------------------------
# One row, and one unmutated run per unit
# -----------------------------------------------------------------------------
mutant-%:
	MUT_BUILD=$(MUT_BUILD) $(MUT_SCRIPT) $* $(MUT_TABLE)

mutant-base-%:
	MUT_BUILD=$(MUT_BUILD) $(MUT_SCRIPT) --baseline $*

mutant-equiv-%:
	scripts/mutants_equiv.sh $* $(MUT_BUILD)

mutant-noproof-%:
	@mkdir -p $(MUT_BUILD)/$*
	@printf '%s\t%s\tnot-run\t0\t0\tequivalence proof not run in CI, make mutants-equiv runs it\n' \
	  $* $$(awk -F'\t' '$$1 == "$*" {print $$2}' $(MUT_TABLE)) | tee $(MUT_BUILD)/$*/result.tsv

# -----------------------------------------------------------------------------
# Summary, every run row must be killed and every baseline must pass
# -----------------------------------------------------------------------------
define mut_summary
	@test -f $(MUT_TABLE) || { echo "mutants: no table $(MUT_TABLE)"; exit 1; }
	@test -n "$(1)" || { echo "mutants: no rows selected"; exit 1; }
	@cat $(foreach i,$(1),$(MUT_BUILD)/$(i)/result.tsv) > $(MUT_BUILD)/$(2).tsv
	@column -t -s $$'\t' $(MUT_BUILD)/$(2).tsv
	@test $$(grep -cv '^\s*\(#\|$$\)' $(MUT_WAIVERS)) -le 2 || \
	  { echo "mutants: more than two waivers"; exit 1; }
	@awk -F'\t' 'FNR == NR {if ($$1 !~ /^#/ && NF) waived[$$1] = 1; next} \
	  ($$1 ~ /^base-/ && $$3 != "survived") || \
	  ($$1 !~ /^base-/ && $$3 != "killed" && $$3 != "equivalent" && $$3 != "not-run" && \
	   !($$3 == "survived" && waived[$$1])) {bad++} \
	  ($$1 !~ /^base-/ && $$3 == "not-run") {n++; next} \
	  $$1 !~ /^base-/ {if ($$3 == "killed" || $$3 == "equivalent") k++; else if (waived[$$1]) w++} \
	  END {print "mutants: " k+0 " passed, " bad+0 " failed, " w+0 " waived, " n+0 " not run (equivalence proofs)"; if (bad) exit 1}' \
	  $(MUT_WAIVERS) $(MUT_BUILD)/$(2).tsv
endef

mutants: $(addprefix mutant-base-,$(MUT_CI_UNITS)) $(foreach i,$(MUT_CI_IDS),$(call mut_ci_target,$(i)))
	$(call mut_summary,$(addprefix base-,$(MUT_CI_UNITS)) $(MUT_CI_IDS),results-ci)

mutants-equiv: $(addprefix mutant-equiv-,$(MUT_EQUIV_IDS))
	$(call mut_summary,$(MUT_EQUIV_IDS),results-equiv)

mutants-all: $(addprefix mutant-base-,$(MUT_ALL_UNITS)) $(foreach i,$(MUT_ALL_IDS),$(call mut_target,$(i)))
	$(call mut_summary,$(addprefix base-,$(MUT_ALL_UNITS)) $(MUT_ALL_IDS),results-all)
