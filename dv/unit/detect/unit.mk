# Ingest and detection unit testbench

DETECT_UNIT_DIR := dv/unit/detect
DETECT_UNIT_BUILD := $(BUILD)/unit/detect
DETECT_UNIT_RTL := \
	rtl/common/apv_pkg.sv \
	rtl/common/apv_ram_pkg.sv \
	rtl/ingest/apv_ingest_pkg.sv \
	rtl/detect/apv_detect_pkg.sv \
	rtl/common/apv_fifo.sv \
	rtl/common/apv_ram_1r1w.sv \
	rtl/ingest/apv_ingest.sv \
	rtl/detect/apv_detect_prime.sv \
	rtl/detect/apv_detect_window.sv \
	rtl/detect/apv_detect_line.sv \
	rtl/detect/apv_detect_thresh.sv \
	rtl/detect/apv_detect_queue.sv \
	rtl/detect/apv_detect.sv
DETECT_UNIT_FLAGS := $(UNIT_BINARY) --assert \
	--x-assign unique --x-initial unique --timescale 1ns/1ps \
	-Wno-fatal -Wno-lint -Wno-style
DETECT_UNIT_SEEDS ?= 11 23
DETECT_UNIT_KNOWN := dv/tests/known_failures.txt

.PHONY: unit-detect

# A case listed as detect_<case> in the known failures file is reported but does not fail
unit-detect: $(DETECT_UNIT_BUILD)/obj/Vtb_detect
	@echo "unit-detect: writing cases from the bring-up reference"
	@rm -rf $(DETECT_UNIT_BUILD)/cases
	$(PYTHON) -B $(DETECT_UNIT_DIR)/detect_cases.py --out $(DETECT_UNIT_BUILD)/cases
	@status=0; \
	for seed in $(DETECT_UNIT_SEEDS); do \
	  for stim in $(DETECT_UNIT_BUILD)/cases/*.stim; do \
	    name=$$(basename $$stim .stim); \
	    log=$(DETECT_UNIT_BUILD)/$$name.$$seed.log; \
	    $(DETECT_UNIT_BUILD)/obj/Vtb_detect +stim=$$stim \
	      +expect=$(DETECT_UNIT_BUILD)/cases/$$name.exp \
	      +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1; \
	    rc=$$?; \
	    if [ $$rc -eq 0 ] && grep -q "^tb_detect: PASS" $$log && ! grep -q "%Error" $$log; then \
	      echo "unit-detect: $$name seed $$seed passed, $$(grep '^tb_detect: PASS' $$log | cut -d' ' -f3-)"; \
	    elif grep -q "^detect_$$name " $(DETECT_UNIT_KNOWN) 2>/dev/null; then \
	      echo "unit-detect: $$name seed $$seed failed, known failure, see $$log"; \
	    else \
	      echo "unit-detect: $$name seed $$seed FAILED, see $$log"; \
	      grep -m 4 -E "ERROR|%Error|FAIL" $$log; \
	      status=1; \
	    fi; \
	  done; \
	done; \
	exit $$status

$(DETECT_UNIT_BUILD)/obj/Vtb_detect: $(DETECT_UNIT_RTL) $(DETECT_UNIT_DIR)/tb_detect.sv \
		$(DETECT_UNIT_DIR)/unit.mk
	@mkdir -p $(DETECT_UNIT_BUILD)/obj
	@echo "unit-detect: verilator build of tb_detect"
	$(VERILATOR) $(DETECT_UNIT_FLAGS) --top-module tb_detect -Mdir $(DETECT_UNIT_BUILD)/obj \
	  -o Vtb_detect $(DETECT_UNIT_RTL) $(DETECT_UNIT_DIR)/tb_detect.sv \
	  > $(DETECT_UNIT_BUILD)/build.log 2>&1 || { tail -n 30 $(DETECT_UNIT_BUILD)/build.log; exit 1; }
	+@$(call build_model,$(DETECT_UNIT_BUILD)/obj,tb_detect,$(UNIT_BUILD)) >> $(DETECT_UNIT_BUILD)/build.log 2>&1 \
	  || { tail -n 30 $(DETECT_UNIT_BUILD)/build.log; exit 1; }
