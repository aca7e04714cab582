# Track unit test

TRACKS_UNIT_DIR := dv/unit/tracks
TRACKS_UNIT_BUILD := $(BUILD)/unit/tracks
TRACKS_UNIT_RTL := \
	rtl/common/apv_pkg.sv \
	rtl/common/apv_ram_pkg.sv \
	rtl/common/apv_fifo.sv \
	rtl/common/apv_ram_sp.sv \
	rtl/common/apv_ram_1r1w.sv \
	rtl/tracks/apv_tracks_pkg.sv \
	rtl/tracks/apv_tracks_out.sv \
	rtl/tracks/apv_tracks_table.sv \
	rtl/tracks/apv_tracks_scan.sv \
	rtl/tracks/apv_tracks_claim.sv \
	rtl/tracks/apv_tracks_sweep.sv \
	rtl/tracks/apv_tracks_walk.sv \
	rtl/tracks/apv_tracks_update.sv \
	rtl/tracks/apv_tracks_batch.sv \
	rtl/tracks/apv_tracks_seq.sv \
	rtl/tracks/apv_tracks.sv \
	rtl/regs/apv_regs.sv
TRACKS_UNIT_SIM_FLAGS := $(UNIT_BINARY) --assert \
	--x-assign unique --x-initial unique --timescale 1ns/1ps \
	-Wno-fatal -Wno-lint -Wno-style

# Each run is mode:seed. Modes: normal, full (more particles than track slots), gap (gap 1 to 3
# near a full table), deadline (late cuts), reset, stop, restart, stopreset (a reset after run
# ends that the next pass does not have), stoplate, restartlate, stall (skipped linkings), lost
# (a stall that holds linking long enough to lose frame counts), giveup
# (linkings whose frame k+1 is reopened before their update pass), stopstall (skipped first frames
# of a run), stoplost (a stall across a stop that loses frame counts), age (still particles tracked
# past the largest age), storewait (a long stall with store answers held back), idlelag, idlestall
# and idlegiveup (the deadline, stall and giveup runs with a search idle that rises two cycles
# after the last job has finished), and cleareob and readeob (STAT_CLEAR written to a register
# block on the outputs in the cycle after every EOB push, or LINK_CYCLES read from it in the
# second cycle after). A run listed as tracks_<mode>_<seed> in the known failures file is reported but does
# not fail the target.
TRACKS_UNIT_RUNS := normal:1 normal:2 normal:3 normal:4 full:5 full:6 gap:7 gap:8 gap:9 \
	deadline:11 deadline:12 deadline:13 deadline:1001 deadline:1096 deadline:1154 \
	reset:21 reset:22 reset:23 stop:31 stop:32 stop:33 restart:34 restart:35 \
	stopreset:36 stopreset:37 \
	stoplate:41 stoplate:42 stoplate:43 restartlate:44 restartlate:45 restartlate:46 \
	stall:51 stall:52 stall:54 stall:55 lost:61 lost:62 lost:64 giveup:71 giveup:72 giveup:78 \
	giveup:86 stopstall:81 stopstall:84 stoplost:92 age:95 storewait:62 storewait:64 \
	idlelag:11 idlelag:12 idlestall:51 idlestall:52 idlegiveup:71 idlegiveup:72 \
	cleareob:1 cleareob:2 readeob:1 readeob:2
TRACKS_UNIT_KNOWN := dv/tests/known_failures.txt
TRACKS_UNIT_LARGE := -GMAX_TRACKS=4096 -GMAXP=2100 -GNF=6 -GW=640 -GH=512 -GCYCLE_LIMIT=2000000

.PHONY: unit-tracks unit-tracks-small unit-tracks-large

unit-tracks: unit-tracks-small unit-tracks-large

unit-tracks-small:
	@mkdir -p $(TRACKS_UNIT_BUILD)
	@echo "unit-tracks: building apv_tracks_tb"
	$(VERILATOR) $(TRACKS_UNIT_SIM_FLAGS) --top-module apv_tracks_tb -Mdir $(TRACKS_UNIT_BUILD)/obj \
	  -o Vapv_tracks_tb $(TRACKS_UNIT_RTL) $(TRACKS_UNIT_DIR)/apv_tracks_tb.sv \
	  > $(TRACKS_UNIT_BUILD)/build.log 2>&1 || { tail -n 30 $(TRACKS_UNIT_BUILD)/build.log; exit 1; }
	+@$(call build_model,$(TRACKS_UNIT_BUILD)/obj,apv_tracks_tb,$(UNIT_BUILD)) >> $(TRACKS_UNIT_BUILD)/build.log 2>&1 \
	  || { tail -n 30 $(TRACKS_UNIT_BUILD)/build.log; exit 1; }
	@status=0; \
	for run in $(TRACKS_UNIT_RUNS); do \
	  mode=$${run%%:*}; seed=$${run##*:}; args="+deadline=0"; \
	  case $$mode in \
	    full) args="+particles=90 +expect_forced" ;; \
	    gap) args="+particles=72 +gap_low=1 +gap_high=3 +expect_forced" ;; \
	    deadline) args="+deadline=1" ;; \
	    reset) args="+reset_at=$$((seed * 250))" ;; \
	    stop) args="+stop=1" ;; \
	    restart) args="+stop=2" ;; \
	    stopreset) args="+stop=1 +stop_reset" ;; \
	    stoplate) args="+deadline=1 +stop=1" ;; \
	    restartlate) args="+deadline=1 +stop=2" ;; \
	    stall) args="+deadline=1 +stall=12" ;; \
	    lost) args="+deadline=1 +stall=38 +stall_from_halt +frames=90 +period=150" ;; \
	    giveup) args="+deadline=1 +giveup=1" ;; \
	    stopstall) args="+deadline=1 +stop=1 +stall=12" ;; \
	    stoplost) args="+deadline=1 +stop=1 +stall=38 +frames=44 +period=150" ;; \
	    age) args="+deadline=0 +age=1 +frames=4110 +cycle_limit=3000000" ;; \
	    storewait) args="+deadline=1 +stall=38 +frames=44 +period=150 +store_wait=30" ;; \
	    idlelag) args="+deadline=1 +idle_lag=2" ;; \
	    idlestall) args="+deadline=1 +stall=12 +idle_lag=2" ;; \
	    idlegiveup) args="+deadline=1 +giveup=1 +idle_lag=2" ;; \
	    cleareob) args="+deadline=0 +clear_at_eob" ;; \
	    readeob) args="+deadline=0 +read_after_eob" ;; \
	  esac; \
	  echo "unit-tracks: apv_tracks_tb $$mode seed $$seed"; \
	  $(TRACKS_UNIT_BUILD)/obj/Vapv_tracks_tb +seed=$$seed $$args \
	    +verilator+rand+reset+2 +verilator+seed+$$seed > $(TRACKS_UNIT_BUILD)/$$mode.$$seed.log 2>&1; \
	  rc=$$?; \
	  grep -E "^(reset|summary|searches|stops|stall|giveup|age|clears|reads|PASS|FAIL|ERROR)" $(TRACKS_UNIT_BUILD)/$$mode.$$seed.log | head -n 8; \
	  known=$$(grep -c "^tracks_$${mode}_$$seed " $(TRACKS_UNIT_KNOWN) 2>/dev/null); \
	  if [ $$rc -ne 0 ] || ! grep -q "^PASS apv_tracks_tb" $(TRACKS_UNIT_BUILD)/$$mode.$$seed.log; then \
	    if [ "$$known" = "1" ]; then \
	      echo "unit-tracks: $$mode seed $$seed failed, known failure, see $(TRACKS_UNIT_BUILD)/$$mode.$$seed.log"; \
	    else \
	      echo "unit-tracks: $$mode seed $$seed FAILED"; status=1; \
	    fi; \
	  elif [ "$$known" = "1" ]; then \
	    echo "unit-tracks: $$mode seed $$seed passed and is listed as a known failure, remove it"; \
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
	+@$(call build_model,$(TRACKS_UNIT_BUILD)/large,apv_tracks_tb,$(UNIT_BUILD)) >> $(TRACKS_UNIT_BUILD)/build_large.log 2>&1 \
	  || { tail -n 30 $(TRACKS_UNIT_BUILD)/build_large.log; exit 1; }
	@echo "unit-tracks: apv_tracks_tb large seed 7, 2000 particles a frame"
	@$(TRACKS_UNIT_BUILD)/large/Vapv_tracks_tb +seed=7 +particles=2000 +frames=6 \
	  +verilator+rand+reset+2 +verilator+seed+7 > $(TRACKS_UNIT_BUILD)/large.7.log 2>&1; \
	rc=$$?; \
	grep -E "^(summary|searches|PASS|FAIL|ERROR)" $(TRACKS_UNIT_BUILD)/large.7.log | head -n 8; \
	if [ $$rc -ne 0 ] || ! grep -q "^PASS apv_tracks_tb" $(TRACKS_UNIT_BUILD)/large.7.log; then \
	  echo "unit-tracks: large seed 7 FAILED"; exit 1; \
	fi
