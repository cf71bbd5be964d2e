# Layout of the reduced top: gatesyn, then laypnr under the stock flow,
# eqcheck on the routed netlist, and Poppy on the netlists

LAYPNR ?= laypnr
EQCHECK ?= eqcheck
PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
PNR_BUILD ?= $(abspath $(BUILD))/pnr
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

.PHONY: pnr pnr-synth pnr-flow pnr-report pnr-netlist-check pnr-netlist-check-planted pnr-equiv pnr-equiv-synth pnr-sim-smoke pnr-sim-reset

# Run both checks of the layout, and fail if either fails
pnr: pnr-flow
	@status=0; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	$(MAKE) --no-print-directory pnr-equiv || status=1; \
	exit $$status

# Synthesis of the reduced top with the options of make synth, aimed inside
# the clock by the same margin. Aimed at the constraints alone, the cookie's
# half rounds kept ripple adders and the estimate missed by 182 ps. The units
# stay modules with the ports of their text (PNR_KEEP=1), so that each
# unit of the routed netlist can be proved equal to its RTL on its own.
# PNR_KEEP=0 gives the flat netlist of the earlier layouts.
PNR_UNITS = ard_parse ard_slot ard_label ard_rfc ard_ovl ard_hash \
  ard_cookie ard_ftab ard_age ard_verdict ard_ctl
PNR_KEEP ?= 1
PNR_KEEP_UNITS = $(if $(filter 1,$(PNR_KEEP)),$(PNR_UNITS))

pnr-synth:
	@for file in $(PNR_SLOW_LIBS) $(PNR_MACRO_LIBS) syn/ard_top.sdc tools/synth.tcl; do \
	  test -f $$file || { echo "pnr-synth: missing $$file"; exit 1; }; done
	@rm -rf $(PNR_BUILD)/synth && mkdir -p $(PNR_BUILD)/synth
	@echo "pnr-synth: reduced $(REDUCED_TOP) ($(REDUCED_PARAMS))"
	cd $(PNR_BUILD)/synth && TMPDIR=/tmp $(GATESYN) $(PNR_ROOT)/tools/synth.tcl \
	  top=$(REDUCED_TOP) root=$(PNR_ROOT) files=$(PNR_ROOT)/$(REDUCED_LIST) \
	  sdc=$(PNR_ROOT)/syn/ard_top.sdc threads=$(PNR_SYNTH_THREADS) netlist=$(PNR_NETLIST) \
	  libs="$(PNR_SLOW_LIBS) $(PNR_MACRO_LIBS)" define=$(RAM_MACRO_DEFINE) \
	  parameter="$(REDUCED_PARAMS)" stages=$(PNR_BUILD)/synth/stages keep="$(PNR_KEEP_UNITS)" \
	  setup_uncertainty=$(shell echo $$(( $(SYNTH_SDC_SETUP_UNCERTAINTY) + $(SYNTH_MARGIN) ))) > synth.log 2>&1 \
	  || { tail -30 synth.log; exit 1; }
	@echo "pnr-synth: aimed $(SYNTH_MARGIN) ps inside the clock, which the figures below include"
	@grep -E "FLOW-04[0-9]|^worst slack" $(PNR_BUILD)/synth/synth.log | sed 's/^/    /'
	@test -s $(PNR_NETLIST) || { echo "pnr-synth: no netlist"; exit 1; }

# Keep the virtual clock of the port delays aligned to the clock tree in
# every step that times the tree. Without it the ports are timed against an
# ideal clock while the registers see the tree's insertion delay, and hold
# repair pads every input path by that delay. The router's own flow
# variable for this is not read when the stock flow starts each step, so a
# hook of each step sets it. The stock flow takes one script per hook, so
# pnr_post_place.tcl runs this and then the reset script of pnr/config.mk
# (PNR_RESET_TCL), which times the paths from aresetn from the tree on.
PNR_ALIGN_HOOK := $(PNR_ROOT)/tools/pnr_align_clocks.tcl
PNR_POST_PLACE_HOOK := $(PNR_ROOT)/tools/pnr_post_place.tcl
PNR_ALIGN_STEPS := CTS GLOBAL_ROUTE DETAIL_ROUTE FINAL_REPORT
PNR_ALIGN_SETTINGS := $(foreach step,$(PNR_ALIGN_STEPS),PRE_$(step)_TCL=$(PNR_POST_PLACE_HOOK))

# Keep the unit ports from the first step on (laypnr's -keep_module_ports;
# its flow variable PNR_KEEP_MODULES left the ports free when the stock
# flow ran the steps), and repair hold once more on the extracted wires of
# the routed layout, because the repair on global routes does not see the
# final wires.
PNR_KEEP_HOOK := $(PNR_ROOT)/tools/pnr_keep_modules.tcl
PNR_ROUTED_HOOK := $(PNR_ROOT)/tools/pnr_routed_repair.tcl
PNR_FLOW_SETTINGS = $(PNR_ALIGN_SETTINGS) POST_DETAIL_ROUTE_TCL=$(PNR_ROUTED_HOOK) \
  $(if $(filter 1,$(PNR_KEEP)),PRE_FLOORPLAN_TCL=$(PNR_KEEP_HOOK))

# The stock flow from the netlist to GDS, every stage redone. It runs
# without the project's make options, whose parallel jobs it does not need.
pnr-flow: pnr-synth
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || { echo "pnr-flow: FLOW_HOME is not set"; exit 1; }
	@for file in $(PNR_ALIGN_HOOK) $(PNR_POST_PLACE_HOOK) $(PNR_KEEP_HOOK) $(PNR_ROUTED_HOOK) \
	    $(PNR_ROOT)/pnr/reset_paths.tcl; do \
	  test -f $$file || { echo "pnr-flow: missing $$file"; exit 1; }; done
	@command -v $(LAYPNR) > /dev/null || { echo "pnr-flow: missing $(LAYPNR)"; exit 1; }
	@rm -rf $(PNR_BUILD)/flow && mkdir -p $(PNR_BUILD)/flow
	@echo "pnr-flow: placing and routing $(PNR_NICKNAME) on $(PNR_CORES) cores, log in $(PNR_BUILD)/flow/flow.log"
	cd $(PNR_BUILD)/flow && TMPDIR=/tmp env -u MAKEFLAGS make --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) OPENROAD_EXE=$$(command -v $(LAYPNR)) $(PNR_FLOW_SETTINGS) \
	  NUM_CORES=$(PNR_CORES) PNR_BUILD=$(PNR_BUILD) SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
	  > flow.log 2>&1 || { tail -30 flow.log; exit 1; }

# The report also checks every connection of the routed netlist with
# gatesyn's lint, the cells read as their models and the macros as boxes,
# and then looks for open inputs with gatesyn's design queries, the cells
# and macros read from their libraries. pnr-netlist-check runs the same
# check on another netlist.
PNR_CHECK = bash $(PNR_ROOT)/tools/pnr_netlist_check.sh
PNR_CHECK_SETTINGS = CHECK_DIR=$(PNR_BUILD)/check CHECK_TOP=$(REDUCED_TOP) \
  CHECK_LIBS="$(PNR_SLOW_LIBS)" CHECK_MACROS="$(PNR_MACRO_NAMES)" \
  CHECK_MACRO_MODELS="$(MACRO_MODEL_FILES)" CHECK_MACRO_LIBS="$(PNR_MACRO_LIBS)" GATESYN=$(GATESYN)
PNR_CHECK_NETLIST ?= $(PNR_NETLIST)

pnr-report:
	$(PNR_CHECK_SETTINGS) $(PYTHON) pnr/pnr_report.py $(PNR_BUILD)/flow $(PNR_NICKNAME) \
	  --check "$(PNR_CHECK)"

pnr-netlist-check:
	$(PNR_CHECK_SETTINGS) $(PNR_CHECK) $(abspath $(PNR_CHECK_NETLIST))

# Deliberate test faults. Each copy of the synthesized netlist holds one
# planted fault and must fail the connection check with the line given for
# it, and the netlist itself must pass. A copy that fails for another reason,
# or on which a run was killed, does not count.
PNR_PLANT_DIR = $(PNR_BUILD)/planted
PNR_PLANTS = salt_cut:planted_cut.is.used.but.has.no.driver \
  macro_open:u_tile/we_in.is.open unit_open:u_rfc/lbl_valid.is.open

pnr-netlist-check-planted:
	@test -f $(PNR_NETLIST) || { echo "pnr-netlist-check-planted: missing netlist $(PNR_NETLIST)"; exit 1; }
	@echo "pnr-netlist-check-planted: deliberate test faults in copies of $(PNR_NETLIST)"
	@rm -rf $(PNR_PLANT_DIR) && bash $(PNR_ROOT)/pnr/plant_faults.sh $(PNR_NETLIST) $(PNR_PLANT_DIR)
	@status=0; \
	for plant in $(PNR_PLANTS); do \
	  name=$${plant%%:*}; expected=$${plant#*:}; \
	  echo "pnr-netlist-check-planted: checking $$name, a deliberate test fault"; \
	  if $(PNR_CHECK_SETTINGS) CHECK_DIR=$(PNR_PLANT_DIR)/$$name $(PNR_CHECK) $(PNR_PLANT_DIR)/$$name.v \
	      > $(PNR_PLANT_DIR)/$$name.log 2>&1; then \
	    echo "pnr-netlist-check-planted: FAIL, $$name passed the check"; status=1; \
	  elif grep -q 'exit 1[2-9][0-9]$$' $(PNR_PLANT_DIR)/$$name.log; then \
	    echo "pnr-netlist-check-planted: FAIL, a run on $$name was killed"; status=1; \
	  elif grep -q "$$expected" $(PNR_PLANT_DIR)/$$name.log; then \
	    echo "pnr-netlist-check-planted: $$name failed the check as it must"; \
	  else \
	    echo "pnr-netlist-check-planted: FAIL, $$name failed without the expected finding"; status=1; \
	  fi; \
	  sed 's/^/    /' $(PNR_PLANT_DIR)/$$name.log; \
	done; \
	echo "pnr-netlist-check-planted: checking the netlist itself"; \
	$(PNR_CHECK_SETTINGS) CHECK_DIR=$(PNR_PLANT_DIR)/unchanged $(PNR_CHECK) $(PNR_NETLIST) || status=1; \
	[ $$status -eq 0 ] && echo "pnr-netlist-check-planted: PASS, every planted fault found and the netlist clean" \
	  || echo "pnr-netlist-check-planted: FAIL"; \
	exit $$status

# Equivalence of the routed netlist with the RTL of the same sizes, unit
# by unit. The whole flat top found no answer within its budget, so each
# unit that synthesis kept is proved against its own text, and then the
# top with the units as boxes. The macros come from their libraries and
# are compared at their pins. Each unit takes the reduced sizes that the
# top hands it.
PNR_EQ_DIR := $(PNR_BUILD)/eqcheck
PNR_EQ_NETLIST ?= $(PNR_ROUTED)
PNR_EQ_WALL ?= 3600
PNR_EQ_THREADS ?= 2
PNR_EQ_RSS_GB ?= 8
PNR_EQ_ONLY ?=
PNR_EQ_UNITS = u_parse0:ard_parse:PORT=0 u_parse1:ard_parse:PORT=1 u_slot:ard_slot \
  u_label:ard_label:$(call reduced_words,L3_DEPTH=LBL_L3_DEPTH L4_DEPTH=LBL_L4_DEPTH) \
  u_rfc:ard_rfc:$(call reduced_words,PORT_DEPTH=RFC_PORT_DEPTH PROTO_DEPTH=RFC_PROTO_DEPTH \
    T1_DEPTH=RFC_T1_DEPTH T2_DEPTH=RFC_T2_DEPTH T3_DEPTH=RFC_T3_DEPTH) \
  u_ovl:ard_ovl:$(call reduced_words,RULES=OVL_RULES) u_hash:ard_hash u_cookie:ard_cookie \
  u_ftab:ard_ftab:$(call reduced_words,BUCKETS=FT_BUCKETS WAYS=FT_WAYS) \
  u_age:ard_age:$(call reduced_words,BUCKETS=FT_BUCKETS) \
  u_verdict:ard_verdict:$(call reduced_words,CNT_RULES=CNT_RULES) \
  u_ctl:ard_ctl:$(call reduced_words,LBL_L3_DEPTH=LBL_L3_DEPTH LBL_L4_DEPTH=LBL_L4_DEPTH \
    RFC_PORT_DEPTH=RFC_PORT_DEPTH RFC_PROTO_DEPTH=RFC_PROTO_DEPTH RFC_T1_DEPTH=RFC_T1_DEPTH \
    RFC_T2_DEPTH=RFC_T2_DEPTH RFC_T3_DEPTH=RFC_T3_DEPTH OVL_RULES=OVL_RULES CNT_RULES=CNT_RULES)
reduced_words = $(subst $(space),$(comma),$(strip $(foreach pair,$(1),\
  $(word 1,$(subst =, ,$(pair)))=$(call reduced_value,$(word 2,$(subst =, ,$(pair)))))))
empty :=
space := $(empty) $(empty)
comma := ,

# Show each job's line as it ends: a recursive line (+) is left out of the
# output sync, so the run is skipped by hand under make -n.
dry_run = $(findstring n,$(firstword -$(MAKEFLAGS)))

pnr-equiv:
	@test -f $(PNR_EQ_NETLIST) || { echo "pnr-equiv: missing netlist $(PNR_EQ_NETLIST)"; exit 1; }
	@rm -rf $(PNR_EQ_DIR) && mkdir -p $(PNR_EQ_DIR)
	@echo "pnr-equiv: proving $(PNR_EQ_NETLIST) equal to the RTL, unit by unit"
	+@if [ -n "$(dry_run)" ]; then echo "pnr-equiv: not run under make -n"; else \
	  EQ_NETLIST=$(abspath $(PNR_EQ_NETLIST)) EQ_DIR=$(PNR_EQ_DIR) EQ_TOP=$(REDUCED_TOP) \
	  EQ_UNITS="$(PNR_EQ_UNITS)" EQ_LIBS="$(PNR_SLOW_LIBS) $(PNR_MACRO_LIBS)" \
	  EQ_MACROS="$(PNR_MACRO_NAMES)" EQ_PARAMS="$(REDUCED_PARAMS)" \
	  EQ_SOURCES="$(addprefix -I ,$(INCLUDE_DIRS)) -D $(RAM_MACRO_DEFINE) $(MACRO_MODEL_FILES) -f $(REDUCED_LIST)" \
	  EQ_ONLY="$(PNR_EQ_ONLY)" EQ_WALL=$(PNR_EQ_WALL) EQ_THREADS=$(PNR_EQ_THREADS) EQ_RSS_GB=$(PNR_EQ_RSS_GB) \
	  GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) bash tools/equiv_units.sh; fi

# Prove the reduced netlist of synthesis, its units kept, unit by unit
PNR_KEPT_BUILD = $(PNR_BUILD)/kept

pnr-equiv-synth:
	$(MAKE) --no-print-directory pnr-synth PNR_KEEP=1 PNR_BUILD=$(PNR_KEPT_BUILD)
	$(MAKE) --no-print-directory pnr-equiv PNR_BUILD=$(PNR_KEPT_BUILD) \
	  PNR_EQ_NETLIST=$(PNR_KEPT_BUILD)/synth/$(REDUCED_TOP).v

# Netlist simulations in Poppy from X, with the kit's cell models
PNR_SIM_NETLIST ?= $(PNR_NETLIST)
PNR_SIM_SOURCES = $(PNR_SIM_NETLIST) $(PNR_CELL_MODELS) $(MACRO_MODEL_FILES)
PNR_SIM_FLAGS = --seed $(SEED) -nospecify $(addprefix -I ,$(INCLUDE_DIRS))
reduced_value = $(patsubst $(1)=%,%,$(filter $(1)=%,$(REDUCED_PARAMS)))
PNR_SIM_SIZES = +init_done_cycle=$(call reduced_value,CNT_RULES) \
  +scan_start_cycle=$(call reduced_value,FT_BUCKETS)

# The smoke run sets every hash salt bit and overfills the flow table, with
# the model built for the flow-table sizes of the reduced top
PNR_SIM_SIZES_DIR = $(PNR_BUILD)/sim-smoke/sizes

pnr-sim-smoke: tb-cases
	@test -f $(PNR_SIM_NETLIST) || { echo "pnr-sim-smoke: missing netlist $(PNR_SIM_NETLIST)"; exit 1; }
	@$(MAKE) --no-print-directory $(TB_GEN)/review_fill.done
	@mkdir -p $(PNR_SIM_SIZES_DIR)
	@printf '#undef ARD_FT_BUCKETS\n#define ARD_FT_BUCKETS %s\n#undef ARD_FT_WAYS\n#define ARD_FT_WAYS %s\n' \
	  $(call reduced_value,FT_BUCKETS) $(call reduced_value,FT_WAYS) > $(PNR_SIM_SIZES_DIR)/ard_model_sizes.h
	@echo "pnr-sim-smoke: salted smoke test on $(PNR_SIM_NETLIST)"
	$(POPPY) sim $(PNR_SIM_FLAGS) --cache $(PNR_BUILD)/sim-smoke --top tb_top \
	  $(PNR_SIM_SOURCES) $(filter-out -f rtl/ard_top.f,$(shell cat $(TB_LIST))) \
	  $(TB_FOUR_STATE_C) $(TB_FOUR_STATE_FLAGS) --c-include $(PNR_SIM_SIZES_DIR) \
	  +seed=$(SEED) +test=smoke_salted +cases=$(abspath $(TB_GEN)) +sources=$(abspath $(TB_CASE_DIR)) \
	  $(PNR_SIM_SIZES)

pnr-sim-reset:
	@test -f $(PNR_SIM_NETLIST) || { echo "pnr-sim-reset: missing netlist $(PNR_SIM_NETLIST)"; exit 1; }
	@mkdir -p $(PNR_BUILD)/sim-reset
	@echo "pnr-sim-reset: control outputs after reset from X on $(PNR_SIM_NETLIST)"
	$(POPPY) sim $(PNR_SIM_FLAGS) --cache $(PNR_BUILD)/sim-reset --top tb_reset_x \
	  $(PNR_SIM_SOURCES) dv/gls/tb_reset_x.sv

REQUIRED_TOOLS += $(LAYPNR) $(EQCHECK)
