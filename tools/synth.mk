# Synthesis of the whole design and of single units, slow corner

SYNTH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SYNTH_DIR ?= $(SYNTH_ROOT)/build/synth
SYNTH_THREADS ?= 4

# The whole design is built 100 ps inside the clock, on top of the 60 ps of
# setup uncertainty in syn/ard_top.sdc, and the report gives the 100 ps back
SYNTH_MARGIN ?= 100
SYNTH_SDC_SETUP_UNCERTAINTY := 60
SYNTH_SCRIPT := $(SYNTH_ROOT)/tools/synth.tcl
SYNTH_REPORT := $(SYNTH_ROOT)/tools/synth_report.py

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
ASAP7_MACRO_NAMES = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
ASAP7_MACRO_LIBS = $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(ASAP7_MACRO_NAMES)))

# $(call synth_run,TOP,FILES,SDC,FOLDER,EXTRA_WORDS) runs the synthesis
# script with the one option set of the project and writes FOLDER/TOP.v
define synth_run
	@for lib in $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS) $(3); do \
	  test -f $$lib || { echo "synth: missing $$lib"; exit 1; }; done
	@mkdir -p $(4)
	@echo "synth: $(1) at the slow corner, log in $(4)/synth.log"
	cd $(4) && TMPDIR=/tmp $(GATESYN) $(SYNTH_SCRIPT) top=$(1) root=$(SYNTH_ROOT) \
	  files="$(2)" sdc=$(3) threads=$(SYNTH_THREADS) netlist=$(4)/$(1).v \
	  libs="$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)" $(5) > $(4)/synth.log 2>&1 \
	  || { tail -30 $(4)/synth.log; exit 1; }
endef

.PHONY: synth synth-report
synth:
	$(call synth_run,ard_top,$(SYNTH_ROOT)/rtl/ard_top.f,$(SYNTH_ROOT)/syn/ard_top.sdc,$(SYNTH_DIR),\
	  define=$(RAM_MACRO_DEFINE) setup_uncertainty=$(shell echo $$(( $(SYNTH_SDC_SETUP_UNCERTAINTY) + $(SYNTH_MARGIN) ))))
	$(PYTHON) $(SYNTH_REPORT) --top ard_top --margin $(SYNTH_MARGIN) $(SYNTH_DIR)/synth.log

synth-report:
	$(PYTHON) $(SYNTH_REPORT) --top ard_top --margin $(SYNTH_MARGIN) $(SYNTH_DIR)/synth.log
