# Fitter unit test

FIT_UNIT_DIR := dv/unit/fit
FIT_UNIT_BUILD := $(BUILD)/unit/fit
FIT_UNIT_RTL := \
	rtl/common/apv_pkg.sv \
	rtl/common/apv_ram_pkg.sv \
	rtl/fit/apv_fit_pkg.sv \
	rtl/common/apv_fifo.sv \
	rtl/common/apv_ram_1r1w.sv \
	rtl/fit/apv_fit_log2_table.sv \
	rtl/fit/apv_fit_log2.sv \
	rtl/fit/apv_fit_div.sv \
	rtl/fit/apv_fit_fifo.sv \
	rtl/fit/apv_fit.sv
FIT_UNIT_SIM_FLAGS := $(UNIT_BINARY) --assert \
	--x-assign unique --x-initial unique --timescale 1ns/1ps \
	-Wno-fatal -Wno-lint -Wno-style
FIT_UNIT_SEEDS := 11 23 47
FIT_UNIT_MAX_PARTICLES := 1024

.PHONY: unit-fit unit-fit-fit

unit-fit: unit-fit-fit

unit-fit-fit:
	@mkdir -p $(FIT_UNIT_BUILD)
	@echo "unit-fit: writing stimulus from the fit reference"
	$(PYTHON) $(FIT_UNIT_DIR)/fit_model.py --out $(FIT_UNIT_BUILD)/vectors \
	  --max-particles $(FIT_UNIT_MAX_PARTICLES)
	@echo "unit-fit: building apv_fit_tb"
	$(VERILATOR) $(FIT_UNIT_SIM_FLAGS) -GMAX_PARTICLES=$(FIT_UNIT_MAX_PARTICLES) \
	  --top-module apv_fit_tb -Mdir $(FIT_UNIT_BUILD)/fit_tb -o Vapv_fit_tb \
	  $(FIT_UNIT_RTL) $(FIT_UNIT_DIR)/apv_fit_tb.sv > $(FIT_UNIT_BUILD)/fit_tb.build.log
	+$(call build_model,$(FIT_UNIT_BUILD)/fit_tb,apv_fit_tb,$(UNIT_BUILD)) >> $(FIT_UNIT_BUILD)/fit_tb.build.log
	@status=0; \
	for seed in $(FIT_UNIT_SEEDS); do \
	  echo "unit-fit: apv_fit_tb seed $$seed"; \
	  $(FIT_UNIT_BUILD)/fit_tb/Vapv_fit_tb +case_dir=$(FIT_UNIT_BUILD)/vectors +seed=$$seed \
	    +verilator+rand+reset+2 +verilator+seed+$$seed > $(FIT_UNIT_BUILD)/fit_tb.$$seed.log 2>&1; \
	  rc=$$?; \
	  grep -E "^(PASS|FAIL|apv_fit_tb)" $(FIT_UNIT_BUILD)/fit_tb.$$seed.log | tail -n 5; \
	  if [ $$rc -ne 0 ] || ! grep -q "^PASS apv_fit_tb" $(FIT_UNIT_BUILD)/fit_tb.$$seed.log; then \
	    echo "unit-fit: apv_fit_tb seed $$seed FAILED"; status=1; \
	  fi; \
	done; \
	exit $$status
