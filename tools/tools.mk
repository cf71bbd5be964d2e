# Synthesis and simulation tool commands

GATESYN ?= gatesyn
POPPY ?= poppy

# Structural check of each elaboration top, in the synthesis configuration:
# RAM macros as black boxes, refusing latches, loops and bad drivers.
MACRO_MODEL_FILES = $(shell sed -e 's|//.*||' $(RAM_MACRO_MODELS))
MACRO_NAMES = $(basename $(notdir $(MACRO_MODEL_FILES)))
GATESYN_LINT_FLAGS = --rules chip --no-latches \
  $(addprefix -I ,$(INCLUDE_DIRS)) -D $(RAM_MACRO_DEFINE) \
  $(addprefix --ours ,$(MACRO_MODEL_FILES)) $(addprefix --blackbox ,$(MACRO_NAMES))

ELAB_TARGETS := $(foreach entry,$(ELAB_TOPS),elab-$(call top_of,$(entry)))

define elab_rule
.PHONY: elab-$(1)
elab-$(1):
	@$$(call check_files,$(2) $(RAM_MACRO_MODELS))
	@mkdir -p $(BUILD)/elab
	@echo "elab: $(1)"
	$(GATESYN) lint --top $(1) $$(GATESYN_LINT_FLAGS) -f $(2) > $(BUILD)/elab/$(1).log 2>&1 \
	  || { cat $(BUILD)/elab/$(1).log; exit 1; }
	@grep -E '^(Warning|ERROR)' $(BUILD)/elab/$(1).log | sed 's/^/    /' || true
endef

$(foreach entry,$(ELAB_TOPS),$(eval $(call elab_rule,$(call top_of,$(entry)),$(call list_of,$(entry)))))

# The same check on the reduced build of the layout flow
.PHONY: elab-reduced
elab-reduced:
	@$(call check_files,$(REDUCED_LIST) $(RAM_MACRO_MODELS))
	@mkdir -p $(BUILD)/elab
	@echo "elab: reduced $(REDUCED_TOP)"
	$(GATESYN) lint --top $(REDUCED_TOP) $(GATESYN_LINT_FLAGS) $(addprefix -G ,$(REDUCED_PARAMS)) \
	  -f $(REDUCED_LIST) > $(BUILD)/elab/reduced.log 2>&1 || { cat $(BUILD)/elab/reduced.log; exit 1; }
	@grep -E '^(Warning|ERROR)' $(BUILD)/elab/reduced.log | sed 's/^/    /' || true

ELAB_TARGETS += elab-reduced

# $(call four_state_test,NAME,TOP,FILE_LIST,C_SOURCES,EXTRA_FLAGS,PLUSARGS)
# defines test-NAME, which runs TOP in the event-driven four-state simulator,
# with random start values in the RAMs and FIFOs.
POPPY_FLAGS = --seed $(SEED) $(addprefix -I ,$(INCLUDE_DIRS)) \
  --two-state=random:$(SEED) --two-state-module ard_fifo \
  --two-state-module ard_ram_1rw --two-state-module ard_ram_1r1w

define four_state_test
.PHONY: test-$(1)
test-$(1):
	@$$(call check_files,$(3))
	@mkdir -p $(BUILD)/$(1)
	@echo "test $(1): four-state run of $(2) with seed $(SEED)"
	$(POPPY) sim $$(POPPY_FLAGS) --cache $(BUILD)/$(1) --top $(2) -f $(3) $(4) $(5) \
	  +seed=$(SEED) +top_dir=$(CURDIR) $(6)
endef

REQUIRED_TOOLS += $(GATESYN) $(POPPY)
include tools/synth.mk
include tools/syn_unit.mk
include tools/pnr.mk
