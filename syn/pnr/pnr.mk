# Layout in the OpenROAD flow, block by block and then the top

PNR_DIR := $(abspath $(BUILD))/pnr
PNR_CORES ?= 4
PNR_ROUTE_CORES ?= $(PNR_CORES)
PNR_JOBS ?= 3
PNR_BLOCKS := apv_regs apv_ingest apv_detect apv_fit apv_pstore apv_search apv_assign apv_tracks
PNR_RESULTS := $(PNR_DIR)/results/asap7

# The longest runs start first: the search lane and its unit, then the other large blocks
PNR_ORDER := apv_search apv_pstore apv_tracks apv_detect apv_fit apv_ingest apv_assign apv_regs

# Blocks hardened inside a unit before the unit itself
PNR_PARTS_apv_detect :=
PNR_PARTS_apv_search := apv_search_lane

# Detailed route takes the most memory of any stage, so each detailed route, and the timing of
# the routed block after it, waits until its memory fits beside the routes already running
# (apv_route_slot.sh), within PNR_ROUTE_GB of the machine's memory. The figures below are the peak
# memory in GB that detailed route logged for each block on 4 to 6 threads (DRT-0267 and the
# flow's stage peaks), rounded up. A block without a figure, and any block larger than the budget,
# routes alone.
# Every other stage runs freely beside them and stays under 2.5 GB.
PNR_ROUTE_GB ?= 20
PNR_ROUTE_NEED_apv_regs := 3
PNR_ROUTE_NEED_apv_ingest := 4
PNR_ROUTE_NEED_apv_fit := 6
PNR_ROUTE_NEED_apv_assign := 6
PNR_ROUTE_NEED_apv_detect := 14
PNR_ROUTE_NEED_apv_search_lane := 16
PNR_ROUTE_NEED_apv_pstore := 16
PNR_ROUTE_NEED_apv_tracks := 21
PNR_ROUTE_NEED_CORNERS := 3
pnr_route_lock = bash $(abspath syn/pnr/apv_route_slot.sh) $(PNR_DIR)/route.ledger $(PNR_ROUTE_GB) \
	$(or $(2),$(PNR_ROUTE_NEED_$(1)),$(PNR_ROUTE_GB)) $(1)

# Run the flow's own Makefile without this Makefile's command-line variables, $(1) in front of it,
# on $(2) threads
pnr_flow = cd $(PNR_DIR) && $(1) env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory \
	-f $(FLOW_HOME)/Makefile WORK_HOME=$(PNR_DIR) NUM_CORES=$(or $(2),$(PNR_CORES))

# Time a finished layout at each corner
PNR_CORNERS = RUN_SCRIPT=$(abspath syn/pnr/apv_pnr_corners.tcl) RUN_LOG_NAME_STEM=apv_corners

# Lay out one block and write its abstract: $(1) config folder, $(2) design, $(3) nickname. The run
# goes to the end of global route, then waits for memory to route (pnr_route_lock).
define pnr_block
	@echo "pnr: $(2) on $(PNR_CORES) cores, logs in $(PNR_DIR)/logs/asap7/$(3)"
	$(call pnr_flow,) DESIGN_CONFIG=$(abspath $(1))/config.mk $(or $(PNR_STEP),grt)
	$(if $(PNR_STEP),,$(call pnr_flow,$(call pnr_route_lock,$(2)),$(PNR_ROUTE_CORES)) DESIGN_CONFIG=$(abspath $(1))/config.mk finish generate_abstract)
	$(if $(PNR_STEP),,$(call pnr_flow,$(call pnr_route_lock,$(2),$(PNR_ROUTE_NEED_CORNERS))) DESIGN_CONFIG=$(abspath $(1))/config.mk run $(PNR_CORNERS))
	@# The flow's BLOCKS rule looks for a typical view, and the slow one stands in for it at synthesis
	@results=$(PNR_RESULTS)/$(3)/base; \
	  if [ -f $$results/$(2)_WC.lib ]; then cp $$results/$(2)_WC.lib $$results/$(2)_typ.lib; fi

endef

.PHONY: pnr pnr-report pnr-gather $(addprefix pnr-unit-,$(PNR_BLOCKS))

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_DIR)
ifneq ($(BLOCK),)
	@test -f syn/pnr/$(BLOCK)/config.mk || { echo "pnr: no block $(BLOCK), pick one of $(PNR_BLOCKS)"; exit 1; }
	$(foreach part,$(PNR_PARTS_$(BLOCK)),$(call pnr_block,syn/pnr/$(BLOCK)/$(part),$(part),apv_top_$(BLOCK)_$(part)))
ifeq ($(PNR_STEP),)
	$(call pnr_block,syn/pnr/$(BLOCK),$(BLOCK),apv_top_$(BLOCK))
	$(PYTHON) syn/pnr/apv_pnr_report.py --work $(PNR_DIR) $(foreach part,$(PNR_PARTS_$(BLOCK)),apv_top_$(BLOCK)_$(part)) apv_top_$(BLOCK)
else ifeq ($(PNR_PARTS_$(BLOCK)),)
	$(call pnr_block,syn/pnr/$(BLOCK),$(BLOCK),apv_top_$(BLOCK))
	@echo "pnr: stopped at $(PNR_STEP), so no layout report"
else
	@# The unit reads the abstracts of its parts, which only a whole layout of each part writes
	@echo "pnr: stopped at $(PNR_STEP) of $(PNR_PARTS_$(BLOCK)), so $(BLOCK) and the layout report are not run"
endif
else
	@# Lay out every block that has no abstract yet, PNR_JOBS of them at once. A block that misses
	@# timing still serves as a macro, so only a missing abstract stops the top, and the report at the
	@# end fails on the miss.
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_ORDER)) || true
	@for block in $(PNR_BLOCKS); do \
	  test -f $(PNR_RESULTS)/apv_top_$$block/base/$$block.lef || { echo "pnr: no abstract of $$block"; exit 1; }; \
	done
	$(call pnr_block,syn/pnr,apv_top,apv_top)
	$(PYTHON) syn/pnr/apv_pnr_report.py --work $(PNR_DIR) $(PNR_REPORTED) apv_top
endif

# One unit with its parts, its output in a log file of its own
$(addprefix pnr-unit-,$(PNR_BLOCKS)): pnr-unit-%:
	@mkdir -p $(PNR_DIR)
	@if [ -f $(PNR_RESULTS)/apv_top_$*/base/$*.lef ]; then \
	  echo "pnr: $* has an abstract, not laid out again"; \
	else \
	  echo "pnr: $* started, output in $(PNR_DIR)/$*.log"; \
	  if $(MAKE) --no-print-directory pnr BLOCK=$* > $(PNR_DIR)/$*.log 2>&1; then \
	    echo "pnr: $* passed"; \
	  else \
	    echo "pnr: $* failed, see $(PNR_DIR)/$*.log"; tail -n 5 $(PNR_DIR)/$*.log; exit 1; \
	  fi; \
	fi

PNR_REPORTED = $(foreach block,$(PNR_BLOCKS),$(foreach part,$(PNR_PARTS_$(block)),apv_top_$(block)_$(part)) apv_top_$(block))

pnr-report:
	$(PYTHON) syn/pnr/apv_pnr_report.py --work $(PNR_DIR) $(if $(BLOCK),$(foreach part,$(PNR_PARTS_$(BLOCK)),apv_top_$(BLOCK)_$(part)) apv_top_$(BLOCK),$(PNR_REPORTED) apv_top)

# Link the blocks of other build folders into this one, so that one report and the top see them all.
# A block found in several folders comes from the last one named, and a block laid out in this
# folder itself is never replaced.
pnr-gather:
	@test -n "$(PNR_FROM)" || { echo "pnr-gather: name the build folders in PNR_FROM"; exit 1; }
	@for from in $(abspath $(PNR_FROM)); do \
	  test -d $$from/pnr/logs/asap7 || { echo "pnr-gather: no layout in $$from"; exit 1; }; \
	  for block in $$(ls $$from/pnr/logs/asap7); do \
	    for kind in logs reports results objects; do \
	      target=$(PNR_DIR)/$$kind/asap7/$$block; \
	      if [ -e $$target ] && [ ! -L $$target ]; then echo "pnr-gather: $$block is laid out here, kept"; break; fi; \
	      mkdir -p $(PNR_DIR)/$$kind/asap7; rm -f $$target; \
	      if [ -d $$from/pnr/$$kind/asap7/$$block ]; then ln -s $$from/pnr/$$kind/asap7/$$block $$target; fi; \
	    done; \
	    test -L $(PNR_DIR)/logs/asap7/$$block && echo "pnr-gather: $$block from $$from"; \
	  done; \
	done; true
