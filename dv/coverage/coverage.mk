# Line, branch and cover point coverage of the shipped RTL
#
# make coverage rebuilds every test that has a coverage build with line and
# user coverage and the cover modules of dv/coverage bound in, runs it with
# its short seed, merges the data of the runs that passed and checks the
# figures against the test plan.

COV_DIR := $(BUILD)/coverage
COV_WORK := $(COV_DIR)/work
COV_RUN_DIR := $(COV_DIR)/runs
COV_SOURCE_DIR := dv/coverage
COV_LIST := $(COV_SOURCE_DIR)/cover.f
COV_SOURCES = $(shell sed -e 's|//.*||' $(COV_LIST)) $(COV_LIST)
COV_EXCLUSIONS := $(COV_SOURCE_DIR)/exclusions.txt
COV_PLAN := doc/test_plan.rst
COV_RTL = $(wildcard rtl/*.v)
COVERAGE_MIN ?= 90
COV_TB_TIMEOUT ?= 1200
VERILATOR_COVERAGE ?= verilator_coverage

# Options added to every coverage build. Verilator's line coverage also
# counts both arms of every if and ?: as branch points, and each case item
# and else-if arm as a line point.
COV_VFLAGS := --coverage-line --coverage-user -Irtl -f $(COV_LIST)

# Test makefiles that the Makefile does not read yet are given to every
# coverage sub-make, so that their targets exist there
COV_TEST_MAKEFILES := dv/tb/tb.mk $(wildcard dv/tests/*.mk) dv/unit/ftab/tb/ftab_tb.mk \
  dv/unit/ovlctl/ovlctl.mk
COV_MAKEFILE_ARGS ?= -f $(firstword $(MAKEFILE_LIST)) \
  $(foreach file,$(wildcard $(COV_TEST_MAKEFILES)),$(if $(filter $(file),$(MAKEFILE_LIST)),,-f $(file)))
COV_SUBMAKE = $(MAKE) --no-print-directory $(COV_MAKEFILE_ARGS) \
  COV_MAKEFILE_ARGS='$(COV_MAKEFILE_ARGS)' BUILD=$(COV_WORK)

# Runs: the unit tests, and one per top-level test that the Makefile reads
COVERAGE_UNIT_RUNS ?= prims prims_macros parse label slotvd slotvd_macros ovlctl ftab \
  ftab_smoke ftab_age
COVERAGE_TB_TESTS ?= $(TB_TESTS) $(addprefix review_,$(REVIEW_TESTS))
COVERAGE_RUNS = $(COVERAGE_UNIT_RUNS) $(addprefix tb_,$(COVERAGE_TB_TESTS))

.PHONY: coverage cov-prepare cov-build-tb cov-tb-prepare cov-tb-one

# Start again from empty coverage builds when a cover module changes
$(COV_DIR)/cover.stamp: $(COV_SOURCES)
	@echo "coverage: cover modules changed, removing the old coverage builds"
	@rm -rf $(COV_WORK)
	@mkdir -p $(COV_DIR)
	@touch $@

cov-prepare: $(COV_DIR)/cover.stamp
	@$(call check_files,$(COV_LIST))
	@mkdir -p $(COV_RUN_DIR)
	@echo "coverage: building the reference model in $(COV_WORK)"
	@$(COV_SUBMAKE) model > $(COV_RUN_DIR)/model.log 2>&1 \
	  || { tail -20 $(COV_RUN_DIR)/model.log; exit 1; }

COV_COMMA := ,

# $(call cov_record,NAME,COMMAND) runs COMMAND into the log of run NAME and
# records pass or fail there, without failing
define cov_record
	@rm -rf $(COV_RUN_DIR)/$(1) $(COV_RUN_DIR)/$(1).status
	@mkdir -p $(COV_RUN_DIR)/$(1)
	@if ( $(2) ) > $(COV_RUN_DIR)/$(1).log 2>&1; then \
	  echo pass > $(COV_RUN_DIR)/$(1).status; \
	  echo "coverage: $(1) passed"; \
	else \
	  echo fail > $(COV_RUN_DIR)/$(1).status; \
	  echo "coverage: $(1) FAILED, end of $(COV_RUN_DIR)/$(1).log:"; \
	  tail -15 $(COV_RUN_DIR)/$(1).log | sed 's/^/    /'; \
	fi
endef

# Tests built by the Makefile's own rule, which leaves coverage.dat in
# their build folder. The simulator's wrapper script appends the options of
# an environment variable named VERILATOR_TEST_FLAGS, so the override is
# kept out of the environment, or every option would be given twice.
unexport VERILATOR_TEST_FLAGS

define cov_plain_test
.PHONY: cov-run-$(1)
cov-run-$(1): cov-prepare
	$$(call cov_record,$(1),\
	  rm -f $(COV_WORK)/$(1)/coverage.dat && \
	  $$(COV_SUBMAKE) VERILATOR_TEST_FLAGS='$$(VERILATOR_TEST_FLAGS) $$(COV_VFLAGS)' test-$(1) && \
	  cp $(COV_WORK)/$(1)/coverage.dat $(COV_RUN_DIR)/$(1)/$(1).dat)
endef

$(foreach name,prims prims_macros slotvd slotvd_macros ovlctl,$(eval $(call cov_plain_test,$(name))))

# Parser, through its own coverage target
.PHONY: cov-run-parse cov-run-label cov-run-ftab cov-run-ftab_smoke cov-run-ftab_age
cov-run-parse: cov-prepare
	$(call cov_record,parse,\
	  $(COV_SUBMAKE) PARSE_EXTRA_VFLAGS='-Irtl -f $(COV_LIST)' parse-coverage && \
	  cp $(COV_WORK)/unit/parse/cov_*.dat $(COV_RUN_DIR)/parse/)

# Label and RFC tests, whose runs leave their data in LABEL_OUT
COV_LABEL_OUT := $(COV_WORK)/unit/label
cov-run-label: cov-prepare
	$(call cov_record,label,\
	  rm -f $(COV_LABEL_OUT)/*.dat && \
	  $(COV_SUBMAKE) LABEL_OUT=$(COV_LABEL_OUT) LBLGEN=$(COV_WORK)/model/ard_lblgen \
	    LABEL_EXTRA_VFLAGS='$(COV_VFLAGS)' label-test label-model-test rfc-test && \
	  cp $(COV_LABEL_OUT)/*.dat $(COV_RUN_DIR)/label/)

# Flow-table unit testbench, through its simulator options
cov-run-ftab: cov-prepare
	$(call cov_record,ftab,\
	  rm -f $(COV_WORK)/ftab-unit/coverage.dat && \
	  $(COV_SUBMAKE) FTAB_TB_VFLAGS='$(COV_VFLAGS)' test-ftab-unit && \
	  cp $(COV_WORK)/ftab-unit/coverage.dat $(COV_RUN_DIR)/ftab/ftab.dat)

# Flow-table smoke test in both layouts, through its simulator options.
# Its runs leave coverage.dat in the folder of each layout. FTAB_ROOT is
# set here because its default is found from the last makefile read, which
# is not the smoke test's own once other makefiles follow it.
COV_FTAB_SMOKE := $(abspath $(COV_WORK))/ftab-smoke
cov-run-ftab_smoke: FTAB_ROOT := $(CURDIR)
cov-run-ftab_smoke: cov-prepare
	$(call cov_record,ftab_smoke,\
	  rm -f $(COV_FTAB_SMOKE)/*/coverage.dat && \
	  $(COV_SUBMAKE) FTAB_ROOT=$(CURDIR) FTAB_BUILD=$(COV_FTAB_SMOKE) \
	    FTAB_VFLAGS='$(FTAB_VFLAGS) $(COV_VFLAGS)' \
	    ftab-smoke-full ftab-smoke-small && \
	  cp $(COV_FTAB_SMOKE)/full/coverage.dat $(COV_RUN_DIR)/ftab_smoke/full.dat && \
	  cp $(COV_FTAB_SMOKE)/small/coverage.dat $(COV_RUN_DIR)/ftab_smoke/small.dat)

# Time base and sweep test of the flow-table smoke makefile, built here
# from its sources and options because its rule takes no extra options
COV_FTAB_AGE := $(COV_WORK)/ftab-age
cov-run-ftab_age: FTAB_ROOT := $(CURDIR)
cov-run-ftab_age: cov-prepare
	$(call cov_record,ftab_age,\
	  mkdir -p $(COV_FTAB_AGE) && \
	  $(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -Wno-DECLFILENAME -Irtl \
	    $(COV_VFLAGS) --top-module age_smoke_tb -Mdir $(COV_FTAB_AGE) $(FTAB_AGE_SOURCES) \
	    > $(COV_FTAB_AGE)/build.log 2>&1 && \
	  $(COV_FTAB_AGE)/Vage_smoke_tb +verilator+error+limit+20 \
	    +verilator+coverage+file+$(COV_RUN_DIR)/ftab_age/age.dat > $(COV_FTAB_AGE)/run.log 2>&1 && \
	  grep -q "^1 passed$(COV_COMMA) 0 failed" $(COV_FTAB_AGE)/run.log)

# Top-level testbench: one build, then one run per test
cov-build-tb: cov-prepare
	@echo "coverage: building the top-level testbench"
	@rm -f $(COV_RUN_DIR)/tb_build.status
	@if $(COV_SUBMAKE) TB_VERILATOR_FLAGS='$(TB_VERILATOR_FLAGS) $(COV_VFLAGS)' cov-tb-prepare \
	  > $(COV_RUN_DIR)/tb_build.log 2>&1; then \
	  echo pass > $(COV_RUN_DIR)/tb_build.status; \
	else \
	  echo fail > $(COV_RUN_DIR)/tb_build.status; \
	  echo "coverage: the top-level testbench did not build, end of $(COV_RUN_DIR)/tb_build.log:"; \
	  tail -15 $(COV_RUN_DIR)/tb_build.log | sed 's/^/    /'; \
	fi

# A pattern rule, so that tests added to TB_TESTS later need no edit here
cov-run-tb_%: cov-build-tb
	$(call cov_record,tb_$*,\
	  { grep -qx pass $(COV_RUN_DIR)/tb_build.status \
	    || { echo "the testbench did not build: $(COV_RUN_DIR)/tb_build.log"; false; }; } && \
	  $(COV_SUBMAKE) COV_TB_TEST=$* COV_TB_DATA=$(abspath $(COV_RUN_DIR))/tb_$*/tb_$*.dat cov-tb-one)

# One top-level run inside a coverage sub-make, with a time limit
cov-tb-one:
	@test -x $(TB_SIM) || { echo "missing $(TB_SIM)"; exit 1; }
	@echo "tb $(COV_TB_TEST): running with seed $(TB_SEED)"
	timeout $(COV_TB_TIMEOUT) $(TB_SIM) +test=$(COV_TB_TEST) $(TB_RUN_FLAGS) \
	  +verilator+coverage+file+$(COV_TB_DATA)

# Prerequisite lists below are expanded a second time, after every test
# makefile has been read
.SECONDEXPANSION:

# Testbench, its C library and the traffic of every test, in a sub-make
cov-tb-prepare: $$(TB_SIM) $$(TB_SO) tb-cases $$(if $$(REVIEW_TESTS),tb-review-cases)

# Merge the runs that passed and check the figures
coverage: $$(addprefix cov-run-,$$(COVERAGE_RUNS))
	@$(if $(COVERAGE_TB_TESTS),,echo "coverage: no top-level test is part of this run")
	@data=""; \
	for run in $(COVERAGE_RUNS); do \
	  if grep -qx pass $(COV_RUN_DIR)/$$run.status 2>/dev/null; then \
	    data="$$data $$(ls $(COV_RUN_DIR)/$$run/*.dat 2>/dev/null)"; \
	  fi; \
	done; \
	if [ -z "$${data// /}" ]; then echo "coverage: no run passed, nothing to merge"; exit 1; fi; \
	echo "coverage: merging $$(echo $$data | wc -w) data files"; \
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $$data
	@rm -rf $(COV_DIR)/annotated
	@$(VERILATOR_COVERAGE) --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat \
	  > $(COV_DIR)/tool_summary.txt
	@$(PYTHON) $(COV_SOURCE_DIR)/report.py --root . --rtl $(COV_RTL) \
	  --exclusions $(COV_EXCLUSIONS) --plan $(COV_PLAN) \
	  --cover-sources $(filter %.sv,$(COV_SOURCES)) \
	  --runs $(COVERAGE_RUNS) --run-dir $(COV_RUN_DIR) --merged $(COV_DIR)/merged.dat \
	  --tool-summary $(COV_DIR)/tool_summary.txt --minimum $(COVERAGE_MIN) \
	  --out $(COV_DIR)/report.txt
