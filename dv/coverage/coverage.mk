# Code coverage and cover points

COV_DIR := $(abspath $(BUILD))/coverage
COV_SRC := $(COV_DIR)/src
COV_SIM_DIR := $(COV_DIR)/sim
COV_SIM := $(COV_SIM_DIR)/V$(TB_TOP)
COV_FILES := $(sort $(wildcard dv/coverage/apv_cover_*.sv))
COV_FLAGS := $(filter-out -Mdir $(SIM_DIR),$(SIM_FLAGS)) -Mdir $(COV_SIM_DIR) \
	--coverage-line --coverage-user

.PHONY: coverage coverage-sim

coverage-sim: $(COV_SIM)

# Build from a copy of the sources, so that line numbers, annotation and exclusions all refer to
# the text that was compiled while the RTL keeps changing. The runner finds the binary as
# <build>/sim/Vapv_tb, so the build sits under the coverage folder.
$(COV_SIM): $(FILELIST) $(RTL_FILES) $(TB_FILES) $(TB_CLASSES) $(COV_FILES) dv/coverage/coverage.mk
	@echo "coverage: copying rtl/, dv/tb/ and dv/coverage/ to $(COV_SRC)"
	@rm -rf $(COV_SRC)
	@mkdir -p $(COV_SRC)/dv $(COV_SIM_DIR)
	@cp -r rtl $(COV_SRC)/rtl
	@cp -r dv/tb dv/coverage $(COV_SRC)/dv/
	@echo "coverage: verilator build of $(TB_TOP) with line, branch and user coverage"
	cd $(COV_SRC) && $(VERILATOR) $(COV_FLAGS) -f $(FILELIST) $(TB_FILES) $(COV_FILES)
	+$(call build_model,$(COV_SIM_DIR),$(TB_TOP))

# A failing case leaves no data, so the report still runs and the target fails afterwards
coverage: $(COV_SIM)
	@start=$$(date +%s); status=0; \
	echo "coverage: running every case with $(COV_SIM)"; \
	rm -rf $(COV_DIR)/cases; \
	$(PYTHON) dv/run_tests.py --build $(COV_DIR) --inputs $(CASE_INPUTS) --label coverage \
	  --jobs $(JOBS) || status=1; \
	$(PYTHON) dv/coverage/apv_coverage.py --build $(COV_DIR) --source $(COV_SRC) \
	  --exclusions dv/coverage/exclusions.txt || status=1; \
	echo "coverage: cases and report took $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then echo "coverage: FAILED"; fi; \
	exit $$status
