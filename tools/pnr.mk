# Layout of the reduced top: gatesyn, then laypnr under the stock flow,
# eqcheck on the routed netlist, and Poppy on the netlists

LAYPNR ?= laypnr
EQCHECK ?= eqcheck
PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
PNR_BUILD ?= $(PNR_ROOT)/build/pnr
PNR_CONFIG := $(PNR_ROOT)/pnr/config.mk
PNR_CORES ?= 3
PNR_SYNTH_THREADS ?= 4
PNR_NICKNAME := ard_top_reduced
PNR_RESULTS := $(PNR_BUILD)/flow/results/asap7/$(PNR_NICKNAME)/base
PNR_NETLIST := $(PNR_BUILD)/synth/$(REDUCED_TOP).v
PNR_ROUTED := $(PNR_RESULTS)/6_final.v

PNR_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_SLOW_LIBS = \
  $(PNR_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(PNR_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(PNR_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(PNR_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(PNR_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
PNR_MACRO_NAMES = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
PNR_MACRO_LIBS = $(addprefix $(PNR_LIB_DIR)/,$(addsuffix .lib,$(PNR_MACRO_NAMES)))
PNR_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: pnr pnr-synth pnr-flow pnr-report pnr-equiv pnr-sim-smoke pnr-sim-reset

# Run both checks of the layout, and fail if either fails
pnr: pnr-flow
	@status=0; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	$(MAKE) --no-print-directory pnr-equiv || status=1; \
	exit $$status

# Synthesis of the reduced top with the options of make synth. The units
# stay modules with the ports of their text, so that each can be proved
# equal to its RTL on its own.
PNR_KEEP_UNITS = ard_parse ard_slot ard_label ard_rfc ard_ovl ard_hash \
  ard_ftab ard_age ard_verdict ard_ctl

pnr-synth:
	@for file in $(PNR_SLOW_LIBS) $(PNR_MACRO_LIBS) syn/ard_top.sdc tools/synth.tcl; do \
	  test -f $$file || { echo "pnr-synth: missing $$file"; exit 1; }; done
	@rm -rf $(PNR_BUILD)/synth && mkdir -p $(PNR_BUILD)/synth
	@echo "pnr-synth: reduced $(REDUCED_TOP) ($(REDUCED_PARAMS))"
	cd $(PNR_BUILD)/synth && TMPDIR=/tmp $(GATESYN) $(PNR_ROOT)/tools/synth.tcl \
	  top=$(REDUCED_TOP) root=$(PNR_ROOT) files=$(PNR_ROOT)/$(REDUCED_LIST) \
	  sdc=$(PNR_ROOT)/syn/ard_top.sdc threads=$(PNR_SYNTH_THREADS) netlist=$(PNR_NETLIST) \
	  libs="$(PNR_SLOW_LIBS) $(PNR_MACRO_LIBS)" define=$(RAM_MACRO_DEFINE) \
	  parameter="$(REDUCED_PARAMS)" stages=$(PNR_BUILD)/synth/stages keep="$(PNR_KEEP_UNITS)" > synth.log 2>&1 \
	  || { tail -30 synth.log; exit 1; }
	@grep -E "FLOW-04[0-9]|^worst slack" $(PNR_BUILD)/synth/synth.log | sed 's/^/    /'
	@test -s $(PNR_NETLIST) || { echo "pnr-synth: no netlist"; exit 1; }

# The stock flow from the netlist to GDS, every stage redone. It runs
# without the project's make options, whose parallel jobs it does not need.
pnr-flow: pnr-synth
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || { echo "pnr-flow: FLOW_HOME is not set"; exit 1; }
	@command -v $(LAYPNR) > /dev/null || { echo "pnr-flow: missing $(LAYPNR)"; exit 1; }
	@rm -rf $(PNR_BUILD)/flow && mkdir -p $(PNR_BUILD)/flow
	@echo "pnr-flow: placing and routing $(PNR_NICKNAME) on $(PNR_CORES) cores, log in $(PNR_BUILD)/flow/flow.log"
	cd $(PNR_BUILD)/flow && TMPDIR=/tmp env -u MAKEFLAGS make --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) OPENROAD_EXE=$$(command -v $(LAYPNR)) \
	  NUM_CORES=$(PNR_CORES) PNR_BUILD=$(PNR_BUILD) SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
	  > flow.log 2>&1 || { tail -30 flow.log; exit 1; }

pnr-report:
	$(PYTHON) pnr/pnr_report.py $(PNR_BUILD)/flow $(PNR_NICKNAME)

# Equivalence of the routed netlist with the RTL of the same sizes. eqcheck
# refuses inputs in its working folder, so they go one folder below. The
# macros come from their libraries in both designs and are compared at
# their pins. The reference's own box file is left out, because the
# synthesis stages that guide the search cannot read it.
PNR_EQ_DIR := $(PNR_BUILD)/eqcheck
PNR_EQ_WALL ?= 1800
PNR_EQ_THREADS ?= 2

pnr-equiv:
	@test -f $(PNR_ROUTED) || { echo "pnr-equiv: missing routed netlist $(PNR_ROUTED)"; exit 1; }
	@rm -rf $(PNR_EQ_DIR) && mkdir -p $(PNR_EQ_DIR)/in
	@echo "pnr-equiv: writing the reference of reduced $(REDUCED_TOP)"
	$(GATESYN) ref --top $(REDUCED_TOP) $(addprefix -I ,$(INCLUDE_DIRS)) -D $(RAM_MACRO_DEFINE) \
	  $(addprefix -G ,$(REDUCED_PARAMS)) $(addprefix --blackbox ,$(PNR_MACRO_NAMES)) \
	  $(addprefix --lib ,$(PNR_SLOW_LIBS) $(PNR_MACRO_LIBS)) \
	  --findings $(PNR_EQ_DIR)/in/ref.found -o $(PNR_EQ_DIR)/in/ref.v \
	  $(MACRO_MODEL_FILES) -f $(REDUCED_LIST) > $(PNR_EQ_DIR)/ref.log 2>&1 \
	  || { tail -20 $(PNR_EQ_DIR)/ref.log; exit 1; }
	@test -d $(PNR_BUILD)/synth/stages || { echo "pnr-equiv: missing the synthesis stages"; exit 1; }
	cp $(PNR_ROUTED) $(PNR_EQ_DIR)/in/final.v
	cp -r $(PNR_BUILD)/synth/stages $(PNR_EQ_DIR)/in/stages
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v']"; \
	  echo "  - ['in/final.v']"; \
	  echo "verilog_design1_top: '$(REDUCED_TOP)'"; \
	  echo "verilog_design2_top: '$(REDUCED_TOP)'"; \
	  echo "liberty_files: [$$(echo $(PNR_SLOW_LIBS) $(PNR_MACRO_LIBS) | sed 's/ /, /g')]"; \
	  echo "mode: replace"; \
	  echo "golden_x: dont_care"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['aclk']"; \
	  echo "reset: {aresetn: 0}"; \
	  echo "reset_cycles: 2"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(PNR_EQ_THREADS)"; \
	  echo "budget_rss_gb: 8"; \
	  echo "budget_wall_s: $(PNR_EQ_WALL)"; \
	  echo "report_json: report.json"; \
	  echo "log_file: eqcheck.log"; } > $(PNR_EQ_DIR)/job.yaml
	@echo "pnr-equiv: proving the routed netlist equal to the RTL"
	@cd $(PNR_EQ_DIR) && status=0 && { $(EQCHECK) --config job.yaml > run.log 2>&1 || status=$$?; }; \
	  tail -5 run.log; \
	  if [ $$status -eq 0 ]; then echo "pnr-equiv: PASS, routed netlist equal to the RTL"; \
	  else echo "pnr-equiv: FAIL, exit $$status (1 not equal, 2 no answer, 3 to 5 refused or not run)"; exit 1; fi

# Netlist simulations in Poppy from X, with the kit's cell models
PNR_SIM_NETLIST ?= $(PNR_NETLIST)
PNR_SIM_SOURCES = $(PNR_SIM_NETLIST) $(PNR_CELL_MODELS) $(MACRO_MODEL_FILES)
PNR_SIM_FLAGS = --seed $(SEED) -nospecify $(addprefix -I ,$(INCLUDE_DIRS))
reduced_value = $(patsubst $(1)=%,%,$(filter $(1)=%,$(REDUCED_PARAMS)))
PNR_SIM_SIZES = +init_done_cycle=$(call reduced_value,CNT_RULES) \
  +scan_start_cycle=$(call reduced_value,FT_BUCKETS)

pnr-sim-smoke: tb-cases
	@test -f $(PNR_SIM_NETLIST) || { echo "pnr-sim-smoke: missing netlist $(PNR_SIM_NETLIST)"; exit 1; }
	@mkdir -p $(PNR_BUILD)/sim-smoke
	@echo "pnr-sim-smoke: top-level smoke test on $(PNR_SIM_NETLIST)"
	$(POPPY) sim $(PNR_SIM_FLAGS) --cache $(PNR_BUILD)/sim-smoke --top tb_top \
	  $(PNR_SIM_SOURCES) $(filter-out -f rtl/ard_top.f,$(shell cat $(TB_LIST))) \
	  $(TB_FOUR_STATE_C) $(TB_FOUR_STATE_FLAGS) \
	  +seed=$(SEED) +test=smoke +cases=$(abspath $(TB_GEN)) +sources=$(abspath $(TB_CASE_DIR)) \
	  $(PNR_SIM_SIZES)

pnr-sim-reset:
	@test -f $(PNR_SIM_NETLIST) || { echo "pnr-sim-reset: missing netlist $(PNR_SIM_NETLIST)"; exit 1; }
	@mkdir -p $(PNR_BUILD)/sim-reset
	@echo "pnr-sim-reset: control outputs after reset from X on $(PNR_SIM_NETLIST)"
	$(POPPY) sim $(PNR_SIM_FLAGS) --cache $(PNR_BUILD)/sim-reset --top tb_reset_x \
	  $(PNR_SIM_SOURCES) dv/gls/tb_reset_x.sv

REQUIRED_TOOLS += $(LAYPNR) $(EQCHECK)
