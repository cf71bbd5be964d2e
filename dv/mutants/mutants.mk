# Mutation flow

MUTANT_DIR := dv/mutants
MUTANT_TABLE := $(MUTANT_DIR)/mutants.tsv
MUTANT_WORK := $(BUILD)/mutants
MUTANT_UNITS ?= all
MUTANT_SELECT ?=
MUTANT_COUNT ?= 30
MUTANT_SEED ?= ardabil-mutants-1

# Parts that make mutants-draw fills to their own rows, all when empty
MUTANT_PARTS ?=

# Each copy is one make job with a one-job build, so make's own job count
# sets how many copies run at once. The copies are built without C++
# optimization, since their simulator builds take far longer than their
# runs, except for the tests named in MUTANT_OPTIMIZED. The flags reach the
# simulator's own makefile through the environment.
MUTANT_BUILD_JOBS ?= 1
MUTANT_CXXFLAGS ?= -O0
MUTANT_OPTIMIZED ?= test-label

MUTANT_RUN = $(PYTHON) $(MUTANT_DIR)/run.py --table $(MUTANT_TABLE) \
  --work $(MUTANT_WORK) --results $(RESULTS) --units "$(MUTANT_UNITS)" --rows "$(MUTANT_SELECT)" --seed $(SEED) \
  --make-jobs $(MUTANT_BUILD_JOBS) --cxxflags="$(MUTANT_CXXFLAGS)" \
  $(addprefix --optimized ,$(MUTANT_OPTIMIZED))

.PHONY: mutants mutants-draw mutants-prove

# Directed tests for rows that the unit tests missed or caught slowly
TESTS += mutants_ctl_cmd mutants_ctl_tbl
$(eval $(call verilator_test,mutants_ctl_cmd,tb_ctl_cmd,$(MUTANT_DIR)/tests/ctl_cmd.f))
$(eval $(call verilator_test,mutants_ctl_tbl,tb_ctl_tbl,$(MUTANT_DIR)/tests/ctl_tbl.f))

# Each row runs on its own copy of the sources. The summary counts a row
# only where its test passed on the unchanged sources in make test, whose
# run of that test does not hold up the rows. The table is read only when
# a mutant target is asked for.
ifneq ($(filter mutants mutant-%,$(MAKECMDGOALS)),)
MUTANT_ROWS := $(shell $(MUTANT_RUN) list)
MUTANT_IDS := $(foreach row,$(MUTANT_ROWS),$(word 1,$(subst :, ,$(row))))
MUTANT_TESTS := $(sort $(foreach row,$(MUTANT_ROWS),$(word 2,$(subst :, ,$(row)))))

define mutant_row_rule
.PHONY: mutant-$(1)
mutant-$(1):
	@$$(MUTANT_RUN) one $(1)
endef

$(foreach id,$(MUTANT_IDS),$(eval $(call mutant_row_rule,$(id))))
endif

# A test that fails unchanged is reported by its rows, so the summary decides
mutants: $(patsubst test-%,result-%,$(MUTANT_TESTS)) $(addprefix mutant-,$(MUTANT_IDS))
	@$(MUTANT_RUN) summary

mutants-draw:
	$(PYTHON) $(MUTANT_DIR)/draw.py --table $(MUTANT_TABLE) --count $(MUTANT_COUNT) \
	  --seed $(MUTANT_SEED) --scratch $(MUTANT_WORK)/draw --verilator $(VERILATOR) \
	  $(if $(MUTANT_PARTS),--parts $(MUTANT_PARTS))

# Rows proved equivalent, each with its configuration in equiv/, and the
# jobs of each proof
MUTANT_PROOFS = $(basename $(notdir $(wildcard $(MUTANT_DIR)/equiv/*.eqy)))
MUTANT_PROOF_JOBS ?= 2

mutants-prove:
	@for id in $(MUTANT_PROOFS); do \
	  $(MUTANT_RUN) --make-jobs $(MUTANT_PROOF_JOBS) prove $$id || exit 1; \
	done
