# Directed tests of the design review cases
#
# make tb-review-NAME runs one of them on the testbench binary of tb.mk,
# with its seed and run flags; make tb-review-all runs them all.

REVIEW_TESTS := dr1 dr2 window flush macerr reval close pseudo idle \
  placement stats tblread cplwords

REVIEW_CASE_SCRIPTS := $(wildcard $(TB_CASE_DIR)/review_*.py)
REVIEW_CASE_STAMPS := $(patsubst $(TB_CASE_DIR)/%.py,$(TB_GEN)/%.done,\
  $(REVIEW_CASE_SCRIPTS))

.PHONY: tb-review-cases tb-review-all $(addprefix tb-review-,$(REVIEW_TESTS))

# The shared steps live in a header of their own
REVIEW_OBJ := $(patsubst $(TB_TEST_DIR)/%.c,$(TB_BUILD)/lib/%.o,\
  $(wildcard $(TB_TEST_DIR)/t_review*.c))
$(REVIEW_OBJ): $(TB_TEST_DIR)/t_review.h

tb-review-cases: $(REVIEW_CASE_STAMPS)

define review_run_rule
tb-review-$(1): $(TB_SIM) $(TB_SO) $(REVIEW_CASE_STAMPS)
	@echo "tb review_$(1): running with seed $(TB_SEED)"
	@mkdir -p $(TB_COVERAGE_DIR)
	$(TB_SIM) +test=review_$(1) $(TB_RUN_FLAGS) $(call tb_coverage_flags,tb-review-$(1)) 2>&1 \
	  | tee $(TB_BUILD)/review_$(1).log
endef

$(foreach test,$(REVIEW_TESTS),$(eval $(call review_run_rule,$(test))))

tb-review-all: $(addprefix tb-review-,$(REVIEW_TESTS))
