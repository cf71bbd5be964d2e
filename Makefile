# Ardabil-SPC build and test

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

BUILD ?= build
RESULTS := $(BUILD)/results
SEED ?= 1
JOBS ?= $(shell nproc)
BUILD_JOBS ?= 4
MAKEFLAGS += --jobs=$(JOBS) --output-sync=target
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang

# Cache the simulator builds' compiles where ccache is installed, because
# every build compiles the same simulator runtime. The mutant copies
# inherit these settings, and paths below the repository are hashed
# relative to it, so that the copies share the entries.
OBJCACHE ?= $(if $(shell command -v ccache 2> /dev/null),ccache)
export OBJCACHE
ifneq ($(OBJCACHE),)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros
endif

# Shipped builds, as top:file-list. Every one is linted, in both RAM
# configurations, and elaborated for synthesis.
LINT_TOPS := \
  ard_fifo:rtl/ard_prims.f \
  ard_ram_1rw:rtl/ard_prims.f \
  ard_ram_1r1w:rtl/ard_prims.f \
  ard_parse:rtl/ard_parse.f \
  ard_label:rtl/ard_label.f \
  ard_rfc:rtl/ard_rfc.f \
  ard_ovl:rtl/ard_ovl.f \
  ard_ctl:rtl/ard_ctl.f \
  ard_top:rtl/ard_top.f \
  ard_slot:rtl/ard_slot.f \
  ard_ftab:rtl/ard_flow.f \
  ard_hash:rtl/ard_flow.f \
  ard_age:rtl/ard_flow.f \
  ard_verdict:rtl/ard_verdict.f \
  ard_cookie:rtl/ard_cookie.f \
  ard_resp:rtl/ard_resp.f
ELAB_TOPS := $(LINT_TOPS)

# Reduced table sizes of ard_top for the layout flow, as NAME=VALUE. The
# reduced build is linted and elaborated beside the full one.
REDUCED_TOP := ard_top
REDUCED_LIST := rtl/ard_top.f
REDUCED_PARAMS := FT_BUCKETS=32 FT_WAYS=2 LBL_L3_DEPTH=16 LBL_L4_DEPTH=16 \
  RFC_PORT_DEPTH=16 RFC_PROTO_DEPTH=16 RFC_T1_DEPTH=16 RFC_T2_DEPTH=16 \
  RFC_T3_DEPTH=16 OVL_RULES=16 CNT_RULES=64

INCLUDE_DIRS := rtl
RAM_MACRO_DEFINE := ARD_RAM_MACROS
RAM_MACRO_MODELS := rtl/macro_models/macro_models.f
VERILATOR_WAIVERS := rtl/lint_waivers.vlt
SLANG_WAIVERS := rtl/lint_waivers_slang.f

# Tests run by make test, each a test-NAME target, and those among them that
# are known to fail. Every known failure has an entry in KNOWN_ISSUES.
TESTS := prims prims_macros prims_4state
KNOWN_FAIL :=
KNOWN_ISSUES := doc/known_issues.rst

VERILATOR_LINT_FLAGS := --lint-only --quiet -Wall $(addprefix -I,$(INCLUDE_DIRS))
SLANG_FLAGS := --std 1364-2005 -Wextra -Werror $(addprefix -I ,$(INCLUDE_DIRS))
VERILATOR_TEST_FLAGS := --binary --assert --timing \
  --x-assign unique --x-initial unique \
  -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_GLOBAL=-O2 \
  $(addprefix -I,$(INCLUDE_DIRS)) -j $(BUILD_JOBS)
VERILATOR_RUN_FLAGS = +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2

# Coverage builds. With COVERAGE=1 every Verilator test is built with line
# and user coverage and the cover modules bound in, and leaves its data for
# make coverage. The variable is kept out of the environment so that the
# mutation flow, which starts make afresh in its copies, builds plain tests.
COVERAGE ?= 0
unexport COVERAGE
COV_VFLAGS := --coverage-line --coverage-user -Irtl -f dv/coverage/cover.f
ifeq ($(COVERAGE),1)
VERILATOR_TEST_FLAGS += $(COV_VFLAGS)
endif
RAM_MACRO_FLAGS := -D$(RAM_MACRO_DEFINE) -f $(RAM_MACRO_MODELS)

top_of = $(word 1,$(subst :, ,$(1)))
list_of = $(word 2,$(subst :, ,$(1)))

# Fail unless a file list and every file it names, through nested lists, exist
define check_files
check_list() { \
  test -f "$$1" || { echo "missing file list $$1"; return 1; }; \
  set -- $$(sed -e 's|//.*||' -e 's|#.*||' "$$1"); \
  while [ $$# -gt 0 ]; do \
    case "$$1" in \
      -f|-F) check_list "$$2" || return 1; shift ;; \
      -*|+*) ;; \
      *) test -f "$$1" || { echo "missing file $$1"; return 1; } ;; \
    esac; \
    shift; \
  done; \
}; \
for list in $(1); do check_list "$$list"; done
endef

# Tools that every flow needs. The include below adds its own.
REQUIRED_TOOLS := $(VERILATOR) $(SLANG) $(PYTHON) verible-verilog-format

.PHONY: help all check-tools format format-check lint elab test coverage formal synth pnr clean

help:
	@echo "make lint       lint every shipped build"
	@echo "make elab       read every shipped build for synthesis and check its structure"
	@echo "make test       run every self-checking test and print a summary"
	@echo "make test-NAME  run one test ($(TESTS))"
	@echo "make format     format the RTL and checkers in place"
	@echo "make check-tools"
	@echo "make ci-prepare | ci-first  the two steps of CI's schedule, see .ci/run"
	@echo "make mutants    run the mutant rows of the units in MUTANT_UNITS"
	@echo "make mutants-draw  add rows to the mutant table up to MUTANT_COUNT"
	@echo "make mutants-prove  run the equivalence proofs of the mutant table"
	@echo "make coverage   merge and check the coverage of make COVERAGE=1 test"
	@echo "make formal     run the proofs of CI; make formal-deep the deeper ones, formal-NAME one"
	@echo "make model-label-sizes  size the label search and a four-stage trie for the label sets"
	@echo "make synth | syn-ftab | syn-parse | syn-label | pnr"
	@echo "make pnr-equiv | pnr-equiv-synth | pnr-sim-smoke | pnr-sim-reset  checks of the reduced layout and its netlists"
	@echo "make clean"

all: lint elab test

include tools/tools.mk

check-tools:
	@missing=0; \
	for tool in $(REQUIRED_TOOLS); do \
	  if command -v $$tool > /dev/null; then echo "found $$tool: $$(command -v $$tool)"; \
	  else echo "missing tool $$tool"; missing=1; fi; \
	done; \
	exit $$missing

# Formatting of hand-written RTL and checkers
FORMAT_FILES = $(wildcard rtl/*.v rtl/macro_models/*.v rtl/sva/*.sv)

format:
	verible-verilog-format --inplace $(FORMAT_FILES)

format-check:
	@status=0; \
	for file in $(FORMAT_FILES); do \
	  verible-verilog-format --verify "$$file" > /dev/null 2>&1 || { echo "needs formatting: $$file"; status=1; }; \
	done; \
	exit $$status

# Lint

LINT_TARGETS := $(foreach entry,$(LINT_TOPS),\
  $(addsuffix -$(call top_of,$(entry)),lint-verilator lint-verilator-macros lint-slang lint-slang-macros))

define lint_rules
.PHONY: lint-verilator-$(1) lint-verilator-macros-$(1) lint-slang-$(1) lint-slang-macros-$(1)
lint-verilator-$(1):
	@$$(call check_files,$(2) $(RAM_MACRO_MODELS))
	@echo "lint: $(1) with behavioural RAMs, Verilator"
	$(VERILATOR) $(VERILATOR_LINT_FLAGS) --top-module $(1) $(VERILATOR_WAIVERS) -f $(2)
lint-verilator-macros-$(1):
	@$$(call check_files,$(2) $(RAM_MACRO_MODELS))
	@echo "lint: $(1) with RAM macros, Verilator"
	$(VERILATOR) $(VERILATOR_LINT_FLAGS) --top-module $(1) $(VERILATOR_WAIVERS) -f $(2) $(RAM_MACRO_FLAGS)
lint-slang-$(1):
	@$$(call check_files,$(2) $(RAM_MACRO_MODELS) $(SLANG_WAIVERS))
	@echo "lint: $(1) with behavioural RAMs, slang"
	$(SLANG) $(SLANG_FLAGS) -f $(SLANG_WAIVERS) --top $(1) -f $(2)
lint-slang-macros-$(1):
	@$$(call check_files,$(2) $(RAM_MACRO_MODELS) $(SLANG_WAIVERS))
	@echo "lint: $(1) with RAM macros, slang"
	$(SLANG) $(SLANG_FLAGS) -f $(SLANG_WAIVERS) --top $(1) -f $(2) $(RAM_MACRO_FLAGS)
endef

$(foreach entry,$(LINT_TOPS),$(eval $(call lint_rules,$(call top_of,$(entry)),$(call list_of,$(entry)))))

# Lint the reduced build of the layout flow beside the full one
REDUCED_G_FLAGS := $(addprefix -G,$(REDUCED_PARAMS))
REDUCED_LINT_TARGETS := lint-verilator-reduced lint-verilator-macros-reduced \
  lint-slang-reduced lint-slang-macros-reduced

.PHONY: $(REDUCED_LINT_TARGETS)
lint-verilator-reduced:
	@echo "lint: reduced $(REDUCED_TOP) with behavioural RAMs, Verilator"
	$(VERILATOR) $(VERILATOR_LINT_FLAGS) --top-module $(REDUCED_TOP) $(VERILATOR_WAIVERS) -f $(REDUCED_LIST) $(REDUCED_G_FLAGS)
lint-verilator-macros-reduced:
	@echo "lint: reduced $(REDUCED_TOP) with RAM macros, Verilator"
	$(VERILATOR) $(VERILATOR_LINT_FLAGS) --top-module $(REDUCED_TOP) $(VERILATOR_WAIVERS) -f $(REDUCED_LIST) $(REDUCED_G_FLAGS) $(RAM_MACRO_FLAGS)
lint-slang-reduced:
	@echo "lint: reduced $(REDUCED_TOP) with behavioural RAMs, slang"
	$(SLANG) $(SLANG_FLAGS) -f $(SLANG_WAIVERS) --top $(REDUCED_TOP) -f $(REDUCED_LIST) $(REDUCED_G_FLAGS)
lint-slang-macros-reduced:
	@echo "lint: reduced $(REDUCED_TOP) with RAM macros, slang"
	$(SLANG) $(SLANG_FLAGS) -f $(SLANG_WAIVERS) --top $(REDUCED_TOP) -f $(REDUCED_LIST) $(REDUCED_G_FLAGS) $(RAM_MACRO_FLAGS)

LINT_TARGETS += $(REDUCED_LINT_TARGETS)

lint: $(LINT_TARGETS)
	@echo "lint: $(words $(LINT_TARGETS)) runs passed"

# Elaboration for synthesis

elab: $(ELAB_TARGETS)
	@echo "elab: $(words $(ELAB_TARGETS)) tops passed"

# Tests

# $(call build_failure,LOG) prints a failed simulator build: the compiler's
# first error lines, which a parallel build can push out of the tail, then
# the tail and the free disk space.
build_failure = { echo "build failed, first errors of $(1):"; \
  grep -m 20 -E 'error|Error|Killed|killed|No space|fatal' $(1) | sed 's/^/  /'; \
  echo "end of $(1):"; tail -40 $(1); df -h $(dir $(1)) | tail -1; exit 1; }

# $(call verilator_test,NAME,TOP,FILE_LIST,C_SOURCES,EXTRA_FLAGS,PLUSARGS)
# defines test-NAME, which builds TOP in $(BUILD)/NAME and runs it there with
# SEED. The run gets +top_dir= with the repository path for its input files.
define verilator_test
.PHONY: test-$(1)
test-$(1):
	@$$(call check_files,$(3))
	@mkdir -p $(BUILD)/$(1)
	@echo "test $(1): building $(2)"
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) --top-module $(2) $(VERILATOR_WAIVERS) -f $(3) $(4) $(5) \
	  --Mdir $(BUILD)/$(1) -o V$(2) > $(BUILD)/$(1)/build.log 2>&1 \
	  || $$(call build_failure,$(BUILD)/$(1)/build.log)
	@echo "test $(1): running with seed $(SEED)"
	@rm -f $(BUILD)/$(1)/coverage.dat
	cd $(BUILD)/$(1) && ./V$(2) $(VERILATOR_RUN_FLAGS) +top_dir=$(CURDIR) $(6)
endef

# $(call python_test,NAME,SCRIPT,ARGS) defines test-NAME, which runs SCRIPT
# with its scratch folder in TEST_BUILD_DIR.
define python_test
.PHONY: test-$(1)
test-$(1):
	@test -f $(2) || { echo "missing test script $(2)"; exit 1; }
	@mkdir -p $(BUILD)/$(1)
	@echo "test $(1): running $(2)"
	TEST_BUILD_DIR=$(abspath $(BUILD)/$(1)) TEST_SEED=$(SEED) $(PYTHON) $(2) $(3)
endef

$(eval $(call verilator_test,prims,tb_prims,dv/unit/prims/prims.f))
$(eval $(call verilator_test,prims_macros,tb_prims,dv/unit/prims/prims.f,,$(RAM_MACRO_FLAGS)))
$(eval $(call four_state_test,prims_4state,tb_prims,dv/unit/prims/prims.f))

# Reference model, unit and top-level tests
MODEL_BUILD := $(BUILD)/model
LABEL_OUT := $(BUILD)/unit/label
FTAB_ROOT := $(CURDIR)
FTAB_BUILD := $(abspath $(BUILD))/ftab-smoke

# Coverage builds keep their own binaries where a build is reused
ifeq ($(COVERAGE),1)
LABEL_OUT := $(BUILD)/unit/label-cov
TB_BUILD := $(BUILD)/tb-cov
PARSE_EXTRA_VFLAGS := -Irtl -f dv/coverage/cover.f
LABEL_EXTRA_VFLAGS := $(COV_VFLAGS)
FTAB_EXTRA_VFLAGS := $(COV_VFLAGS)
endif
TEST_MAKEFILES := \
  dv/model/model.mk \
  dv/unit/slotvd/slotvd.mk \
  dv/unit/cookie/cookie.mk \
  dv/unit/resp/resp.mk \
  dv/unit/vdgen/vdgen.mk \
  dv/unit/parse/parse.mk \
  dv/unit/label/label.mk \
  dv/unit/ftab/ftab.mk \
  dv/unit/ftab/tb/ftab_tb.mk \
  dv/unit/ovlctl/ovlctl.mk \
  dv/tb/tb.mk \
  dv/tests/review.mk
$(foreach file,$(TEST_MAKEFILES),$(if $(wildcard $(file)),,$(error missing test makefile $(file))))
include $(TEST_MAKEFILES)

TESTS += model_selftest model_placement parse parse_4state label label_model rfc \
  ftab_smoke_full ftab_smoke_small ftab_age ftab-unit ftab-quick ftab-unit-4state ftab_wrap \
  ftab_proxy_free

.PHONY: test-model_selftest test-model_placement
test-model_selftest: model-selftest
test-model_placement: model-placement

LBLGEN := $(MODEL_BUILD)/ard_lblgen
LBLSIZE := $(MODEL_BUILD)/ard_lblsize
.PHONY: test-label test-label_model test-rfc
test-label: label-test
test-label_model: label-model-test

test-rfc: rfc-test

.PHONY: test-ftab_smoke_full test-ftab_smoke_small test-ftab_age
test-ftab_smoke_full: ftab-smoke-full
test-ftab_smoke_small: ftab-smoke-small
test-ftab_age: ftab-age

# Top-level tests share one testbench build and one set of captures, made
# here before the tests start
TOP_TESTS := $(addprefix tb_,$(TB_TESTS)) $(addprefix review_,$(REVIEW_TESTS))
TESTS += $(TOP_TESTS) tb-smoke-4state $(TB_CHECKED_FOUR_STATE_TESTS) proxy_dryrun
.PHONY: test-proxy_dryrun
test-proxy_dryrun: proxy-dryrun
$(foreach name,$(TB_TESTS),$(eval test-tb_$(name): tb-$(name)))
$(foreach name,$(REVIEW_TESTS),$(eval test-review_$(name): tb-review-$(name)))
$(addprefix result-,$(TOP_TESTS)): tb-build tb-cases tb-review-cases

# Tests of the second testbench build, at the reduced sizes of the layout
REDUCED_TB_TESTS := $(addprefix tb_,$(foreach pair,$(TB_REDUCED_TESTS),$(word 1,$(subst :, ,$(pair)))))
TESTS += $(REDUCED_TB_TESTS)
$(foreach name,$(REDUCED_TB_TESTS),$(eval test-$(name): $(patsubst tb_%,tb-%,$(name))))
$(addprefix result-,$(REDUCED_TB_TESTS)): tb-reduced-build tb-cases

# Write the parser's frames once, before the two tests that read them run
# side by side, because writing them starts by clearing their folder
result-parse result-parse_4state: parse-cases

# Mutation flow on copies of the RTL
include dv/mutants/mutants.mk

# Line, branch and cover-point coverage
include dv/coverage/coverage.mk

# Formal proofs
include formal/formal.mk

# CI runs in two steps (.ci/run). The first builds what most tests wait for
# with every core, and runs lint and elab on the cores that the build's last
# compiles leave idle. The second names ci-first ahead of its other goals and
# builds each simulator with one job, so that each job takes one core and
# the jobs below start first, longest first by their measured processor
# time. Make starts jobs in the order of its goals and their prerequisites,
# and a job whose prerequisite is still running starts only after make has
# started every other job, so a long job must find its prerequisites built.
CI_PREPARE := model tb-build tb-cases tb-review-cases parse-cases lint elab
CI_FIRST := result-tb_proxy_mix result-tb_commit result-tb_rules result-ftab-unit \
  result-tb_proxy_setup result-tb_proxy_modes formal-run-ftab_keep result-tb_bigframe \
  result-tb_capacity result-tb_ageing result-tb_proxy_reset formal-run-vxlate formal-run-ftab_proxy_p2 \
  formal-run-ftab_forward formal-run-ftab_seq result-review_placement formal-run-ftab_codes \
  result-label result-tb_flows result-tb_rate result-tb_proxy_load formal-run-ftab_reach \
  result-tb_cntsweep result-tb_handshake result-tb_proxy result-tb_overrun \
  result-tb_proxy_cookie result-tb_reset_state result-tb_reset_short1 result-tb_link_meter result-tb_overlay \
  result-ftab_smoke_full result-tb_reset result-tb_proxy_mix_race result-tb_flood \
  result-ftab-quick result-ftab_smoke_small

# Keep to the tests and proofs that exist, so that a renamed one changes
# only the order
.PHONY: ci-prepare ci-first
ci-prepare: $(CI_PREPARE)
ci-first: $(filter $(addprefix result-,$(TESTS)) $(addprefix formal-run-,$(FORMAL_NAMES)),$(CI_FIRST))

# Tests that reuse the simulator of another test, as first:second pairs.
# The second runs in the job of the first, right after it, because a job
# that waited for the first would start only once make had started every
# other job.
SHARED_BUILDS := label:label_model ftab-unit:ftab_wrap ftab-quick:ftab_proxy_free
followers_of = $(foreach pair,$(SHARED_BUILDS),$(if $(filter $(1):%,$(pair)),$(word 2,$(subst :, ,$(pair)))))

# $(call record_result,NAME) runs one test into its log and records the
# outcome, never failing
define record_result
rm -f $(RESULTS)/$(1).status; \
if $(MAKE) --no-print-directory test-$(1) > $(RESULTS)/$(1).log 2>&1; then \
  echo pass > $(RESULTS)/$(1).status; echo "test $(1): passed"; \
else \
  echo fail > $(RESULTS)/$(1).status; echo "test $(1): FAILED, end of $(RESULTS)/$(1).log:"; \
  tail -20 $(RESULTS)/$(1).log | sed 's/^/    /'; \
fi
endef

# Run one test and the tests that share its simulator. The reference model
# is built once here, before the tests that share it start.
result-%: model
	@mkdir -p $(RESULTS)
	@$(call record_result,$*)$(foreach name,$(call followers_of,$*),; $(call record_result,$(name)))

$(foreach pair,$(SHARED_BUILDS),$(eval result-$(word 2,$(subst :, ,$(pair))): result-$(word 1,$(subst :, ,$(pair))) ;))

test: $(addprefix result-,$(TESTS))
	@failed=0; \
	for name in $(KNOWN_FAIL); do \
	  case " $(TESTS) " in *" $$name "*) ;; *) echo "known failure $$name is not in TESTS"; failed=1 ;; esac; \
	  grep -qw -- "$$name" $(KNOWN_ISSUES) 2>/dev/null \
	    || { echo "known failure $$name has no entry in $(KNOWN_ISSUES)"; failed=1; }; \
	done; \
	echo; echo "Test summary (seed $(SEED))"; \
	passed=0; failures=0; known=0; \
	for name in $(TESTS); do \
	  status=$$(cat $(RESULTS)/$$name.status 2>/dev/null || echo missing); \
	  case " $(KNOWN_FAIL) " in *" $$name "*) listed=yes ;; *) listed=no ;; esac; \
	  if [ "$$status" = pass ]; then \
	    passed=$$((passed + 1)); note=""; \
	    [ $$listed = yes ] && note=" (listed as a known failure)"; \
	    printf '  %-24s pass%s\n' "$$name" "$$note"; \
	  elif [ $$listed = yes ]; then \
	    known=$$((known + 1)); printf '  %-24s fail, known issue\n' "$$name"; \
	  else \
	    failures=$$((failures + 1)); failed=1; printf '  %-24s %s\n' "$$name" "$${status/fail/FAIL}"; \
	  fi; \
	done; \
	[ $$known -eq 0 ] || echo "$$known known failures, not counted below (see $(KNOWN_ISSUES))"; \
	echo "$$passed passed, $$failures failed"; \
	exit $$failed

# Later flows


clean:
	rm -rf $(addprefix $(BUILD)/,$(TESTS)) $(RESULTS) $(BUILD)/elab
