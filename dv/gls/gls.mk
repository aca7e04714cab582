# Gate-level simulation of the synthesized netlist, outside CI

GLS_DIR := $(BUILD)/gls
GLS_NETLIST := $(BUILD)/synth/$(TOP).v
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS = $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(wildcard $(GLS_CELL_DIR)/empty.v)
GLS_SIM_DIR := $(GLS_DIR)/sim
GLS_SIM_BIN := $(GLS_SIM_DIR)/V$(TB_TOP)
GLS_RESET_TB := dv/gls/apv_gls_reset_tb.sv
GLS_RESET_VVP := $(GLS_DIR)/reset/apv_gls_reset.vvp
GLS_CASES ?= vortex_small reset_mid_frame
GLS_RESET_CYCLES ?= 200
GLS_IDLE_CYCLES ?= 50
GLS_TIMEOUT ?= 14400
IVERILOG ?= iverilog
VVP ?= vvp

GLS_COMB_CELLS = $(foreach file,$(GLS_CELLS),$(if $(findstring _SEQ_,$(file))$(findstring empty,$(file)),,$(file)))
GLS_FLAT_DIR := $(GLS_DIR)/flat
GLS_FLAT := $(GLS_FLAT_DIR)/$(TOP)_flat.v
GLS_MACRO_MODELS = $(filter-out dv/sram/apv_%,$(SRAM_MODELS))

GLS_VERILATOR_FLAGS := --binary --timing --assert \
	--x-assign unique --x-initial unique --timescale 1ns/1ps \
	-Wno-fatal -Wno-lint -Wno-style \
	--top-module $(TB_TOP) -Idv/tb \
	--build-jobs $(JOBS) -Mdir $(GLS_SIM_DIR) -o V$(TB_TOP)

.PHONY: gls gls-sim gls-cases gls-reset gls-netlist

gls:
	@status=0; \
	$(MAKE) --no-print-directory gls-cases || status=1; \
	$(MAKE) --no-print-directory gls-reset || status=1; \
	if [ $$status -eq 0 ]; then echo "gls: passed"; else echo "gls: FAILED"; fi; \
	exit $$status

# Run make synth when the netlist is missing
gls-netlist:
	@test -n "$(FLOW_HOME)" || { echo "gls: FLOW_HOME is not set, no cell models"; exit 1; }
	@test -n "$(findstring RVT,$(GLS_CELLS))" || { echo "gls: no RVT cell models in $(GLS_CELL_DIR)"; exit 1; }
	@if [ ! -f $(GLS_NETLIST) ]; then \
	  echo "gls: no netlist at $(GLS_NETLIST), running make synth"; \
	  $(MAKE) --no-print-directory synth || echo "gls: make synth failed, see $(BUILD)/synth"; \
	fi
	@test -f $(GLS_NETLIST) || { echo "gls: FAILED, make synth wrote no netlist $(GLS_NETLIST)"; exit 1; }
	@echo "gls: netlist $(GLS_NETLIST), $$(grep -c '_ASAP7_75t_R ' $(GLS_NETLIST)) cells, \
	$$(grep -cE '^  fake(ram|regfile)' $(GLS_NETLIST)) macros"

gls-sim: gls-netlist
	@$(MAKE) --no-print-directory $(GLS_SIM_BIN)

# Flatten the cells into gates, since Verilator elaborates 340,000 cell instances far too slowly
$(GLS_FLAT): $(GLS_NETLIST) $(SRAM_MODELS) dv/gls/apv_gls_dff.v dv/gls/apv_gls_flatten.tcl dv/gls/gls.mk
	@mkdir -p $(GLS_FLAT_DIR)/cells
	@echo "gls: copy the combinational cell models without their specify blocks into $(GLS_FLAT_DIR)/cells"
	@for file in $(GLS_COMB_CELLS); do \
	  sed '/^\s*specify/,/^\s*endspecify/d' $$file > $(GLS_FLAT_DIR)/cells/$$(basename $$file) || exit 1; \
	done
	@echo "gls: yosys, cells flattened into gates, log $(GLS_FLAT_DIR)/yosys.log"
	@start=$$(date +%s); \
	TMPDIR=/tmp GLS_TOP=$(TOP) GLS_NETLIST=$(GLS_NETLIST) GLS_OUT=$(GLS_FLAT) \
	  GLS_CELLS="$(addprefix $(GLS_FLAT_DIR)/cells/,$(notdir $(GLS_COMB_CELLS))) dv/gls/apv_gls_dff.v" \
	  GLS_DEFINES="$$(grep -ho '_udp_def_[a-z0-9_]*' $(GLS_COMB_CELLS) | sort -u | tr '\n' ' ')" \
	  GLS_MACROS="$(GLS_MACRO_MODELS)" \
	  $(YOSYS) -q -l $(GLS_FLAT_DIR)/yosys.log -c dv/gls/apv_gls_flatten.tcl \
	  || { echo "gls: FAILED in yosys, see $(GLS_FLAT_DIR)/yosys.log"; rm -f $(GLS_FLAT); exit 1; }; \
	echo "gls: yosys took $$(( $$(date +%s) - start )) s"
	@grep -E '^ +[0-9]+ +(\$$|fake)' $(GLS_FLAT).stat | sed 's/^ */gls:   /'

$(GLS_SIM_BIN): $(GLS_FLAT) $(SRAM_MODELS) $(TB_FILES) $(TB_CLASSES) dv/gls/gls.mk
	@mkdir -p $(GLS_SIM_DIR)
	@echo "gls: verilator build of $(TB_TOP) on the flattened netlist, log $(GLS_SIM_DIR)/build.log"
	@start=$$(date +%s); \
	$(VERILATOR) $(GLS_VERILATOR_FLAGS) $(SRAM_MODELS) $(GLS_FLAT) $(TB_FILES) \
	  > $(GLS_SIM_DIR)/build.log 2>&1 \
	  || { echo "gls: FAILED, verilator build"; grep -E "%Error" $(GLS_SIM_DIR)/build.log | head -20; \
	       rm -f $(GLS_SIM_BIN); exit 1; }; \
	echo "gls: verilator build took $$(( $$(date +%s) - start )) s"

# Run the chosen cases through the same runner and model as the RTL
gls-cases: gls-sim
	@echo "gls: cases $(GLS_CASES) on the netlist"
	@start=$$(date +%s); \
	$(PYTHON) dv/run_tests.py --build $(GLS_DIR) --jobs $(JOBS) --timeout $(GLS_TIMEOUT) $(GLS_CASES); \
	status=$$?; \
	echo "gls: cases took $$(( $$(date +%s) - start )) s"; \
	exit $$status

# Start the netlist from X in Icarus and check the control outputs through reset
gls-reset: gls-netlist
	@mkdir -p $(dir $(GLS_RESET_VVP))
	@echo "gls: icarus build of the reset testbench, log $(dir $(GLS_RESET_VVP))build.log"
	@start=$$(date +%s); \
	$(IVERILOG) -g2012 -s apv_gls_reset_tb -o $(GLS_RESET_VVP) $(GLS_RESET_TB) $(SRAM_MODELS) $(GLS_CELLS) \
	  $(GLS_NETLIST) > $(dir $(GLS_RESET_VVP))build.log 2>&1 \
	  || { echo "gls: FAILED, icarus build"; grep -v "sorry: ifnone" $(dir $(GLS_RESET_VVP))build.log | head -20; \
	       exit 1; }; \
	echo "gls: icarus build took $$(( $$(date +%s) - start )) s"
	@echo "gls: icarus run, $(GLS_RESET_CYCLES) cycles of reset, log $(dir $(GLS_RESET_VVP))run.log"
	@start=$$(date +%s); \
	$(VVP) -n $(GLS_RESET_VVP) +reset_cycles=$(GLS_RESET_CYCLES) +idle_cycles=$(GLS_IDLE_CYCLES) \
	  > $(dir $(GLS_RESET_VVP))run.log 2>&1; \
	status=$$?; \
	grep "^gls-reset:" $(dir $(GLS_RESET_VVP))run.log | head -24; \
	echo "gls: icarus run took $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ] || grep -qE "^(ERROR|FATAL)" $(dir $(GLS_RESET_VVP))run.log \
	  || ! grep -q "^PASS gls-reset" $(dir $(GLS_RESET_VVP))run.log; then \
	  grep -E "^FAIL|^ERROR|^FATAL" $(dir $(GLS_RESET_VVP))run.log | head -10; \
	  echo "gls: FAILED, reset from X"; exit 1; \
	fi; \
	grep "^PASS gls-reset" $(dir $(GLS_RESET_VVP))run.log
