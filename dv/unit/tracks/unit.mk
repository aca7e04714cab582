# Track unit test

TRACKS_UNIT_DIR := dv/unit/tracks
TRACKS_UNIT_BUILD := $(BUILD)/unit/tracks
TRACKS_UNIT_RTL := \
	rtl/common/apv_pkg.sv \
	rtl/common/apv_fifo.sv \
	rtl/common/apv_ram_sp.sv \
	rtl/tracks/apv_tracks_pkg.sv \
	rtl/tracks/apv_tracks_out.sv \
	rtl/tracks/apv_tracks_table.sv \
	rtl/tracks/apv_tracks_claim.sv \
	rtl/tracks/apv_tracks_sweep.sv \
	rtl/tracks/apv_tracks_walk.sv \
	rtl/tracks/apv_tracks_rob.sv \
	rtl/tracks/apv_tracks_commit.sv \
	rtl/tracks/apv_tracks_seq.sv \
	rtl/tracks/apv_tracks.sv
TRACKS_UNIT_SIM_FLAGS := --binary --timing --assert \
	--x-assign unique --x-initial unique --timescale 1ns/1ps \
	-Wno-fatal -Wno-lint -Wno-style --build-jobs $(JOBS)
TRACKS_UNIT_SEEDS := 1 2 3 4 5 6
TRACKS_UNIT_DEADLINE_SEEDS := 11 12 13 1001 1096 1154
TRACKS_UNIT_RESET_SEEDS := 21 22 23
TRACKS_UNIT_STOP_SEEDS := 31 32 33
TRACKS_UNIT_RESTART_SEEDS := 34 35
TRACKS_UNIT_STOP_LATE_SEEDS := 41 42 43
TRACKS_UNIT_RESTART_LATE_SEEDS := 44 45 46 47
TRACKS_UNIT_STALL_SEEDS := 51 52 54 55
TRACKS_UNIT_STALL_FRAMES := 12
TRACKS_UNIT_LARGE := -GMAX_TRACKS=4096 -GMAXP=2100 -GNF=6 -GW=640 -GH=512 -GCYCLE_LIMIT=2000000

.PHONY: unit-tracks unit-tracks-small unit-tracks-large

unit-tracks: unit-tracks-small unit-tracks-large

unit-tracks-small:
	@mkdir -p $(TRACKS_UNIT_BUILD)
	@echo "unit-tracks: building apv_tracks_tb"
	$(VERILATOR) $(TRACKS_UNIT_SIM_FLAGS) --top-module apv_tracks_tb -Mdir $(TRACKS_UNIT_BUILD)/obj \
	  -o Vapv_tracks_tb $(TRACKS_UNIT_RTL) $(TRACKS_UNIT_DIR)/apv_tracks_tb.sv \
	  > $(TRACKS_UNIT_BUILD)/build.log 2>&1 || { tail -n 30 $(TRACKS_UNIT_BUILD)/build.log; exit 1; }
	@status=0; \
	for run in $(addprefix normal:,$(TRACKS_UNIT_SEEDS)) $(addprefix deadline:,$(TRACKS_UNIT_DEADLINE_SEEDS)) \
	    $(addprefix reset:,$(TRACKS_UNIT_RESET_SEEDS)) $(addprefix stop:,$(TRACKS_UNIT_STOP_SEEDS)) \
	    $(addprefix restart:,$(TRACKS_UNIT_RESTART_SEEDS)) \
	    $(addprefix stoplate:,$(TRACKS_UNIT_STOP_LATE_SEEDS)) \
	    $(addprefix restartlate:,$(TRACKS_UNIT_RESTART_LATE_SEEDS)) \
	    $(addprefix stall:,$(TRACKS_UNIT_STALL_SEEDS)); do \
	  mode=$${run%%:*}; seed=$${run##*:}; late=0; reset=0; stop=0; stall=0; \
	  [ $$mode = deadline ] && late=1; [ $$mode = reset ] && reset=$$((seed * 250)); \
	  [ $$mode = stop ] && stop=1; [ $$mode = restart ] && stop=2; \
	  [ $$mode = stoplate ] && late=1 && stop=1; \
	  [ $$mode = restartlate ] && late=1 && stop=2; \
	  [ $$mode = stall ] && late=1 && stall=$(TRACKS_UNIT_STALL_FRAMES); \
	  echo "unit-tracks: apv_tracks_tb $$mode seed $$seed"; \
	  $(TRACKS_UNIT_BUILD)/obj/Vapv_tracks_tb +seed=$$seed +deadline=$$late +reset_at=$$reset +stop=$$stop +stall=$$stall \
	    +verilator+rand+reset+2 +verilator+seed+$$seed > $(TRACKS_UNIT_BUILD)/$$mode.$$seed.log 2>&1; \
	  rc=$$?; \
	  grep -E "^(reset|summary|phase|stops|stall|PASS|FAIL|ERROR)" $(TRACKS_UNIT_BUILD)/$$mode.$$seed.log | head -n 8; \
	  if [ $$rc -ne 0 ] || ! grep -q "^PASS apv_tracks_tb" $(TRACKS_UNIT_BUILD)/$$mode.$$seed.log; then \
	    echo "unit-tracks: $$mode seed $$seed FAILED"; status=1; \
	  fi; \
	done; \
	exit $$status

unit-tracks-large:
	@mkdir -p $(TRACKS_UNIT_BUILD)
	@echo "unit-tracks: building apv_tracks_tb at 640x512 with 4096 tracks"
	$(VERILATOR) $(TRACKS_UNIT_SIM_FLAGS) --top-module apv_tracks_tb $(TRACKS_UNIT_LARGE) \
	  -Mdir $(TRACKS_UNIT_BUILD)/large -o Vapv_tracks_tb $(TRACKS_UNIT_RTL) \
	  $(TRACKS_UNIT_DIR)/apv_tracks_tb.sv > $(TRACKS_UNIT_BUILD)/build_large.log 2>&1 \
	  || { tail -n 30 $(TRACKS_UNIT_BUILD)/build_large.log; exit 1; }
	@echo "unit-tracks: apv_tracks_tb large seed 7, 2000 particles a frame"
	@$(TRACKS_UNIT_BUILD)/large/Vapv_tracks_tb +seed=7 +particles=2000 \
	  +verilator+rand+reset+2 +verilator+seed+7 > $(TRACKS_UNIT_BUILD)/large.7.log 2>&1; \
	rc=$$?; \
	grep -E "^(summary|phase|PASS|FAIL|ERROR)" $(TRACKS_UNIT_BUILD)/large.7.log | head -n 8; \
	if [ $$rc -ne 0 ] || ! grep -q "^PASS apv_tracks_tb" $(TRACKS_UNIT_BUILD)/large.7.log; then \
	  echo "unit-tracks: large seed 7 FAILED"; exit 1; \
	fi
