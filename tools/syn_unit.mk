# Every unit synthesis is aimed inside the clock by the margin of the whole
# design (SYNTH_MARGIN), as make synth is, and its report adds the margin
# back, so that the figures it prints are against the unit's SDC. Aimed at
# the clock itself, synthesis trades speed for area on paths that then miss
# by tens of picoseconds: the flow table missed by 167 ps against the top's
# clock terms, and met with the margin.
SYN_UNIT_AIM = setup_uncertainty=$(shell echo $$(( $(SYNTH_SDC_SETUP_UNCERTAINTY) + $(SYNTH_MARGIN) )))
syn_unit_report = $(PYTHON) $(SYNTH_REPORT) --top $(1) --margin $(SYNTH_MARGIN) $(2)/synth.log

# Unit synthesis of the flow table with its state function, timed at the
# slow corner with the options of the whole design. The bucket RAMs stay
# black boxes.

SYN_FTAB_DIR ?= $(SYNTH_ROOT)/build/syn-ftab
SYN_FTAB_SOURCES = $(SYNTH_ROOT)/rtl/ard_ram_1r1w.v \
  $(addprefix $(SYNTH_ROOT)/,$(filter-out %/ard_hash.v %/ard_age.v,$(filter %.v,$(shell cat $(SYNTH_ROOT)/rtl/ard_flow.f))))
SYN_FTAB_PARAMS ?=
SYN_FTAB_FOCUS ?= wb_base*/D wb_entry*/D wb_way*/D wb_live_at*/D

.PHONY: syn-ftab
syn-ftab:
	$(call synth_run,ard_ftab,$(SYN_FTAB_SOURCES),$(SYNTH_ROOT)/syn/ftab.sdc,$(SYN_FTAB_DIR),\
	  include=$(SYNTH_ROOT)/rtl blackbox=ard_ram_1r1w parameter="$(SYN_FTAB_PARAMS)" focus="$(SYN_FTAB_FOCUS)" \
	  $(SYN_UNIT_AIM))
	$(call syn_unit_report,ard_ftab,$(SYN_FTAB_DIR))
	@echo "syn-ftab: log in $(SYN_FTAB_DIR)/synth.log"

# Unit synthesis of one parser with the same options. Its beats come from
# the block's ports and its key goes to the slot queue, and syn/parse.sdc
# gives those ports the delays they see in the whole design.

SYN_PARSE_DIR ?= $(SYNTH_ROOT)/build/syn-parse
SYN_PARSE_SDC ?= $(SYNTH_ROOT)/syn/parse.sdc
SYN_PARSE_FOCUS ?= u_ext.*/D

.PHONY: syn-parse
syn-parse:
	$(call synth_run,ard_parse,$(SYNTH_ROOT)/rtl/ard_parse.f,$(SYN_PARSE_SDC),$(SYN_PARSE_DIR),\
	  focus="$(SYN_PARSE_FOCUS)" $(SYN_UNIT_AIM))
	$(call syn_unit_report,ard_parse,$(SYN_PARSE_DIR))
	@echo "syn-parse: log in $(SYN_PARSE_DIR)/synth.log"

# Unit synthesis of the label search at full size, with its node RAMs
# mapped to macros as in the whole design

SYN_LABEL_DIR ?= $(SYNTH_ROOT)/build/syn-label
SYN_LABEL_SDC ?= $(SYNTH_ROOT)/syn/label.sdc
SYN_LABEL_PARAMS ?=
SYN_LABEL_FOCUS ?= *u_level2.out_result_reg*/D

.PHONY: syn-label
syn-label:
	$(call synth_run,ard_label,$(SYNTH_ROOT)/rtl/ard_label.f,$(SYN_LABEL_SDC),$(SYN_LABEL_DIR),\
	  define=$(RAM_MACRO_DEFINE) parameter="$(SYN_LABEL_PARAMS)" focus="$(SYN_LABEL_FOCUS)" $(SYN_UNIT_AIM))
	$(call syn_unit_report,ard_label,$(SYN_LABEL_DIR))
	@echo "syn-label: log in $(SYN_LABEL_DIR)/synth.log"

# Unit synthesis of the cookie unit. Its operation comes from the slot
# register and its results go to registers of the flow table and the
# control unit, as syn/cookie.sdc describes.

SYN_COOKIE_DIR ?= $(abspath $(BUILD))/syn-cookie
SYN_COOKIE_SDC ?= $(SYNTH_ROOT)/syn/cookie.sdc
SYN_COOKIE_FOCUS ?= *state_reg*/D

.PHONY: syn-cookie
syn-cookie:
	$(call synth_run,ard_cookie,$(SYNTH_ROOT)/rtl/ard_cookie.f,$(SYN_COOKIE_SDC),$(SYN_COOKIE_DIR),\
	  focus="$(SYN_COOKIE_FOCUS)" $(SYN_UNIT_AIM))
	$(call syn_unit_report,ard_cookie,$(SYN_COOKIE_DIR))
	@echo "syn-cookie: log in $(SYN_COOKIE_DIR)/synth.log"

# Unit synthesis of one frame builder. Its requests come from an output's
# queue and its frames go to the output merge, and syn/resp.sdc gives those
# ports the delays they see there.

SYN_RESP_DIR ?= $(abspath $(BUILD))/syn-resp
SYN_RESP_SDC ?= $(SYNTH_ROOT)/syn/resp.sdc
SYN_RESP_FOCUS ?= u_tcp_sum.*/D

.PHONY: syn-resp
syn-resp:
	$(call synth_run,ard_resp,$(SYNTH_ROOT)/rtl/ard_resp.f,$(SYN_RESP_SDC),$(SYN_RESP_DIR),\
	  focus="$(SYN_RESP_FOCUS)" $(SYN_UNIT_AIM))
	$(call syn_unit_report,ard_resp,$(SYN_RESP_DIR))
	@echo "syn-resp: log in $(SYN_RESP_DIR)/synth.log"

# Unit synthesis of the verdict unit with its frame builders, at full size
# with the delay lines, descriptor FIFOs and counters mapped to macros

SYN_VERDICT_DIR ?= $(abspath $(BUILD))/syn-verdict
SYN_VERDICT_SDC ?= $(SYNTH_ROOT)/syn/verdict.sdc
SYN_VERDICT_PARAMS ?=
SYN_VERDICT_FOCUS ?= *out_data_reg*/D *meter_reg*/D *a_field_reg*/D

.PHONY: syn-verdict
syn-verdict:
	$(call synth_run,ard_verdict,$(SYNTH_ROOT)/rtl/ard_verdict.f,$(SYN_VERDICT_SDC),$(SYN_VERDICT_DIR),\
	  define=$(RAM_MACRO_DEFINE) parameter="$(SYN_VERDICT_PARAMS)" focus="$(SYN_VERDICT_FOCUS)" $(SYN_UNIT_AIM))
	$(call syn_unit_report,ard_verdict,$(SYN_VERDICT_DIR))
	@echo "syn-verdict: log in $(SYN_VERDICT_DIR)/synth.log"
