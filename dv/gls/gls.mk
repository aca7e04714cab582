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
GLS_CXX_OPT ?= -O0
IVERILOG ?= iverilog
VVP ?= vvp

GLS_COMB_CELLS = $(foreach file,$(GLS_CELLS),$(if $(findstring _SEQ_,$(file))$(findstring empty,$(file)),,$(file)))
GLS_FLAT_DIR := $(GLS_DIR)/flat
GLS_FLAT := $(GLS_FLAT_DIR)/$(TOP)_flat.v
GLS_MACRO_MODELS = $(filter-out dv/sram/apv_%,$(SRAM_MODELS))

# Compile the model's C++ unoptimized. At Verilator's -Os, g++ spent about an hour on the
# flattened netlist with two jobs, against seven minutes at -O0, for runs about nine times slower.
GLS_VERILATOR_FLAGS := --binary --timing --assert \
	--x-assign unique --x-initial unique --timescale 1ns/1ps \
	-Wno-fatal -Wno-lint -Wno-style \
	--top-module $(TB_TOP) -Idv/tb \
	--build-jobs $(JOBS) -MAKEFLAGS OPT_FAST=$(GLS_CXX_OPT) -Mdir $(GLS_SIM_DIR) -o V$(TB_TOP)

.PHONY: gls gls-sim gls-cases gls-reset gls-netlist

# Make the netlist once, so that a failed synthesis is not run again for the reset check
gls:
	@$(MAKE) --no-print-directory gls-netlist || { echo "gls: FAILED, no netlist to simulate"; exit 1; }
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

# Copy the combinational cell models without their specify blocks, which Yosys does not parse
define gls_copy_cells
	@mkdir -p $(1)
	@echo "$(2): copy the combinational cell models without their specify blocks into $(1)"
	@for file in $(GLS_COMB_CELLS); do \
	  sed '/^\s*specify/,/^\s*endspecify/d' $$file > $(1)/$$(basename $$file) || exit 1; \
	done
endef

# Flatten the cells into gates, since Verilator elaborates 340,000 cell instances far too slowly
$(GLS_FLAT): $(GLS_NETLIST) $(SRAM_MODELS) dv/gls/apv_gls_dff.v dv/gls/apv_gls_flatten.tcl dv/gls/gls.mk
	$(call gls_copy_cells,$(GLS_FLAT_DIR)/cells,gls)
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

# Gate-level simulation of one routed block with its own unit testbench, outside CI

PNR_BUILD ?= $(BUILD)
GLS_ROUTED_BLOCKS := apv_assign apv_regs apv_detect apv_fit apv_pstore apv_tracks
GLS_ROUTED_DIR = $(BUILD)/gls-routed/$(BLOCK)
GLS_ROUTED_NETLIST = $(abspath $(PNR_BUILD))/pnr/results/asap7/apv_top_$(BLOCK)/base/6_final.v
GLS_ROUTED_FLAT = $(GLS_ROUTED_DIR)/flat/$(BLOCK)_flat.v
GLS_ROUTED_TB = $(GLS_ROUTED_TB_$(BLOCK))
GLS_ROUTED_BIN = $(GLS_ROUTED_DIR)/sim/V$(GLS_ROUTED_TB)
GLS_ROUTED_PKGS = $(filter %_pkg.sv,$(GLS_ROUTED_SOURCES_$(BLOCK)))
GLS_ROUTED_RTL = $(filter-out %_pkg.sv,$(filter rtl/%,$(GLS_ROUTED_SOURCES_$(BLOCK))))
GLS_ROUTED_RTL_TOP = $(filter %/$(BLOCK).sv,$(GLS_ROUTED_RTL))
GLS_ROUTED_SHADOW = $(GLS_ROUTED_DIR)/shadow/$(BLOCK)_shadow.sv
GLS_ROUTED_TB_SOURCE = $(filter %/$(GLS_ROUTED_TB).sv,$(GLS_ROUTED_SOURCES_$(BLOCK)))
GLS_ROUTED_TB_COPY = $(GLS_ROUTED_DIR)/shadow/$(GLS_ROUTED_TB).sv
GLS_ROUTED_TIMEOUT ?= 7200
GLS_ROUTED_PASS = $(or $(GLS_ROUTED_PASS_$(BLOCK)),PASS $(GLS_ROUTED_TB))

# Each block names its unit testbench, the sources of that testbench's build without the block's
# RTL, the block parameters that the testbench sets, which the netlist must accept, the testbench
# parameters at the sizes the layout synthesizes, and its runs as mode:seed with each mode's
# plusargs
GLS_ROUTED_TB_apv_assign := apv_assign_tb
GLS_ROUTED_SOURCES_apv_assign := $(ASSIGN_TB_FILES)
GLS_ROUTED_PARAMS_apv_assign := MAX_TRACKS MAX_PARTICLES TRACKS_PER_WORD
GLS_ROUTED_TB_PARAMS_apv_assign := -GMAX_TRACKS=8192 -GMAX_PARTICLES=8192 -GTRACKS_PER_WORD=32 \
	-GSCENARIOS=8 -GORDERS=2
GLS_ROUTED_RUNS_apv_assign := full:1 full:2 full:3
GLS_ROUTED_ARGS_apv_assign_full :=

GLS_ROUTED_TB_apv_regs := apv_regs_tb
GLS_ROUTED_SOURCES_apv_regs := $(REGS_TB_FILES)
GLS_ROUTED_PARAMS_apv_regs := MAX_WIDTH MAX_HEIGHT
GLS_ROUTED_TB_PARAMS_apv_regs := -GMAX_WIDTH=1280 -GMAX_HEIGHT=1024
GLS_ROUTED_RUNS_apv_regs := $(REGS_SEEDS)
GLS_ROUTED_ARGS_apv_regs_steady_host := +profile=steady_host
GLS_ROUTED_ARGS_apv_regs_slow_host := +profile=slow_host
GLS_ROUTED_ARGS_apv_regs_event_storm := +profile=event_storm

# The detection testbench drives the RTL of apv_ingest into the netlist of apv_detect. Each run is
# one case of the unit cases, written by the same script as for the RTL, on one seed.
GLS_ROUTED_TB_apv_detect := tb_detect
GLS_ROUTED_SOURCES_apv_detect := $(DETECT_UNIT_RTL) $(DETECT_UNIT_DIR)/tb_detect.sv
GLS_ROUTED_PARAMS_apv_detect := MAX_WIDTH
GLS_ROUTED_TB_PARAMS_apv_detect :=
GLS_ROUTED_PASS_apv_detect := tb_detect: PASS
GLS_DETECT_CASES ?= random_rows dense_particles wall_glare ref_guard back_to_back stalls checker reset \
	random_mix_a random_mix_b random_mix_c width_change saturation full_width malformed stop_order \
	extreme_factors row_start row_start_gaps edge_ties flat_noise black_breaks no_room \
	wall_glare_stall ref_guard_stall checker_stall malformed_stall stop_order_stall
GLS_ROUTED_PREP_apv_detect = $(PYTHON) -B $(DETECT_UNIT_DIR)/detect_cases.py --out $(GLS_ROUTED_DIR)/cases \
	$(GLS_DETECT_CASES)
GLS_ROUTED_RUNS_apv_detect = $(addsuffix :11,$(GLS_DETECT_CASES))
$(foreach case,$(GLS_DETECT_CASES),$(eval GLS_ROUTED_ARGS_apv_detect_$(case) = \
	+stim=$$(GLS_ROUTED_DIR)/cases/$(case).stim +expect=$$(GLS_ROUTED_DIR)/cases/$(case).exp))

GLS_ROUTED_TB_apv_fit := apv_fit_tb
GLS_ROUTED_SOURCES_apv_fit := $(FIT_UNIT_RTL) $(FIT_UNIT_DIR)/apv_fit_tb.sv
GLS_ROUTED_PARAMS_apv_fit := MAX_PARTICLES
GLS_ROUTED_TB_PARAMS_apv_fit := -GMAX_PARTICLES=8192
GLS_ROUTED_PREP_apv_fit = $(PYTHON) $(FIT_UNIT_DIR)/fit_model.py --out $(GLS_ROUTED_DIR)/vectors \
	--max-particles 8192
GLS_ROUTED_RUNS_apv_fit := $(addprefix unit:,$(FIT_UNIT_SEEDS))
GLS_ROUTED_ARGS_apv_fit_unit = +case_dir=$(GLS_ROUTED_DIR)/vectors

GLS_ROUTED_TB_apv_pstore := apv_pstore_tb
GLS_ROUTED_SOURCES_apv_pstore := $(PSTORE_TB_FILES)
GLS_ROUTED_PARAMS_apv_pstore := MAX_WIDTH MAX_HEIGHT MAX_PARTICLES PORTS
GLS_ROUTED_TB_PARAMS_apv_pstore := $(PSTORE_PARAMS_full)
GLS_ROUTED_RUNS_apv_pstore := full:1 full:2 full:3
GLS_ROUTED_ARGS_apv_pstore_full :=

# The track table runs at its full size, so the modes that need more particles than track slots
# (full and gap) are left out. The host stall of the lost and stoplost modes leaves linking at most
# 23 frames behind at this size, short of the 32 that lose counts, and the RTL fails them the same
# way, so they are left out too. A reset run resets after 250 cycles per seed, as in the unit runs.
GLS_ROUTED_TB_apv_tracks := apv_tracks_tb
GLS_ROUTED_SOURCES_apv_tracks := $(TRACKS_UNIT_RTL) $(TRACKS_UNIT_DIR)/apv_tracks_tb.sv
GLS_ROUTED_PARAMS_apv_tracks := MAX_WIDTH MAX_TRACKS
GLS_ROUTED_TB_PARAMS_apv_tracks := -GMAX_TRACKS=8192 -GMAXP=2100 -GNF=44 -GW=1280 -GH=1024 \
	-GCYCLE_LIMIT=4000000
GLS_ROUTED_RUNS_apv_tracks := large:7 $(filter-out full:% gap:% lost:% stoplost:%,$(TRACKS_UNIT_RUNS))
GLS_ROUTED_ARGS_apv_tracks_large := +particles=2000 +frames=6
GLS_ROUTED_ARGS_apv_tracks_normal := +deadline=0
GLS_ROUTED_ARGS_apv_tracks_deadline := +deadline=1
GLS_ROUTED_ARGS_apv_tracks_reset = +deadline=0 +reset_at=$$(( $(2) * 250 ))
GLS_ROUTED_ARGS_apv_tracks_stop := +deadline=0 +stop=1
GLS_ROUTED_ARGS_apv_tracks_restart := +deadline=0 +stop=2
GLS_ROUTED_ARGS_apv_tracks_stopreset := +deadline=0 +stop=1 +stop_reset
GLS_ROUTED_ARGS_apv_tracks_stoplate := +deadline=1 +stop=1
GLS_ROUTED_ARGS_apv_tracks_restartlate := +deadline=1 +stop=2
GLS_ROUTED_ARGS_apv_tracks_stall := +deadline=1 +stall=12
GLS_ROUTED_ARGS_apv_tracks_giveup := +deadline=1 +giveup=1
GLS_ROUTED_ARGS_apv_tracks_stopstall := +deadline=1 +stop=1 +stall=12
GLS_ROUTED_ARGS_apv_tracks_age := +deadline=0 +age=1 +frames=4110 +cycle_limit=3000000
GLS_ROUTED_ARGS_apv_tracks_storewait := +deadline=1 +stall=38 +frames=44 +period=150 +store_wait=30
GLS_ROUTED_ARGS_apv_tracks_idlelag := +deadline=1 +idle_lag=2
GLS_ROUTED_ARGS_apv_tracks_idlestall := +deadline=1 +stall=12 +idle_lag=2
GLS_ROUTED_ARGS_apv_tracks_idlegiveup := +deadline=1 +giveup=1 +idle_lag=2
GLS_ROUTED_ARGS_apv_tracks_cleareob := +deadline=0 +clear_at_eob
GLS_ROUTED_ARGS_apv_tracks_readeob := +deadline=0 +read_after_eob

GLS_ROUTED_VERILATOR_FLAGS = --binary --timing --assert \
	--x-assign unique --x-initial unique --timescale 1ns/1ps \
	-Wno-fatal -Wno-lint -Wno-style -Wwarn-WIDTHEXPAND -Wwarn-WIDTHTRUNC \
	--top-module $(GLS_ROUTED_TB) $(GLS_ROUTED_TB_PARAMS_$(BLOCK)) \
	--build-jobs $(JOBS) -Mdir $(GLS_ROUTED_DIR)/sim -o V$(GLS_ROUTED_TB)

.PHONY: gls-routed gls-routed-netlist gls-routed-sim

gls-routed: gls-routed-sim
	$(GLS_ROUTED_PREP_$(BLOCK))
	@echo "gls-routed: $(BLOCK), runs $(GLS_ROUTED_RUNS_$(BLOCK))"
	@status=0; \
	$(foreach run,$(GLS_ROUTED_RUNS_$(BLOCK)),$(call gls_routed_run,$(firstword $(subst :, ,$(run))),$(lastword $(subst :, ,$(run))))) \
	if [ $$status -eq 0 ]; then echo "gls-routed: $(BLOCK) passed"; else echo "gls-routed: $(BLOCK) FAILED"; fi; \
	exit $$status

# Run the testbench once, $(1) the mode and $(2) the seed
gls_routed_run = \
	log=$(GLS_ROUTED_DIR)/$(1).$(2).log; \
	echo "gls-routed: $(GLS_ROUTED_TB) $(1) seed $(2), log $$log"; \
	start=$$(date +%s); \
	timeout $(GLS_ROUTED_TIMEOUT) $(GLS_ROUTED_BIN) +seed=$(2) $(GLS_ROUTED_ARGS_$(BLOCK)_$(1)) \
	  +verilator+rand+reset+2 +verilator+seed+$(2) > $$log 2>&1; \
	rc=$$?; \
	grep -E "^(tb_detect: )?(PASS|FAIL|ERROR)|^%Error|checks|summary" $$log | tail -n 6; \
	echo "gls-routed: $(1) seed $(2) took $$(( $$(date +%s) - start )) s"; \
	if [ $$rc -ne 0 ] || ! grep -q "^$(GLS_ROUTED_PASS)" $$log; then \
	  echo "gls-routed: $(1) seed $(2) FAILED, exit code $$rc"; status=1; \
	fi;

# A block without a testbench here or without a routed netlist fails
gls-routed-netlist:
	@test -n "$(GLS_ROUTED_TB)" || \
	  { echo "gls-routed: FAILED, BLOCK=$(BLOCK) is not one of $(GLS_ROUTED_BLOCKS)"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "gls-routed: FAILED, FLOW_HOME is not set, no cell models"; exit 1; }
	@test -n "$(findstring RVT,$(GLS_CELLS))" || \
	  { echo "gls-routed: FAILED, no RVT cell models in $(GLS_CELL_DIR)"; exit 1; }
	@test -f $(GLS_ROUTED_NETLIST) || \
	  { echo "gls-routed: FAILED, no routed netlist $(GLS_ROUTED_NETLIST)"; exit 1; }
	@echo "gls-routed: netlist $(GLS_ROUTED_NETLIST), \
	$$(grep '_ASAP7_75t_R ' $(GLS_ROUTED_NETLIST) | grep -cvE 'TAPCELL|FILLER|DECAP') cells, \
	$$(grep -cE '^ *fake(ram|regfile)' $(GLS_ROUTED_NETLIST)) macros"

gls-routed-sim: gls-routed-netlist
	@$(MAKE) --no-print-directory $(GLS_ROUTED_BIN)

# Flatten the cells into gates as for the whole netlist, then give the block module the
# parameters that the testbench sets, which the netlist no longer has
$(GLS_ROUTED_FLAT): $(GLS_ROUTED_NETLIST) $(SRAM_MODELS) dv/gls/apv_gls_dff.v dv/gls/apv_gls_flatten.tcl \
		dv/gls/gls.mk
	$(call gls_copy_cells,$(GLS_ROUTED_DIR)/cells,gls-routed)
	@echo "gls-routed: yosys, cells flattened into gates, log $(GLS_ROUTED_DIR)/flat/yosys.log"
	@mkdir -p $(GLS_ROUTED_DIR)/flat
	@start=$$(date +%s); \
	TMPDIR=/tmp GLS_TOP=$(BLOCK) GLS_NETLIST=$(GLS_ROUTED_NETLIST) GLS_OUT=$@.gates GLS_KEEP_NETS=1 \
	  GLS_CELLS="$(addprefix $(GLS_ROUTED_DIR)/cells/,$(notdir $(GLS_COMB_CELLS))) dv/gls/apv_gls_dff.v \
	  $(filter %empty.v,$(GLS_CELLS))" \
	  GLS_DEFINES="$$(grep -ho '_udp_def_[a-z0-9_]*' $(GLS_COMB_CELLS) | sort -u | tr '\n' ' ')" \
	  GLS_MACROS="$(GLS_MACRO_MODELS)" \
	  $(YOSYS) -q -l $(GLS_ROUTED_DIR)/flat/yosys.log -c dv/gls/apv_gls_flatten.tcl \
	  || { echo "gls-routed: FAILED in yosys, see $(GLS_ROUTED_DIR)/flat/yosys.log"; exit 1; }; \
	echo "gls-routed: yosys took $$(( $$(date +%s) - start )) s"
	@grep -E '^ +[0-9]+ +(\$$|fake)' $@.gates.stat | sed 's/^ */gls-routed:   /'
	@awk -v block=$(BLOCK) -v params="$(GLS_ROUTED_PARAMS_$(BLOCK))" \
	  'BEGIN { count = split(params, names, " ") } \
	  { print } \
	  !done && $$1 == "module" && index($$2, block) == 1 { header = 1 } \
	  header && /\);/ { for (i = 1; i <= count; i++) print "  parameter " names[i] " = 0;"; header = 0; done = 1 }' \
	  $@.gates > $@
	@test $$(grep -c '^  parameter ' $@) -eq $(words $(GLS_ROUTED_PARAMS_$(BLOCK))) || \
	  { echo "gls-routed: FAILED, could not add the parameters to module $(BLOCK)"; rm -f $@; exit 1; }

# Some unit testbenches read signals inside the block, which the netlist no longer has. The
# testbench copy reads them from an RTL shadow of the block that sees the same inputs.
$(GLS_ROUTED_TB_COPY): $(GLS_ROUTED_FLAT) $(GLS_ROUTED_SOURCES_$(BLOCK)) dv/gls/apv_gls_shadow.py dv/gls/gls.mk
	@mkdir -p $(dir $@)
	@test -n "$(GLS_ROUTED_TB_SOURCE)" -a -n "$(GLS_ROUTED_RTL_TOP)" || \
	  { echo "gls-routed: FAILED, no testbench or RTL of $(BLOCK) in its unit build"; exit 1; }
	@sed 's/^module $(BLOCK)\b/module $(BLOCK)_shadow/' $(GLS_ROUTED_RTL_TOP) > $(GLS_ROUTED_SHADOW)
	@test $$(grep -c '^module $(BLOCK)_shadow\b' $(GLS_ROUTED_SHADOW)) -eq 1 || \
	  { echo "gls-routed: FAILED, module $(BLOCK) not found in $(GLS_ROUTED_RTL_TOP)"; exit 1; }
	@$(PYTHON) dv/gls/apv_gls_shadow.py --tb $(GLS_ROUTED_TB_SOURCE) --module $(BLOCK) \
	  --shadow $(BLOCK)_shadow --netlist $(GLS_ROUTED_FLAT) --out $@

$(GLS_ROUTED_BIN): $(GLS_ROUTED_FLAT) $(GLS_ROUTED_TB_COPY) $(SRAM_MODELS) $(GLS_ROUTED_SOURCES_$(BLOCK)) \
		dv/gls/gls.mk
	@mkdir -p $(GLS_ROUTED_DIR)/sim
	@echo "gls-routed: verilator build of $(GLS_ROUTED_TB) on the flattened netlist, log $(GLS_ROUTED_DIR)/sim/build.log"
	@start=$$(date +%s); \
	$(VERILATOR) $(GLS_ROUTED_VERILATOR_FLAGS) $(SRAM_MODELS) $(GLS_ROUTED_PKGS) \
	  $(filter-out $(GLS_ROUTED_RTL_TOP),$(GLS_ROUTED_RTL)) $(GLS_ROUTED_SHADOW) $(GLS_ROUTED_FLAT) \
	  $(filter-out $(GLS_ROUTED_TB_SOURCE),$(GLS_ROUTED_TB_FILES)) $(GLS_ROUTED_TB_COPY) \
	  > $(GLS_ROUTED_DIR)/sim/build.log 2>&1 \
	  || { echo "gls-routed: FAILED, verilator build"; grep -E "%Error" $(GLS_ROUTED_DIR)/sim/build.log | head -20; \
	       rm -f $@; exit 1; }; \
	echo "gls-routed: verilator build took $$(( $$(date +%s) - start )) s"
	@# A port of the netlist narrower or wider than the testbench signal means another configuration
	@if grep -E "%Warning-WIDTH.*(Input|Output|Inout) port connection" $(GLS_ROUTED_DIR)/sim/build.log; then \
	  echo "gls-routed: FAILED, the netlist ports differ in width from the testbench"; rm -f $@; exit 1; \
	fi
