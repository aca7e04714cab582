# Arua-PTV build and test

BUILD ?= build
TOP := apv_top
FILELIST := rtl/apv.f
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
JOBS ?= $(shell nproc)

RTL_FILES := $(shell grep -v -e '^\s*//' -e '^\s*$$' $(FILELIST))

TB_TOP := apv_tb
TB_FILES := \
	dv/tb/apv_tb_reset_if.sv \
	dv/tb/apv_tb_pix_if.sv \
	dv/tb/apv_tb_rec_if.sv \
	dv/tb/apv_tb_axil_if.sv \
	dv/tb/apv_tb_pkg.sv \
	dv/tb/apv_tb.sv
TB_CLASSES := $(wildcard dv/tb/apv_tb_*.svh)

SIM_DIR := $(BUILD)/sim
SIM_BIN := $(SIM_DIR)/V$(TB_TOP)
ELAB_DIR := $(BUILD)/elab

# The same testbench with the RAM wrappers on the SRAM macro models
include dv/sram/sram.mk
MACRO_BUILD := $(BUILD)/macros
MACRO_SIM_DIR := $(MACRO_BUILD)/sim
MACRO_SIM_BIN := $(MACRO_SIM_DIR)/V$(TB_TOP)

# Verilator binaries, compiled on the job slots of the calling make
include dv/verilator.mk

VERILATOR_LINT_FLAGS := --lint-only -Wall --top-module $(TOP) dv/lint/verilator.vlt
SLANG_FLAGS := -q --top $(TOP) --error-limit=0 -f dv/lint/slang.f -Werror
SIM_FLAGS := $(VERILATOR_BINARY) --assert \
	--x-assign unique --x-initial unique --timescale 1ns/1ps \
	-Wno-fatal -Wno-lint -Wno-style \
	--top-module $(TB_TOP) -Idv/tb \
	-Mdir $(SIM_DIR) -o V$(TB_TOP) \
	$(if $(TRACE),--trace-fst --trace-structs)
CASE_INPUTS := $(BUILD)/case_inputs

# Unit testbenches hook in through dv/unit/<unit>/unit.mk, each defining unit-<unit>
UNIT_MAKEFILES := $(sort $(wildcard dv/unit/*/unit.mk))
UNIT_TESTS ?= $(patsubst dv/unit/%/unit.mk,unit-%,$(UNIT_MAKEFILES))

.PHONY: all help check lint lint-verilator lint-slang elab sim sim-macros test model-test unit-tests \
	cases cases-macros clean

all: lint sim

help:
	@echo "Targets:"
	@echo "  lint        check, then Verilator -Wall and slang on $(FILELIST)"
	@echo "  elab        Yosys read_slang of the full-size design, latch, loop, driver, unit port path and block output checks"
	@echo "  sim         build the Verilator testbench into $(SIM_DIR)"
	@echo "  sim-macros  build it with APV_SRAM_MACROS and the macro models into $(MACRO_SIM_DIR)"
	@echo "  test        model unit tests, unit testbenches and every case through both builds"
	@echo "  cases       only the cases, CASES=\"name ...\" to pick some"
	@echo "  cases-macros  the cases on the macro models"
	@echo "  model-test  only the Python model unit tests"
	@echo "  unit-tests  only the unit testbenches ($(UNIT_TESTS))"
	@echo "  check       fail when a file under rtl/ is missing from $(FILELIST)"
	@echo "  clean       remove $(BUILD)"
	@echo "  formal      SymbiYosys proofs (dv/formal/*/formal.mk)"
	@echo "  synth       synthesis and timing (syn/synth.mk)"
	@echo "  measure     target measurements, outside CI (dv/measure/measure.mk)"
	@echo "  mutants     the planted faults of dv/mutants/mutants.tsv against their tests"
	@echo "  coverage    line, branch and cover-point coverage (dv/coverage)"
	@echo "  pnr         layout in the OpenROAD flow, BLOCK=<unit> for one unit (syn/pnr), outside CI"
	@echo "  gls         gate-level simulation of the synthesized netlist (dv/gls), outside CI"
	@echo "  gls-routed  unit testbench on one routed block, BLOCK=<unit> PNR_BUILD=<folder>, outside CI"
	@echo "  soak        random scenes against the model, SOAK_SEEDS=<n> SOAK_SEED=<name> SOAK_MALFORMED=1, outside CI"
	@echo "Variables: BUILD=$(BUILD) JOBS=$(JOBS) TRACE=1 (FST waves, run with +trace)"
	@echo "  KEEP_OBJECTS=1 keeps the object files of Verilator builds"

# File list
check:
	@status=0; \
	first=$$(echo $(RTL_FILES) | cut -d' ' -f1); \
	if [ "$$first" != "rtl/common/apv_pkg.sv" ]; then \
	  echo "check: $(FILELIST) must list rtl/common/apv_pkg.sv first"; status=1; \
	fi; \
	for file in $$(find rtl -name '*.sv' | sort); do \
	  if ! echo " $(RTL_FILES) " | grep -q " $$file "; then \
	    echo "check: $$file is missing from $(FILELIST)"; status=1; \
	  fi; \
	done; \
	for file in $(RTL_FILES); do \
	  if [ ! -f $$file ]; then echo "check: $(FILELIST) lists $$file, which does not exist"; status=1; fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "check: $(FILELIST) lists all $(words $(RTL_FILES)) files under rtl/"; fi; \
	exit $$status

# Lint
lint: check lint-verilator lint-slang

lint-verilator:
	@echo "lint: verilator -Wall, top $(TOP)"
	$(VERILATOR) $(VERILATOR_LINT_FLAGS) -f $(FILELIST)
	@echo "lint: verilator clean"

lint-slang:
	@echo "lint: slang, top $(TOP)"
	$(SLANG) $(SLANG_FLAGS) -f $(FILELIST)
	@echo "lint: slang clean"

# Elaboration checks
elab:
	@mkdir -p $(ELAB_DIR)
	@echo "elab: yosys read_slang, top $(TOP), full size"
	@TMPDIR=/tmp $(YOSYS) -q -l $(ELAB_DIR)/yosys.log -p " \
	  read_slang -D SYNTHESIS --best-effort-hierarchy --top $(TOP) -f $(FILELIST); \
	  hierarchy -check -top $(TOP); \
	  proc; \
	  tee -o $(ELAB_DIR)/latches.txt select -list t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  tcl dv/lint/apv_unit_paths.tcl $(ELAB_DIR) dv/lint/unit_output_exceptions.txt; \
	  flatten; \
	  check -assert; \
	  write_rtlil $(ELAB_DIR)/$(TOP).il; \
	  stat -top $(TOP)" \
	  || { echo "elab: FAILED, see $(ELAB_DIR)/yosys.log"; grep -E "Warning|ERROR|Latch" $(ELAB_DIR)/yosys.log | head -40; exit 1; }
	@if grep -q "Warning:" $(ELAB_DIR)/yosys.log; then \
	  echo "elab: FAILED, Yosys warnings:"; grep -A2 "Warning:" $(ELAB_DIR)/yosys.log | head -60; exit 1; \
	fi
	@# read_slang ties a variable that nothing assigns to x through a $$buf cell, so check misses it
	@awk '/^  cell \$$buf/ { cell = 1; source = "" } \
	  cell && /connect \\A/ { source = $$0 } \
	  cell && /connect \\Y/ { target = $$3 " " $$4 } \
	  cell && /^  end/ { if (source ~ /[0-9]+\x27[01xz]*x/) print "elab: undriven " target; cell = 0 }' \
	  $(ELAB_DIR)/$(TOP).il > $(ELAB_DIR)/undriven.txt
	@if [ -s $(ELAB_DIR)/undriven.txt ]; then \
	  echo "elab: FAILED, nets with no driver:"; head -40 $(ELAB_DIR)/undriven.txt; exit 1; \
	fi
	@echo "elab: no latch, no combinational loop, no undriven or multiply driven net"
	@echo "elab: no unit output depends on a unit input in the same cycle ($(ELAB_DIR)/unit_paths.txt)"
	@echo "elab: every hardened block output leaves from a flop or a listed exception ($(ELAB_DIR)/unit_outputs.txt)"

# Testbench binary
sim: $(SIM_BIN)

$(SIM_BIN): $(FILELIST) $(RTL_FILES) $(TB_FILES) $(TB_CLASSES) Makefile
	@mkdir -p $(SIM_DIR)
	@echo "sim: verilator build of $(TB_TOP)"
	$(VERILATOR) $(SIM_FLAGS) -f $(FILELIST) $(TB_FILES)
	+$(call build_model,$(SIM_DIR),$(TB_TOP))

sim-macros: $(MACRO_SIM_BIN)

$(MACRO_SIM_BIN): $(FILELIST) $(RTL_FILES) $(SRAM_MODELS) $(TB_FILES) $(TB_CLASSES) Makefile
	@test -n "$(SRAM_MODELS)" || { echo "sim-macros: no macro models in dv/sram"; exit 1; }
	@mkdir -p $(MACRO_SIM_DIR)
	@echo "sim-macros: verilator build of $(TB_TOP) on the SRAM macro models"
	$(VERILATOR) $(filter-out -Mdir $(SIM_DIR),$(SIM_FLAGS)) -Mdir $(MACRO_SIM_DIR) \
	  -DAPV_SRAM_MACROS $(SRAM_MODELS) -f $(FILELIST) $(TB_FILES)
	+$(call build_model,$(MACRO_SIM_DIR),$(TB_TOP))

# Tests, as separate targets so that make -j runs them side by side
test: model-test unit-tests cases cases-macros

model-test:
	@echo "model-test: pytest dv/model"
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model

# Units run in parallel, and each unit's output is printed whole when it ends
unit-tests:
	@echo "unit-tests: $(UNIT_TESTS)"
	+@$(MODEL_MAKE) -k --output-sync=target $(UNIT_TESTS) \
	  && echo "unit-tests: all passed" || { echo "unit-tests: FAILED"; exit 1; }

# Both builds take the scenes and expected records from one folder of case inputs
cases: sim
	@echo "cases: behavioural RAM models"
	$(PYTHON) dv/run_tests.py --build $(BUILD) --inputs $(CASE_INPUTS) --label cases \
	  --jobs $(JOBS) $(CASES)

cases-macros: sim-macros
	@echo "cases-macros: SRAM macro models"
	$(PYTHON) dv/run_tests.py --build $(MACRO_BUILD) --inputs $(CASE_INPUTS) --label cases-macros \
	  --jobs $(JOBS) $(CASES)

clean:
	rm -rf $(BUILD)

include $(UNIT_MAKEFILES)

# Formal proofs, make formal
include $(sort $(wildcard dv/formal/*/formal.mk))

.PHONY: formal
formal: formal-assign

# Synthesis and timing, make synth
include syn/synth.mk

# Target measurements, outside CI
-include dv/measure/measure.mk

# Mutant testing, make mutants
-include dv/mutants/mutants.mk

# Code coverage, make coverage
-include dv/coverage/coverage.mk

# Gate-level simulation, outside CI
-include dv/gls/gls.mk

# Layout in the OpenROAD flow, outside CI
-include syn/pnr/pnr.mk

# Random scene soak, outside CI
-include dv/soak/soak.mk
