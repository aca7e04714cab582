# Register block unit tests

REGS_TB_DIR := $(BUILD)/unit/regs
REGS_TB_FILES := rtl/common/apv_pkg.sv rtl/regs/apv_regs.sv dv/unit/regs/apv_regs_tb.sv
REGS_TB_FLAGS := $(UNIT_BINARY) --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style --top-module apv_regs_tb

# Each seed is named after the traffic profile it runs
REGS_SEEDS ?= steady_host:11 slow_host:23 event_storm:47

.PHONY: unit-regs unit-regs-tb unit-regs-header

unit-regs: unit-regs-tb unit-regs-header

unit-regs-tb: $(REGS_TB_DIR)/Vapv_regs_tb
	@status=0; \
	for entry in $(REGS_SEEDS); do \
	  name=$${entry%%:*}; seed=$${entry##*:}; \
	  log=$(REGS_TB_DIR)/$$name.log; \
	  echo "unit-regs: $$name, seed $$seed"; \
	  $(REGS_TB_DIR)/Vapv_regs_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed +profile=$$name > $$log 2>&1; \
	  rc=$$?; \
	  grep -E "^(PASS|FAIL)|ERROR|checks in" $$log | head -n 12; \
	  if [ $$rc -ne 0 ] || ! grep -q "^PASS apv_regs_tb" $$log; then \
	    echo "unit-regs: $$name seed $$seed FAILED, see $$log"; status=1; \
	  fi; \
	done; \
	exit $$status

$(REGS_TB_DIR)/Vapv_regs_tb: $(REGS_TB_FILES) dv/unit/regs/unit.mk
	@mkdir -p $(REGS_TB_DIR)
	@echo "unit-regs: verilator build"
	$(VERILATOR) $(REGS_TB_FLAGS) -Mdir $(REGS_TB_DIR) -o Vapv_regs_tb $(REGS_TB_FILES) \
	  > $(REGS_TB_DIR)/build.log 2>&1 || { tail -n 30 $(REGS_TB_DIR)/build.log; exit 1; }
	+@$(call build_model,$(REGS_TB_DIR),apv_regs_tb,$(UNIT_BUILD)) >> $(REGS_TB_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(REGS_TB_DIR)/build.log; exit 1; }

# The mutant runs copy rtl/ and dv/ only, so the header check is a target of its own
unit-regs-header:
	@mkdir -p $(REGS_TB_DIR)
	@echo "unit-regs: checking sw/apv_regs.h"
	$(CC) -O2 -std=c99 -Wall -Wextra -pedantic -Werror -Isw dv/unit/regs/apv_regs_h_test.c \
	  -o $(REGS_TB_DIR)/apv_regs_h_test
	$(REGS_TB_DIR)/apv_regs_h_test
