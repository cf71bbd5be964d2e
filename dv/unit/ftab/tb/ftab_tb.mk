# Flow-table unit testbench

FTAB_TB_DIR := dv/unit/ftab/tb
FTAB_TB_LIST := $(FTAB_TB_DIR)/ftab_tb.f
FTAB_TB_BUILD := $(BUILD)/ftab-unit-lib
FTAB_TB_CC ?= gcc
FTAB_TB_CFLAGS ?= -std=c99 -O2 -Wall -Wextra -D_POSIX_C_SOURCE=200809L
FTAB_TB_INCLUDES := -I$(FTAB_TB_DIR) -Idv/model -Iinclude
FTAB_SEQUENCE ?= all
FTAB_TB_VFLAGS ?=

# The reference model's sources, and the bench's own
FTAB_TB_MODEL_SRC := $(addprefix dv/model/,ard_bits.c ard_pkt.c ard_rule.c \
  ard_compile.c ard_flow.c ard_model.c ard_cookie.c ard_gen.c)
FTAB_TB_OWN_SRC := $(addprefix $(FTAB_TB_DIR)/,ftab_tb.c ftab_seq.c ftab_gen.c \
  ftab_ref.c ftab_keys.c ftab_frame.c ftab_regs.c)
FTAB_TB_SRC := $(FTAB_TB_MODEL_SRC) $(FTAB_TB_OWN_SRC)
FTAB_TB_HDR := $(wildcard dv/model/*.h $(FTAB_TB_DIR)/*.h) include/ard_regs.h
FTAB_TB_OBJ := $(patsubst %.c,$(FTAB_TB_BUILD)/%.o,$(notdir $(FTAB_TB_SRC)))
FTAB_TB_LIB := $(FTAB_TB_BUILD)/libftab_tb.a

# The C side is built as C99 with the C compiler, since the simulator
# build would compile .c files as C++
FTAB_TB_DPI_INCLUDE = -I$(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd

$(FTAB_TB_BUILD)/%.o: dv/model/%.c $(FTAB_TB_HDR)
	@mkdir -p $(FTAB_TB_BUILD)
	$(FTAB_TB_CC) $(FTAB_TB_CFLAGS) $(FTAB_TB_INCLUDES) -c -o $@ $<

$(FTAB_TB_BUILD)/%.o: $(FTAB_TB_DIR)/%.c $(FTAB_TB_HDR)
	@mkdir -p $(FTAB_TB_BUILD)
	$(FTAB_TB_CC) $(FTAB_TB_CFLAGS) $(FTAB_TB_INCLUDES) $(FTAB_TB_DPI_INCLUDE) -c -o $@ $<

# The simulator build does not track the library, so a new library
# removes the old executable to force a link
$(FTAB_TB_LIB): $(FTAB_TB_OBJ)
	rm -f $@ $(BUILD)/ftab-unit/Vtb_ftab $(BUILD)/ftab-quick/Vtb_ftab
	ar rcs $@ $^

# All sequences in Verilator, or the ones named by FTAB_SEQUENCE
$(eval $(call verilator_test,ftab-unit,tb_ftab,$(FTAB_TB_LIST),$(abspath $(FTAB_TB_LIB)),$$(FTAB_TB_VFLAGS),+sequence=$$(FTAB_SEQUENCE)))
test-ftab-unit: $(FTAB_TB_LIB)

# Short sequences, built without optimization so that a changed copy of
# the RTL builds in about a minute. The mutation flow runs the flow-table
# and state rows against it.
FTAB_QUICK_SEQUENCES ?= basic,adjacent,bucket,wrap,host,short
$(eval $(call verilator_test,ftab-quick,tb_ftab,$(FTAB_TB_LIST),$(abspath $(FTAB_TB_LIB)),-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0,+sequence=$$(FTAB_QUICK_SEQUENCES)))
test-ftab-quick: $(FTAB_TB_LIB)

# One sequence in the four-state simulator, RAMs starting random
$(eval $(call four_state_test,ftab-unit-4state,tb_ftab,$(FTAB_TB_LIST),$(FTAB_TB_SRC),$(FTAB_TB_INCLUDES),+sequence=adjacent))

# Sequences that run the time across its wrap. They reuse the build of
# test-ftab-unit, which only relinks when nothing changed, and write their
# own coverage data. make test runs them after test-ftab-unit so that the
# two never build at once.
FTAB_WRAP_DIR := $(BUILD)/ftab_wrap
.PHONY: test-ftab_wrap
test-ftab_wrap: $(FTAB_TB_LIB)
	@$(call check_files,$(FTAB_TB_LIST))
	@mkdir -p $(BUILD)/ftab-unit $(FTAB_WRAP_DIR)
	@echo "test ftab_wrap: building tb_ftab in $(BUILD)/ftab-unit"
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) --top-module tb_ftab $(VERILATOR_WAIVERS) -f $(FTAB_TB_LIST) \
	  $(abspath $(FTAB_TB_LIB)) $(FTAB_TB_VFLAGS) --Mdir $(BUILD)/ftab-unit -o Vtb_ftab \
	  > $(FTAB_WRAP_DIR)/build.log 2>&1 || { tail -40 $(FTAB_WRAP_DIR)/build.log; exit 1; }
	@echo "test ftab_wrap: running with seed $(SEED)"
	@rm -f $(FTAB_WRAP_DIR)/coverage.dat
	cd $(FTAB_WRAP_DIR) && $(abspath $(BUILD)/ftab-unit/Vtb_ftab) $(VERILATOR_RUN_FLAGS) \
	  +top_dir=$(CURDIR) +sequence=time_wrap
result-ftab_wrap: result-ftab-unit

# Proxied flows whose packets take either port and follow one another in
# any order that the slot rotation allows, from the build of
# test-ftab-quick. The seed is fixed to one whose run reached a server's
# SYN+ACK right behind the cookie ACK that made its entry. The run goes on
# past a report of the bound checker, so that the testbench reports the
# wrong outputs as well. An error below the limit then no longer stops the
# run with a failing status, so the log is checked for the testbench's
# pass line and for any error.
FTAB_FREE_DIR := $(BUILD)/ftab_proxy_free
FTAB_FREE_SEED := 4
.PHONY: test-ftab_proxy_free
test-ftab_proxy_free: $(FTAB_TB_LIB)
	@$(call check_files,$(FTAB_TB_LIST))
	@mkdir -p $(BUILD)/ftab-quick $(FTAB_FREE_DIR)
	@echo "test ftab_proxy_free: building tb_ftab in $(BUILD)/ftab-quick"
	$(VERILATOR) $(VERILATOR_TEST_FLAGS) --top-module tb_ftab $(VERILATOR_WAIVERS) -f $(FTAB_TB_LIST) \
	  $(abspath $(FTAB_TB_LIB)) -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
	  --Mdir $(BUILD)/ftab-quick -o Vtb_ftab \
	  > $(FTAB_FREE_DIR)/build.log 2>&1 || { tail -40 $(FTAB_FREE_DIR)/build.log; exit 1; }
	@echo "test ftab_proxy_free: running with seed $(FTAB_FREE_SEED)"
	@rm -f $(FTAB_FREE_DIR)/coverage.dat
	cd $(FTAB_FREE_DIR) && $(abspath $(BUILD)/ftab-quick/Vtb_ftab) \
	  +seed=$(FTAB_FREE_SEED) +verilator+seed+$(FTAB_FREE_SEED) +verilator+rand+reset+2 \
	  +verilator+error+limit+20 \
	  +top_dir=$(CURDIR) +sequence=proxy_free 2>&1 | tee run.log
	@grep -q "^ftab unit: 1 of 1 sequences passed" $(FTAB_FREE_DIR)/run.log \
	  && ! grep -q "%Error" $(FTAB_FREE_DIR)/run.log \
	  || { echo "test ftab_proxy_free: FAILED"; exit 1; }
result-ftab_proxy_free: result-ftab-quick
