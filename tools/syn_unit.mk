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
	  include=$(SYNTH_ROOT)/rtl blackbox=ard_ram_1r1w parameter="$(SYN_FTAB_PARAMS)" focus="$(SYN_FTAB_FOCUS)")
	$(PYTHON) $(SYNTH_REPORT) --top ard_ftab $(SYN_FTAB_DIR)/synth.log
	@echo "syn-ftab: log in $(SYN_FTAB_DIR)/synth.log"
