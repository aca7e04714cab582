# Particle store unit testbench

PSTORE_TB_DIR := $(BUILD)/unit/pstore
PSTORE_TB_FILES := rtl/common/apv_pkg.sv rtl/common/apv_ram_pkg.sv rtl/common/apv_ram_sp.sv \
	rtl/common/apv_skid.sv \
	rtl/pstore/apv_pstore_pkg.sv rtl/pstore/apv_pstore_arb.sv rtl/pstore/apv_pstore_fill.sv rtl/pstore/apv_pstore.sv \
	dv/unit/pstore/apv_pstore_tb.sv
PSTORE_TB_FLAGS := $(UNIT_BINARY) --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module apv_pstore_tb
PSTORE_SEEDS ?= 1 2 3

# Small and tiny stores cover many geometries quickly, the full size runs a few frames, and the
# full size again on the macro models with one seed
PSTORE_CONFIGS := small tiny full macros
PSTORE_PARAMS_small := -GMAX_WIDTH=128 -GMAX_HEIGHT=128 -GMAX_PARTICLES=256 -GFRAMES=24
PSTORE_PARAMS_tiny := -GMAX_WIDTH=64 -GMAX_HEIGHT=48 -GMAX_PARTICLES=32 -GFRAMES=16
PSTORE_PARAMS_full := -GMAX_WIDTH=1280 -GMAX_HEIGHT=1024 -GMAX_PARTICLES=8192 -GFRAMES=7
PSTORE_PARAMS_macros := $(PSTORE_PARAMS_full) +define+APV_SRAM_MACROS $(SRAM_MODELS)
PSTORE_SEEDS_macros := 1

.PHONY: unit-pstore $(addprefix unit-pstore-,$(PSTORE_CONFIGS))

# Each configuration is built and run on its own, so that a serial make stops at the first failure
unit-pstore: $(addprefix unit-pstore-,$(PSTORE_CONFIGS))

$(addprefix unit-pstore-,$(PSTORE_CONFIGS)): unit-pstore-%: $(PSTORE_TB_DIR)/%/Vapv_pstore_tb
	@status=0; \
	for seed in $(or $(PSTORE_SEEDS_$*),$(PSTORE_SEEDS)); do \
	  log=$(PSTORE_TB_DIR)/$*/seed_$$seed.log; \
	  echo "unit-pstore: $* store, seed $$seed"; \
	  $(PSTORE_TB_DIR)/$*/Vapv_pstore_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed > $$log 2>&1; \
	  grep -E "^(PASS|FAIL|ERROR)|checks|starved" $$log | tail -n 4; \
	  if ! grep -q "^PASS apv_pstore_tb" $$log; then \
	    echo "unit-pstore: $* seed $$seed FAILED, see $$log"; status=1; \
	  fi; \
	done; \
	exit $$status

$(PSTORE_TB_DIR)/%/Vapv_pstore_tb: $(PSTORE_TB_FILES) $(SRAM_MODELS) dv/unit/pstore/unit.mk
	@mkdir -p $(PSTORE_TB_DIR)/$*
	@echo "unit-pstore: verilator build, $* store"
	$(VERILATOR) $(PSTORE_TB_FLAGS) $(PSTORE_PARAMS_$*) -Mdir $(PSTORE_TB_DIR)/$* \
	  -o Vapv_pstore_tb $(PSTORE_TB_FILES) > $(PSTORE_TB_DIR)/$*/build.log 2>&1 \
	  || { tail -n 30 $(PSTORE_TB_DIR)/$*/build.log; exit 1; }
	+@$(call build_model,$(PSTORE_TB_DIR)/$*,apv_pstore_tb,$(UNIT_BUILD)) >> $(PSTORE_TB_DIR)/$*/build.log 2>&1 \
	  || { tail -n 30 $(PSTORE_TB_DIR)/$*/build.log; exit 1; }
