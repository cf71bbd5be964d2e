# Formal proofs

SBY ?= sby

# Solvers and front end that the proofs call through SymbiYosys
REQUIRED_TOOLS += $(SBY) yosys yosys-abc yices-smt2 bitwuzla
FORMAL_BUILD := $(abspath $(BUILD))/formal

# Proofs of make formal as name:configuration:task, longest first, so that
# make starts them first when it runs them beside other goals
FORMAL_PROOFS := \
  ftab_seq:ftab.sby:seq \
  ftab_keep:ftab.sby:keep \
  ftab_forward:ftab.sby:forward \
  vxlate:vport.sby:xlate \
  ftab_proxy_p2:ftab.sby:proxy_p2 \
  ftab_codes:ftab.sby:codes \
  ftab_epoch:ftab.sby:epoch \
  ftab_reach:ftab.sby:reach \
  vmerge_reach:vport.sby:merge_reach \
  vring:vport.sby:ring \
  vline:vport.sby:line \
  fifo_ram:fifo.sby:ram \
  fifo_flops:fifo.sby:flops \
  vmerge:vport.sby:merge \
  epoch:epoch.sby:prove

# The deeper form of ftab_forward, the flow-table proofs of operations 6 and
# 7 cycles apart, the sequential reference with the SYN proxy and its cover
# run, and the forwarding properties with the proxy harness, run by make
# formal-deep outside CI. Each of them alone takes longer than a third of the
# CI budget on a loaded machine.
FORMAL_DEEP_PROOFS := \
  ftab_forward_deep:ftab.sby:forward_deep \
  ftab_forward7:ftab.sby:forward7 \
  ftab_seq7:ftab.sby:seq7 \
  ftab_seq_proxy:ftab.sby:seq_proxy \
  ftab_reach_proxy:ftab.sby:reach_proxy \
  ftab_forward_proxy:ftab.sby:forward_proxy

# Proofs that find a known fault of the design, run by make formal-known
# outside CI. Each has an entry in the known issues.
FORMAL_KNOWN_PROOFS :=

proof_name = $(word 1,$(subst :, ,$(1)))
proof_file = $(word 2,$(subst :, ,$(1)))
proof_task = $(word 3,$(subst :, ,$(1)))

FORMAL_NAMES := $(foreach proof,$(FORMAL_PROOFS),$(call proof_name,$(proof)))
FORMAL_DEEP_NAMES := $(foreach proof,$(FORMAL_DEEP_PROOFS),$(call proof_name,$(proof)))
FORMAL_KNOWN_NAMES := $(foreach proof,$(FORMAL_KNOWN_PROOFS),$(call proof_name,$(proof)))

# Read the kind of proof and the engine back from the configuration that ran
define formal_describe
config=$(FORMAL_BUILD)/$(1)/config.sby; \
mode=; depth=; engine=; \
if [ -f $$$$config ]; then \
  mode=$$$$(sed -n 's/^mode  *//p' $$$$config | head -1); \
  depth=$$$$(sed -n 's/^depth  *//p' $$$$config | head -1); \
  engine=$$$$(sed -n '/^\[engines\]/,/^\[/{/^[a-z]/p}' $$$$config | head -1); \
fi; \
case "$$$$mode:$$$$engine" in \
  prove:abc*) kind="unbounded (PDR)" ;; \
  prove:*) kind="unbounded (k-induction, k = $$$$depth)" ;; \
  cover:*) kind="cover, depth $$$$depth" ;; \
  bmc:*) kind="bounded, depth $$$$depth" ;; \
  *) kind="no configuration" ;; \
esac
endef

# $(call formal_rule,NAME,CONFIGURATION,TASK) runs one proof and writes its
# line to NAME.result. Only a PASS from the tool passes, so an undecided,
# timed-out or broken run fails.
define formal_rule
.PHONY: formal-run-$(1) formal-$(1)
formal-run-$(1):
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_BUILD)/$(1) $(FORMAL_BUILD)/$(1).result
	@echo "formal $(1): running $(2) task $(3)"
	@status=0; \
	if ! command -v $(SBY) > /dev/null; then \
	  echo "missing tool $(SBY)" > $(FORMAL_BUILD)/$(1).log; status=127; \
	else \
	  (cd formal && TMPDIR=/tmp $(SBY) -f $(2) -d $(FORMAL_BUILD)/$(1) $(3)) \
	    > $(FORMAL_BUILD)/$(1).log 2>&1 || status=$$$$?; \
	fi; \
	$(call formal_describe,$(1)); \
	result=$$$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(FORMAL_BUILD)/$(1).log | tail -1); \
	elapsed=$$$$(sed -n 's/.*summary: Elapsed clock time \[H:MM:SS (secs)\]: [0-9:]* (\([0-9]*\)).*/\1/p' \
	  $(FORMAL_BUILD)/$(1).log | tail -1); \
	processor=$$$$(sed -n 's/.*summary: Elapsed process time \[H:MM:SS (secs)\]: [0-9:]* (\([0-9]*\)).*/\1/p' \
	  $(FORMAL_BUILD)/$(1).log | tail -1); \
	if [ $$$$status -eq 0 ] && [ "$$$$result" = PASS ]; then verdict=pass; \
	else verdict="FAIL ($$$${result:-no result})"; processor=; fi; \
	line="$$$$verdict, $$$$kind, engine $$$${engine:-none}, $$$${elapsed:-?} s$$$${processor:+ ($$$$processor s of processor time)}"; \
	echo "$$$$line" > $(FORMAL_BUILD)/$(1).result; \
	echo "formal $(1): $$$$line"; \
	if [ "$$$$verdict" != pass ]; then \
	  grep -E 'Assert failed|failed assertion|ERROR|summary' $(FORMAL_BUILD)/$(1).log | tail -20 | sed 's/^/    /' \
	    || tail -20 $(FORMAL_BUILD)/$(1).log | sed 's/^/    /'; \
	fi

formal-$(1): formal-run-$(1)
	@grep -q '^pass,' $(FORMAL_BUILD)/$(1).result
endef

$(foreach proof,$(FORMAL_PROOFS) $(FORMAL_DEEP_PROOFS) $(FORMAL_KNOWN_PROOFS),$(eval $(call formal_rule,$(call proof_name,$(proof)),$(call proof_file,$(proof)),$(call proof_task,$(proof)))))

# $(call formal_summary,NAMES) prints each result and fails unless all passed
define formal_summary
	@echo; echo "Formal summary"; \
	failed=0; \
	for name in $(1); do \
	  line=$$(cat $(FORMAL_BUILD)/$$name.result 2> /dev/null || echo "FAIL, no result line"); \
	  printf '  %-17s %s\n' "$$name" "$$line"; \
	  case "$$line" in pass,*) ;; *) failed=1 ;; esac; \
	done; \
	if [ $$failed -ne 0 ]; then echo "formal: some proofs failed"; exit 1; fi; \
	echo "formal: all $(words $(1)) proofs passed"
endef

# Run the proofs, as many at once as make runs jobs
.PHONY: formal formal-deep formal-known
formal: $(addprefix formal-run-,$(FORMAL_NAMES))
	$(call formal_summary,$(FORMAL_NAMES))

formal-deep: $(addprefix formal-run-,$(FORMAL_DEEP_NAMES))
	$(call formal_summary,$(FORMAL_DEEP_NAMES))

# Report the proofs of known faults. A failure is expected, and a pass is
# reported so that the proof can move to one of the lists above.
formal-known: $(addprefix formal-run-,$(FORMAL_KNOWN_NAMES))
	@echo; echo "Known-fault proofs"; \
	failed=0; \
	for name in $(FORMAL_KNOWN_NAMES); do \
	  grep -qw -- "$$name" $(KNOWN_ISSUES) \
	    || { echo "known-fault proof $$name has no entry in $(KNOWN_ISSUES)"; failed=1; }; \
	  line=$$(cat $(FORMAL_BUILD)/$$name.result 2> /dev/null || echo "FAIL, no result line"); \
	  case "$$line" in pass,*) note="passes now, listed as a known fault" ;; *) note="fails, known issue" ;; esac; \
	  printf '  %-17s %s (%s)\n' "$$name" "$$note" "$$line"; \
	done; \
	exit $$failed

# The proved properties as bound assertions, each set run in one
# four-state test
FORMAL_SVA := formal/sva
FORMAL_FIFO_SVA := $(addprefix $(FORMAL_SVA)/,ard_fifo_track_chk.sv ard_fifo_track_bind.sv)
FORMAL_PORT_SVA := $(addprefix rtl/sva/,ard_verdict_merge_chk.sv ard_verdict_merge_bind.sv \
  ard_verdict_xlate_chk.sv ard_verdict_xlate_bind.sv)
FORMAL_VERDICT_SVA := $(addprefix $(FORMAL_SVA)/,ard_verdict_line_chk.sv ard_verdict_line_bind.sv \
  ard_verdict_ring_chk.sv ard_verdict_ring_bind.sv) $(FORMAL_PORT_SVA)
FTAB_FORMAL_SEQUENCE ?= host
FORMAL_FTAB_SVA := $(addprefix $(FORMAL_SVA)/,ard_ftab_keep_chk.sv ard_ftab_keep_bind.sv \
  ard_ftab_seq_chk.sv ard_ftab_seq_bind.sv)
FORMAL_EPOCH_SVA := $(addprefix $(FORMAL_SVA)/,ard_label_epoch_chk.sv ard_label_epoch_bind.sv \
  ard_rfc_epoch_chk.sv ard_rfc_epoch_bind.sv)

$(eval $(call four_state_test,formal_fifo_4state,tb_prims,dv/unit/prims/prims.f,$(FORMAL_FIFO_SVA)))
$(eval $(call four_state_test,formal_verdict_4state,tb_slotvd,dv/unit/slotvd/slotvd.f,$(FORMAL_VERDICT_SVA)))
$(eval $(call four_state_test,formal_vdgen_4state,tb_vdgen,dv/unit/vdgen/vdgen.f,$(FORMAL_PORT_SVA)))
$(eval $(call four_state_test,formal_ftab_4state,tb_ftab,$(FTAB_TB_LIST),$(FTAB_TB_SRC) $(FORMAL_FTAB_SVA),$(FTAB_TB_INCLUDES),+sequence=$$(FTAB_FORMAL_SEQUENCE)))
$(eval $(call four_state_test,formal_top_4state,tb_top,$(TB_LIST),$(TB_FOUR_STATE_C) $(FORMAL_EPOCH_SVA),$(TB_FOUR_STATE_FLAGS),+test=smoke +cases=$(abspath $(TB_GEN)) +sources=$(abspath $(TB_CASE_DIR))))
test-formal_top_4state: tb-cases

TESTS += formal_fifo_4state formal_verdict_4state formal_vdgen_4state formal_ftab_4state \
  formal_top_4state
