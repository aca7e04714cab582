# Search unit testbench

SEARCH_TB_DIR := $(BUILD)/unit/search
SEARCH_TB_BIN := $(SEARCH_TB_DIR)/Vapv_search_tb
SEARCH_TB_SEED ?= 11

# Runs of the testbench: the scenario list, then every context busy on late store answers
SEARCH_TB_RUNS := main busy_late
SEARCH_RTL := \
	rtl/common/apv_pkg.sv \
	rtl/common/apv_skid.sv \
	rtl/search/apv_search_pkg.sv \
	rtl/search/apv_search_arb.sv \
	rtl/search/apv_search_queue.sv \
	rtl/search/apv_search_isqrt.sv \
	rtl/search/apv_search_dist.sv \
	rtl/search/apv_search_rank.sv \
	rtl/search/apv_search_step.sv \
	rtl/search/apv_search_lane.sv \
	rtl/search/apv_search.sv
SEARCH_TB_FILES := dv/unit/search/apv_search_tb.sv

.PHONY: unit-search

unit-search: $(SEARCH_TB_BIN)
	@for run in $(SEARCH_TB_RUNS); do \
	  echo "unit-search: running apv_search_tb, run $$run, seed $(SEARCH_TB_SEED)"; \
	  $(SEARCH_TB_BIN) +verilator+rand+reset+2 +verilator+seed+$(SEARCH_TB_SEED) +run=$$run \
	    | tee $(SEARCH_TB_DIR)/$$run.log; \
	  grep -q "^apv_search_tb: PASS" $(SEARCH_TB_DIR)/$$run.log \
	    || { echo "unit-search: FAILED, see $(SEARCH_TB_DIR)/$$run.log"; exit 1; }; \
	done

# Keep the C++ optimized, unlike the other unit testbenches. A mutant that stalls the lanes runs
# every directed test to its watchdog, which took over 900 s unoptimized on a loaded machine.
$(SEARCH_TB_BIN): $(SEARCH_RTL) $(SEARCH_TB_FILES) dv/unit/search/unit.mk
	@mkdir -p $(SEARCH_TB_DIR)
	@echo "unit-search: verilator build of apv_search_tb"
	$(VERILATOR) $(UNIT_BINARY) --assert -O3 \
	  --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style \
	  --top-module apv_search_tb \
	  -Mdir $(SEARCH_TB_DIR) -o Vapv_search_tb \
	  $(SEARCH_RTL) $(SEARCH_TB_FILES)
	+$(call build_model,$(SEARCH_TB_DIR),apv_search_tb)
