# Top-level testbench

TB_DIR := dv/tb
TB_TEST_DIR := dv/tests
TB_CASE_DIR := dv/tests/cases
TB_BUILD ?= $(BUILD)/tb
TB_GEN := $(TB_BUILD)/cases
TB_SEED ?= $(SEED)
TB_TESTS := smoke flows rules handshake rate commit overlay refuse flood \
  ageing reset reset_state reset_short1 reset_short2 reset_short3 capacity \
  overrun cntsweep bigframe proxy proxy_cookie proxy_setup proxy_modes \
  proxy_load proxy_mix proxy_mix_race link_meter proxy_reset byte_count

# Edges of the power-up reset where a test needs fewer than the usual 8
TB_RESET_CYCLES_reset_short1 := 1
TB_RESET_CYCLES_reset_short2 := 2
TB_RESET_CYCLES_reset_short3 := 3
tb_reset_flags = $(if $(TB_RESET_CYCLES_$(1)),+reset_cycles=$(TB_RESET_CYCLES_$(1)))

# Bound checkers of the units, with assertions on
TB_SVA ?= $(wildcard rtl/sva/*_chk.sv) $(wildcard rtl/sva/*_bind.sv)

TB_LIST := $(TB_DIR)/tb.f
TB_SIM_DIR := $(TB_BUILD)/sim
TB_DUT_FLAGS :=
TB_DUT_SVA := $(TB_SVA)

VERILATOR_ROOT_DIR := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)

TB_INCLUDES := -I$(TB_DIR) -I$(MODEL_DIR) -Iinclude
TB_CC ?= gcc
TB_CFLAGS := -std=gnu99 -O2 -g -Wall -Wextra $(TB_INCLUDES) \
  -I$(VERILATOR_ROOT_DIR)/include/vltstd

TB_C_SRC := $(addprefix $(TB_DIR)/,tb_host.c tb_traffic.c tb_ref.c tb_check.c tb_gen.c tb_csum.c) \
  $(wildcard $(TB_TEST_DIR)/t_*.c)
TB_C_HDR := $(wildcard $(TB_DIR)/*.h) $(MODEL_HDR) include/ard_regs.h
TB_SV := $(wildcard $(TB_DIR)/*.sv)
TB_RTL := $(wildcard rtl/*.v rtl/*.f rtl/sva/*.sv rtl/*.vh)
TB_SIM := $(TB_SIM_DIR)/Vtb_top

# The C side (testbench, tests and model) is a shared library that the
# simulator loads, so a change there relinks the library alone
TB_SO := $(TB_BUILD)/lib/libtbc.so
TB_SO_SRC := $(TB_C_SRC) $(MODEL_LIB_SRC)
TB_SO_OBJ := $(patsubst %.c,$(TB_BUILD)/lib/%.o,$(notdir $(TB_SO_SRC)))

TB_VERILATOR_FLAGS ?= $(VERILATOR_TEST_FLAGS)
TB_RUN_FLAGS = +seed=$(TB_SEED) +verilator+seed+$(TB_SEED) \
  +verilator+rand+reset+2 +cases=$(abspath $(TB_GEN)) \
  +sources=$(abspath $(TB_CASE_DIR))

# Every run of a coverage build writes a data file of its own
TB_COVERAGE_DIR := $(TB_BUILD)/coverage
tb_coverage_flags = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(TB_COVERAGE_DIR)/$(1).dat)

.PHONY: tb-build tb-cases tb-all $(addprefix tb-,$(TB_TESTS))

vpath %.c $(TB_DIR) $(TB_TEST_DIR) $(MODEL_DIR)

$(TB_BUILD)/lib/%.o: %.c $(TB_C_HDR)
	@mkdir -p $(@D)
	$(TB_CC) $(TB_CFLAGS) -fPIC -c -o $@ $<

$(TB_SO): $(TB_SO_OBJ)
	$(TB_CC) -shared -o $@ $^ -lm

# Traffic captures, written by the generators at build time
TB_CASE_SCRIPTS := $(addprefix $(TB_CASE_DIR)/,flows.py handshake.py rate.py \
  random_keys.py flood.py ageing.py overrun.py cntsweep.py bigframe.py \
  proxy.py proxy_load.py reduced.py byte_count.py)
TB_CASE_STAMPS := $(patsubst $(TB_CASE_DIR)/%.py,$(TB_GEN)/%.done,$(TB_CASE_SCRIPTS))

# The proxy captures share the frame builder of proxycase.py
$(TB_GEN)/proxy.done $(TB_GEN)/proxy_load.done: $(TB_CASE_DIR)/proxycase.py

$(TB_GEN)/%.done: $(TB_CASE_DIR)/%.py $(TB_CASE_DIR)/tbcase.py
	@mkdir -p $(@D)
	$(PYTHON) $< $(TB_GEN)
	@touch $@

tb-cases: $(TB_CASE_STAMPS)

# Testbench and design in one simulator, whose +test= picks the test
$(TB_SIM): $(TB_SV) $(TB_RTL) $(TB_LIST) | $(TB_SO)
	@$(call check_files,$(TB_LIST))
	@mkdir -p $(TB_SIM_DIR)
	@echo "tb: building the testbench against $(TB_LIST)"
	$(VERILATOR) $(TB_VERILATOR_FLAGS) $(TB_DUT_FLAGS) --top-module tb_top \
	  $(VERILATOR_WAIVERS) -f $(TB_LIST) $(TB_DUT_SVA) \
	  $(abspath $(TB_SO)) -LDFLAGS -Wl,-rpath,$(abspath $(dir $(TB_SO))) \
	  --Mdir $(TB_SIM_DIR) -o Vtb_top > $(TB_SIM_DIR)/build.log 2>&1 \
	  || $(call build_failure,$(TB_SIM_DIR)/build.log)

tb-build: $(TB_SIM)

define tb_run_rule
tb-$(1): $(TB_SIM) $(TB_SO) tb-cases
	@echo "tb $(1): running with seed $(TB_SEED)"
	@mkdir -p $(TB_COVERAGE_DIR)
	$(TB_SIM) +test=$(1) $(TB_RUN_FLAGS) $(call tb_reset_flags,$(1)) $(call tb_coverage_flags,tb-$(1)) 2>&1 | tee $(TB_BUILD)/$(1).log
endef

$(foreach test,$(TB_TESTS),$(eval $(call tb_run_rule,$(test))))

tb-all: $(addprefix tb-,$(TB_TESTS))

# One test in the four-state simulator as well, from the same sources
TB_FOUR_STATE_C := $(TB_C_SRC) $(MODEL_LIB_SRC)
TB_FOUR_STATE_FLAGS := $(TB_INCLUDES) -I$(VERILATOR_ROOT_DIR)/include/vltstd
$(eval $(call four_state_test,tb-smoke-4state,tb_top,$(TB_LIST),$(TB_FOUR_STATE_C),$(TB_FOUR_STATE_FLAGS),+test=smoke +cases=$(abspath $(TB_GEN)) +sources=$(abspath $(TB_CASE_DIR))))
test-tb-smoke-4state: tb-cases

# The same build with the bound checkers, after the usual reset and after
# short ones. The checkers see X before a short reset there instead of
# random values. The one-edge power-up reset runs without a policy, which
# takes too long to load in this simulator.
TB_CHECKED_FOUR_STATE := smoke:8 reset_edge1:1 reset_short2:2 reset_short3:3
define tb_checked_four_state
$$(eval $$(call four_state_test,tb_$(1)_4state,tb_top,$$(TB_LIST),$$(TB_FOUR_STATE_C) $$(TB_DUT_SVA),$$(TB_FOUR_STATE_FLAGS),+test=$(1) +reset_cycles=$(2) +cases=$$(abspath $$(TB_GEN)) +sources=$$(abspath $$(TB_CASE_DIR))))
test-tb_$(1)_4state: tb-cases
endef
$(foreach pair,$(TB_CHECKED_FOUR_STATE),$(eval $(call tb_checked_four_state,$(word 1,$(subst :, ,$(pair))),$(word 2,$(subst :, ,$(pair))))))
TB_CHECKED_FOUR_STATE_TESTS := $(foreach pair,$(TB_CHECKED_FOUR_STATE),tb_$(word 1,$(subst :, ,$(pair)))_4state)

# Long runs outside make test, on the same testbench build

# Collision rate on the RTL: 27,852 SYNs fill the table to 85 %, then
# TB_CHURN_STEPS pairs of an RST and a new SYN keep it there
TB_CHURN_STEPS ?= 100000
.PHONY: tb-churn

$(TB_GEN)/churn-$(TB_CHURN_STEPS).done: $(TB_CASE_DIR)/churn.py $(TB_CASE_DIR)/tbcase.py
	@mkdir -p $(@D)
	$(PYTHON) $< $(TB_GEN) $(TB_CHURN_STEPS)
	@rm -f $(TB_GEN)/churn-*.done
	@touch $@

tb-churn: $(TB_SIM) $(TB_SO) $(TB_GEN)/churn-$(TB_CHURN_STEPS).done
	@echo "tb churn: running with seed $(TB_SEED), $(TB_CHURN_STEPS) churn steps"
	$(TB_SIM) +test=churn $(TB_RUN_FLAGS) 2>&1 | tee $(TB_BUILD)/churn.log

# The proxy captures through the model alone: every predicted verdict,
# statistic and flow state, and the checksums of the predicted frames
PROXY_DRYRUN := $(TB_BUILD)/proxy_dryrun
PROXY_DRYRUN_CASES := proxy_exchange proxy_cookie proxy_setup proxy_modes proxy_load
.PHONY: proxy-dryrun

$(PROXY_DRYRUN): $(TB_TEST_DIR)/proxy_dryrun.c $(TB_DIR)/tb_csum.c $(MODEL_LIB_SRC) $(TB_C_HDR)
	@mkdir -p $(@D)
	$(TB_CC) $(TB_CFLAGS) -o $@ $(TB_TEST_DIR)/proxy_dryrun.c $(TB_DIR)/tb_csum.c $(MODEL_LIB_SRC) -lm

proxy-dryrun: $(PROXY_DRYRUN) tb-cases
	@echo "proxy dry run: the captures through the model"
	$(PROXY_DRYRUN) $(abspath $(TB_GEN)) $(abspath $(TB_CASE_DIR)) $(PROXY_DRYRUN_CASES)

# SYN flood at the full count: 50,000 frames on port 1 and the SYNs that
# fill their time on port 0, where make test's tb_proxy_load sends 6,000
# frames and about 27,000 SYNs
.PHONY: tb-proxy-load-full
$(TB_GEN)/proxy_load_full.done: $(TB_CASE_DIR)/proxy_load.py $(TB_CASE_DIR)/proxycase.py
	@mkdir -p $(@D)
	$(PYTHON) $< $(TB_GEN) 50000
	@touch $@

tb-proxy-load-full: $(TB_SIM) $(TB_SO) tb-cases $(TB_GEN)/proxy_load_full.done
	@echo "tb proxy_load_full: running with seed $(TB_SEED)"
	$(TB_SIM) +test=proxy_load_full $(TB_RUN_FLAGS) 2>&1 | tee $(TB_BUILD)/proxy_load_full.log

# Latency under load at the full count: 52,000 frames per port with host
# commands back to back, where make test's tb_rate sends 6,000
.PHONY: tb-rate-full
tb-rate-full: $(TB_SIM) $(TB_SO) tb-cases
	@echo "tb rate_full: running with seed $(TB_SEED)"
	$(TB_SIM) +test=rate_full $(TB_RUN_FLAGS) 2>&1 | tee $(TB_BUILD)/rate_full.log

# Random proxy mix at length: 1,000 clients for 4,000,000 cycles, where make
# test's tb_proxy_mix runs 300 clients for 600,000 cycles
.PHONY: tb-proxy-mix-full
tb-proxy-mix-full: $(TB_SIM) $(TB_SO) tb-cases
	@echo "tb proxy_mix_full: running with seed $(TB_SEED)"
	$(TB_SIM) +test=proxy_mix_full $(TB_RUN_FLAGS) 2>&1 | tee $(TB_BUILD)/proxy_mix_full.log

# Second testbench build at the reduced sizes of the layout flow, with the
# model built for its flow table and started with its shorter init sweeps.
# It is plain even in coverage runs and compiled without optimization,
# because its tests run for a few thousand cycles.
TB_REDUCED_BUILD := $(BUILD)/tb-reduced
TB_REDUCED_SIM_DIR := $(TB_REDUCED_BUILD)/sim
TB_REDUCED_SIM := $(TB_REDUCED_SIM_DIR)/Vtb_top
TB_REDUCED_SIZES := $(TB_REDUCED_BUILD)/sizes/ard_model_sizes.h
TB_REDUCED_SO := $(TB_REDUCED_BUILD)/lib/libtbc.so
TB_REDUCED_SO_OBJ := $(patsubst %.c,$(TB_REDUCED_BUILD)/lib/%.o,$(notdir $(TB_SO_SRC)))
TB_REDUCED_VERILATOR_FLAGS := $(subst $(COV_VFLAGS),,$(VERILATOR_TEST_FLAGS)) \
  -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 +define+TB_SIZED $(REDUCED_G_FLAGS)
reduced_size = $(patsubst $(1)=%,%,$(filter $(1)=%,$(REDUCED_PARAMS)))
TB_REDUCED_RUN_FLAGS = $(TB_RUN_FLAGS) \
  +init_done_cycle=$(call reduced_size,CNT_RULES) \
  +scan_start_cycle=$(call reduced_size,FT_BUCKETS)

# Tests of the reduced build, as target:test pairs
TB_REDUCED_TESTS := reduced_window:reduced_window reduced_smoke:smoke

.PHONY: tb-reduced-build $(addprefix tb-,$(foreach pair,$(TB_REDUCED_TESTS),$(word 1,$(subst :, ,$(pair)))))

$(TB_REDUCED_SIZES): Makefile
	@mkdir -p $(@D)
	printf '#undef ARD_FT_BUCKETS\n#define ARD_FT_BUCKETS %s\n#undef ARD_FT_WAYS\n#define ARD_FT_WAYS %s\n' \
	  $(call reduced_size,FT_BUCKETS) $(call reduced_size,FT_WAYS) > $@

$(TB_REDUCED_BUILD)/lib/%.o: %.c $(TB_C_HDR) $(TB_REDUCED_SIZES)
	@mkdir -p $(@D)
	$(TB_CC) $(TB_CFLAGS) -I$(dir $(TB_REDUCED_SIZES)) -fPIC -c -o $@ $<

$(TB_REDUCED_SO): $(TB_REDUCED_SO_OBJ)
	$(TB_CC) -shared -o $@ $^ -lm

$(TB_REDUCED_SIM): $(TB_SV) $(TB_RTL) $(TB_LIST) Makefile | $(TB_REDUCED_SO)
	@$(call check_files,$(TB_LIST))
	@mkdir -p $(TB_REDUCED_SIM_DIR)
	@echo "tb: building the testbench at the reduced sizes ($(REDUCED_PARAMS))"
	$(VERILATOR) $(TB_REDUCED_VERILATOR_FLAGS) $(TB_DUT_FLAGS) --top-module tb_top \
	  $(VERILATOR_WAIVERS) -f $(TB_LIST) $(TB_DUT_SVA) \
	  $(abspath $(TB_REDUCED_SO)) -LDFLAGS -Wl,-rpath,$(abspath $(dir $(TB_REDUCED_SO))) \
	  --Mdir $(TB_REDUCED_SIM_DIR) -o Vtb_top > $(TB_REDUCED_SIM_DIR)/build.log 2>&1 \
	  || $(call build_failure,$(TB_REDUCED_SIM_DIR)/build.log)

tb-reduced-build: $(TB_REDUCED_SIM) $(TB_REDUCED_SO)

define tb_reduced_rule
tb-$(1): $(TB_REDUCED_SIM) $(TB_REDUCED_SO) tb-cases
	@echo "tb $(1): running +test=$(2) at the reduced sizes with seed $(TB_SEED)"
	$(TB_REDUCED_SIM) +test=$(2) $(TB_REDUCED_RUN_FLAGS) 2>&1 | tee $(TB_REDUCED_BUILD)/$(1).log
endef

$(foreach pair,$(TB_REDUCED_TESTS),$(eval $(call tb_reduced_rule,$(word 1,$(subst :, ,$(pair))),$(word 2,$(subst :, ,$(pair))))))
