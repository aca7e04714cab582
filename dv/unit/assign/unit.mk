# Claim table unit testbench

ASSIGN_TB_DIR := $(BUILD)/unit/assign
ASSIGN_TB_FILES := rtl/common/apv_pkg.sv rtl/common/apv_ram_pkg.sv rtl/common/apv_ram_sp.sv \
	rtl/assign/apv_assign.sv dv/unit/assign/apv_assign_tb.sv
ASSIGN_TB_FLAGS := $(UNIT_BINARY) --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module apv_assign_tb
ASSIGN_SEEDS ?= 1 2 3

# Small tables run the ownership checks, the full size runs a few scenarios
ASSIGN_CONFIGS := small full
ASSIGN_PARAMS_small := -GMAX_TRACKS=64 -GMAX_PARTICLES=64 -GTRACKS_PER_WORD=8
ASSIGN_PARAMS_full := -GMAX_TRACKS=8192 -GMAX_PARTICLES=8192 -GTRACKS_PER_WORD=32 -GSCENARIOS=2 \
	-GORDERS=2

.PHONY: unit-assign $(addprefix unit-assign-,$(ASSIGN_CONFIGS))

# Each configuration is built and run on its own, so that a serial make stops at the first failure
unit-assign: $(addprefix unit-assign-,$(ASSIGN_CONFIGS))

$(addprefix unit-assign-,$(ASSIGN_CONFIGS)): unit-assign-%: $(ASSIGN_TB_DIR)/%/Vapv_assign_tb
	@status=0; \
	for seed in $(ASSIGN_SEEDS); do \
	  log=$(ASSIGN_TB_DIR)/$*/seed_$$seed.log; \
	  echo "unit-assign: $* tables, seed $$seed"; \
	  $(ASSIGN_TB_DIR)/$*/Vapv_assign_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed > $$log 2>&1; \
	  grep -E "^(PASS|FAIL|ERROR)|checks|burst" $$log | tail -n 8; \
	  if ! grep -q "^PASS apv_assign_tb" $$log; then \
	    echo "unit-assign: $* seed $$seed FAILED, see $$log"; status=1; \
	  fi; \
	done; \
	exit $$status

$(ASSIGN_TB_DIR)/%/Vapv_assign_tb: $(ASSIGN_TB_FILES) dv/unit/assign/unit.mk
	@mkdir -p $(ASSIGN_TB_DIR)/$*
	@echo "unit-assign: verilator build, $* tables"
	$(VERILATOR) $(ASSIGN_TB_FLAGS) $(ASSIGN_PARAMS_$*) -Mdir $(ASSIGN_TB_DIR)/$* \
	  -o Vapv_assign_tb $(ASSIGN_TB_FILES) > $(ASSIGN_TB_DIR)/$*/build.log 2>&1 \
	  || { tail -n 30 $(ASSIGN_TB_DIR)/$*/build.log; exit 1; }
	+@$(call build_model,$(ASSIGN_TB_DIR)/$*,apv_assign_tb,$(UNIT_BUILD)) >> $(ASSIGN_TB_DIR)/$*/build.log 2>&1 \
	  || { tail -n 30 $(ASSIGN_TB_DIR)/$*/build.log; exit 1; }
