# Label and RFC unit tests

LABEL_DIR      ?= dv/unit/label
LABEL_OUT      ?= build/unit/label
LABEL_SEED     ?= 1
LABEL_MODES    ?= v4 v6 mixed nested disjoint wild
LABEL_PREFIXES ?= 2048
LABEL_LOOKUPS  ?= 1024
RFC_SEEDS      ?= 1 2 3
RFC_PACKETS    ?= 3000
LBLGEN         ?= build/model/ard_lblgen

# Extra Verilator options, such as coverage, come in through LABEL_EXTRA_VFLAGS
LABEL_VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -Wno-TICKCOUNT -j $(or $(BUILD_JOBS),2) $(LABEL_EXTRA_VFLAGS)
LABEL_RUN    := +verilator+rand+reset+2

LABEL_RTL    := rtl/ard_defs.vh rtl/ard_ram_1rw.v rtl/ard_label.f \
	rtl/ard_label.v rtl/ard_label_lane.v rtl/ard_label_level.v
RFC_RTL      := rtl/ard_defs.vh rtl/ard_ram_1rw.v rtl/ard_rfc.f rtl/ard_rfc.v rtl/ard_rfc_table.v
LABEL_SVA    := rtl/sva/ard_label_chk.sv rtl/sva/ard_label_level_chk.sv rtl/sva/ard_label_bind.sv
RFC_SVA      := rtl/sva/ard_rfc_chk.sv rtl/sva/ard_rfc_table_chk.sv rtl/sva/ard_rfc_bind.sv
LABEL_TB     := $(LABEL_DIR)/tbl_port_if.sv $(LABEL_DIR)/random_op.svh

LABEL_BIN := $(LABEL_OUT)/tb_label/Vtb_label
RFC_BIN   := $(LABEL_OUT)/tb_rfc/Vtb_rfc

.PHONY: label-test label-model-test rfc-test

$(LABEL_BIN): $(LABEL_RTL) $(LABEL_SVA) $(LABEL_TB) $(LABEL_DIR)/label_set.svh $(LABEL_DIR)/tb_label.sv
	@echo "label: building tb_label"
	@mkdir -p $(@D)
	verilator $(LABEL_VFLAGS) -I$(LABEL_DIR) -f rtl/ard_label.f $(LABEL_SVA) \
		$(LABEL_DIR)/tbl_port_if.sv $(LABEL_DIR)/tb_label.sv --top-module tb_label \
		-Mdir $(@D) > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

$(RFC_BIN): $(RFC_RTL) $(RFC_SVA) $(LABEL_TB) $(LABEL_DIR)/tb_rfc.sv
	@echo "rfc: building tb_rfc"
	@mkdir -p $(@D)
	verilator $(LABEL_VFLAGS) -I$(LABEL_DIR) -f rtl/ard_rfc.f $(RFC_SVA) \
		$(LABEL_DIR)/tbl_port_if.sv $(LABEL_DIR)/tb_rfc.sv --top-module tb_rfc \
		-Mdir $(@D) > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

# A run passes only if it exits cleanly and prints its pass line
label-test: $(LABEL_BIN)
	@for mode in $(LABEL_MODES); do \
	  log=$(LABEL_OUT)/label_$$mode.log; \
	  echo "label: mode $$mode, seed $(LABEL_SEED), $(LABEL_PREFIXES) prefixes"; \
	  $(LABEL_BIN) $(LABEL_RUN) +verilator+coverage+file+$(LABEL_OUT)/label_$$mode.dat \
	    +verilator+seed+$(LABEL_SEED) +seed=$(LABEL_SEED) +mode=$$mode \
	    +prefixes=$(LABEL_PREFIXES) +lookups=$(LABEL_LOOKUPS) > $$log 2>&1 \
	    && grep -q "^tb_label PASSED" $$log \
	    || { tail -30 $$log; echo "label: mode $$mode FAILED"; exit 1; }; \
	  grep "results (" $$log; \
	done

# Node images and expected labels from the table compiler of the C model
label-model-test: $(LABEL_BIN)
	@test -x $(LBLGEN) || { echo "label: $(LBLGEN) is missing, so the model test cannot run"; exit 1; }
	@for mode in $(LABEL_MODES); do \
	  dirs=""; \
	  for set in 0 1 2 3; do \
	    dir=$(LABEL_OUT)/model_$$mode/set$$set; \
	    mkdir -p $$dir; \
	    $(LBLGEN) $$(( $(LABEL_SEED) * 4 + set )) $(LABEL_PREFIXES) $$mode $$dir \
	      || { echo "label: table compiler failed for mode $$mode"; exit 1; }; \
	    dirs="$$dirs$${dirs:+,}$$dir"; \
	  done; \
	  log=$(LABEL_OUT)/label_model_$$mode.log; \
	  echo "label: compiler output, mode $$mode, seed $(LABEL_SEED)"; \
	  $(LABEL_BIN) $(LABEL_RUN) +verilator+coverage+file+$(LABEL_OUT)/label_model_$$mode.dat \
	    +verilator+seed+$(LABEL_SEED) +seed=$(LABEL_SEED) +model=$$dirs \
	    > $$log 2>&1 && grep -q "^tb_label PASSED" $$log \
	    || { tail -30 $$log; echo "label: model mode $$mode FAILED"; exit 1; }; \
	  grep "results (" $$log; \
	done

rfc-test: $(RFC_BIN)
	@for seed in $(RFC_SEEDS); do \
	  log=$(LABEL_OUT)/rfc_$$seed.log; \
	  echo "rfc: seed $$seed, $(RFC_PACKETS) packets per batch"; \
	  $(RFC_BIN) $(LABEL_RUN) +verilator+coverage+file+$(LABEL_OUT)/rfc_$$seed.dat \
	    +verilator+seed+$$seed +seed=$$seed +packets=$(RFC_PACKETS) > $$log 2>&1 \
	    && grep -q "^tb_rfc PASSED" $$log \
	    || { tail -30 $$log; echo "rfc: seed $$seed FAILED"; exit 1; }; \
	  grep "results (" $$log; \
	done

# Sizes of the label search against a four-stage trie, outside make test.
# The sets are those of label-model-test: same generator, modes and seeds.
LBLSIZE ?= build/model/ard_lblsize

.PHONY: model-label-sizes
model-label-sizes: $(LBLGEN) $(LBLSIZE)
	@sets=""; \
	for mode in $(LABEL_MODES); do \
	  for set in 0 1 2 3; do \
	    seed=$$(( $(LABEL_SEED) * 4 + set )); \
	    dir=$(LABEL_OUT)/sizes/$$mode/set$$set; \
	    mkdir -p $$dir; \
	    $(LBLGEN) $$seed $(LABEL_PREFIXES) $$mode $$dir \
	      || { echo "label sizes: table compiler failed for mode $$mode"; exit 1; }; \
	    sets="$$sets $$mode/set$$set/seed$$seed=$$dir"; \
	  done; \
	done; \
	echo "label sizes: measuring $(words $(LABEL_MODES)) modes, 4 sets each"; \
	$(LBLSIZE) $$sets | tee $(LABEL_OUT)/sizes/report.txt
