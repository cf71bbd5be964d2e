# Unit synthesis of the flow table with its state function, timed at the slow corner.
# The bucket RAMs stay black boxes.

ROOT_DIR      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SYN_FTAB_DIR  ?= $(ROOT_DIR)/build/syn-ftab
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
SYN_FTAB_SOURCES = $(ROOT_DIR)/rtl/ard_ram_1r1w.v \
  $(addprefix $(ROOT_DIR)/,$(filter-out %/ard_hash.v %/ard_age.v,$(filter %.v,$(shell cat $(ROOT_DIR)/rtl/ard_flow.f))))
SYN_FTAB_PARAMS ?=
SYN_FTAB_EFFORT ?= -goal speed

.PHONY: syn-ftab
syn-ftab:
	@mkdir -p $(SYN_FTAB_DIR)
	@echo "syn-ftab: synthesizing ard_ftab at 2220 ps, slow corner, RAMs as black boxes"
	@for lib in $(ASAP7_SLOW_LIBS); do test -f $$lib || { echo "syn-ftab: missing $$lib"; exit 1; }; done
	cd $(SYN_FTAB_DIR) && gatesyn -e "set_thread_count 8" \
	  "read_liberty $(ASAP7_SLOW_LIBS)" \
	  "read_rtl -top ard_ftab -include $(ROOT_DIR)/rtl -blackbox ard_ram_1r1w $(SYN_FTAB_PARAMS) $(SYN_FTAB_SOURCES)" \
	  "link_design ard_ftab" \
	  "read_sdc $(ROOT_DIR)/syn/ftab.sdc" \
	  "synthesize $(SYN_FTAB_EFFORT)" \
	  "report_worst_slack -max" \
	  "report_checks -path_count 3" \
	  "report_checks -to [get_pins {wb_base*/D wb_entry*/D wb_way*/D wb_live_at*/D}]" \
	  "report_checks -path_count 40 -format end" \
	  "report_cell_usage" \
	  "write_netlist ftab_netlist.v" > syn.log 2>&1; status=$$?; \
	  grep -E "FLOW-04[0-9]|worst slack|^Error" syn.log; exit $$status
	@grep -q "slack" $(SYN_FTAB_DIR)/syn.log || { echo "syn-ftab: no slack in the log"; exit 1; }
	@echo "syn-ftab: log in $(SYN_FTAB_DIR)/syn.log"
