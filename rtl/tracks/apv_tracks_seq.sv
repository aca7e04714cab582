// Link sequencer

module apv_tracks_seq
  import apv_pkg::*;
  import apv_tracks_pkg::*;
#(
    parameter int unsigned DRAIN_CYCLES = 8,
    parameter int unsigned HISTORY = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Slot descriptors from the store
    input slot_desc_t [ SLOTS-1:0] i_desc,
    input logic                    i_close_valid,
    input logic       [SLOT_W-1:0] i_close_slot,

    // End of an epoch
    input logic               i_stop_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // Only the history index bits name the last frame
    input logic [FRAME_W-1:0] i_stop_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               i_stop_empty,

    // Linking context and search control
    output link_ctx_t o_ctx,
    output logic      o_search_abort,
    input  logic      i_search_idle,

    // Claim table clear
    output logic               o_clear_valid,
    output logic [COUNT_W-1:0] o_clear_count,
    input  logic               i_clear_done,

    // Engine control
    output phase_e                    o_phase,
    output logic                      o_abort,
    output logic                      o_mark,
    output logic        [  GAP_W-1:0] o_gap_limit,
    output logic        [FRAME_W-1:0] o_frame_k1,
    output logic                      o_claim_start,
    output logic        [ROUND_W-1:0] o_claim_round,
    input  logic                      i_claim_busy,
    output logic                      o_sweep_start,
    output sweep_mode_e               o_sweep_mode,
    input  logic                      i_sweep_busy,
    output logic                      o_walk_start,
    input  logic                      i_walk_busy,
    input  logic                      i_rob_busy,
    input  logic                      i_commit_busy,
    input  logic                      i_walk_idle,

    // Batch events
    input logic i_trk,
    input logic i_born,
    input logic i_drop_table,
    input logic i_end_lost,
    input logic i_end_late,
    input logic i_end_stop,

    // End of batch
    input  logic      i_out_room,
    output logic      o_eob_push,
    output rec_t      o_eob,
    output stat_evt_t o_stat,

    // Linking time
    input  logic       [COUNT_W-1:0] i_live_tracks,
    output logic                     o_perf_valid,
    output link_perf_t               o_perf
);

  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);
  localparam int unsigned HISTORY_W = $clog2(HISTORY);
  localparam int unsigned PENDING_W = DROP_W + 2;
  localparam int unsigned DETECT_W = DROP_W + 1;

  typedef enum logic [3:0] {
    SEQ_IDLE       = 4'd0,
    SEQ_CLEAR      = 4'd1,
    SEQ_CLEAR_WAIT = 4'd2,
    SEQ_ROUND      = 4'd3,
    SEQ_COAST      = 4'd4,
    SEQ_WALK       = 4'd5,
    SEQ_ABORT      = 4'd6,
    SEQ_LATE       = 4'd7,
    SEQ_ACCOUNT    = 4'd8,
    SEQ_EOB        = 4'd9,
    SEQ_FINISH     = 4'd10,
    SEQ_STOP       = 4'd11
  } seq_e;

  seq_e                        state_r;
  seq_e                        state_nxt;
  phase_e                      phase_r;
  phase_e                      phase_nxt;
  logic        [  ROUND_W-1:0] round_r;
  logic        [  ROUND_W-1:0] round_nxt;
  logic                        started_r;
  logic                        started_nxt;
  logic        [  FRAME_W-1:0] next_k_r;
  logic        [  FRAME_W-1:0] next_k_nxt;
  logic        [  FRAME_W-1:0] latest_r;
  logic        [  FRAME_W-1:0] latest_nxt;
  logic                        close_seen_r;
  logic        [   SLOT_W-1:0] close_slot_r;
  logic                        late_r;
  logic                        late_nxt;
  logic                        skipped_r;
  logic                        skipped_nxt;
  logic                        stop_r;
  logic                        stop_nxt;
  logic                        store_stop_r;
  logic                        store_stop_nxt;
  link_ctx_t                   ctx_r;
  link_ctx_t                   ctx_nxt;
  logic        [    GAP_W-1:0] gap_limit_r;
  logic        [    GAP_W-1:0] gap_limit_nxt;
  logic        [  COUNT_W-1:0] count_k_r;
  logic        [  COUNT_W-1:0] count_k_nxt;
  logic        [  COUNT_W-1:0] count_k1_r;
  logic        [  COUNT_W-1:0] count_k1_nxt;
  logic        [ DETECT_W-1:0] detect_drops_r;
  logic        [ DETECT_W-1:0] detect_drops_nxt;
  logic        [    EVT_W-1:0] trk_count_r;
  logic        [    EVT_W-1:0] trk_count_nxt;
  logic        [    EVT_W-1:0] new_count_r;
  logic        [    EVT_W-1:0] new_count_nxt;
  logic        [    EVT_W-1:0] end_count_r;
  logic        [    EVT_W-1:0] end_count_nxt;
  logic        [    EVT_W-1:0] trk_prev_r;
  logic        [    EVT_W-1:0] trk_prev_nxt;
  logic        [    EVT_W-1:0] link_drops_r;
  logic        [    EVT_W-1:0] link_drops_nxt;
  logic        [  DRAIN_W-1:0] drain_r;
  logic        [  DRAIN_W-1:0] drain_nxt;
  logic                        clear_r;
  logic                        clear_nxt;
  logic                        claim_start_r;
  logic                        claim_start_nxt;
  logic                        sweep_start_r;
  logic                        sweep_start_nxt;
  sweep_mode_e                 sweep_mode_r;
  sweep_mode_e                 sweep_mode_nxt;
  logic                        walk_start_r;
  logic                        walk_start_nxt;
  logic        [PENDING_W-1:0] unlinked_pending_r;
  logic        [PENDING_W-1:0] unlinked_pending_nxt;
  logic        [PENDING_W-1:0] late_pending_r;
  logic        [PENDING_W-1:0] late_pending_nxt;
  stat_evt_t                   stat_r;
  stat_evt_t                   stat_nxt;
  link_perf_t                  perf_r;
  link_perf_t                  perf_nxt;

  logic        [  COUNT_W-1:0] history_count_r      [HISTORY];
  logic        [ DETECT_W-1:0] history_drops_r      [HISTORY];
  logic        [  HISTORY-1:0] history_valid_r;
  logic        [HISTORY_W-1:0] close_entry;
  logic        [  HISTORY-1:0] last_mark_r;
  logic        [HISTORY_W-1:0] stop_entry;
  logic                        last_k;
  logic                        last_k1;
  logic                        empty_k1;
  logic                        empty_k2;
  logic        [  FRAME_W-1:0] frames_needed;
  logic        [   SLOT_W-1:0] slot_link;
  logic        [   SLOT_W-1:0] slot_geom;

  logic        [  FRAME_W-1:0] frame_k1;
  logic        [  FRAME_W-1:0] frame_k2;
  logic        [   SLOT_W-1:0] slot_k;
  logic        [   SLOT_W-1:0] slot_k1;
  logic        [   SLOT_W-1:0] slot_k2;
  logic        [  FRAME_W-1:0] distance;
  logic                        close_pending;
  logic                        may_start;
  logic                        deadline_passed;
  logic                        intact;
  logic                        running;
  logic                        close_k3;
  logic                        deadline;
  logic                        engines_quiet;
  logic        [      EVT_W:0] linked;
  logic        [      EVT_W:0] unlinked;
  logic        [         31:0] r1_sq;
  logic        [         31:0] r2_sq;
  logic        [         31:0] rb_sq;
  logic        [    EVT_W-1:0] detect_field;
  logic        [HISTORY_W-1:0] entry_k;
  logic        [HISTORY_W-1:0] entry_k1;
  logic                        known_k;
  logic                        known_k1;
  logic        [  COUNT_W-1:0] count_hist_k;
  logic        [  COUNT_W-1:0] count_hist_k1;
  logic        [ DETECT_W-1:0] drops_hist_k1;

  // Count up, holding at the top
  function automatic logic [31:0] saturating_increment(input logic [31:0] value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  // Keep the counts of the last HISTORY closed frames, because a linking that falls behind
  // under host back-pressure finds its frames overwritten in the store but must still report
  // them. Frame numbers close without gaps, so an entry is current while the frame is fewer
  // than HISTORY frames behind the latest close, and no frame tag is stored.
  assign close_entry = i_desc[close_slot_r].frame[HISTORY_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_valid_r <= '0;
    end else if (close_seen_r) begin
      history_valid_r[close_entry] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (close_seen_r) begin
      history_count_r[close_entry] <= i_desc[close_slot_r].count;
      history_drops_r[close_entry] <= DETECT_W'(i_desc[close_slot_r].fifo_drops) +
          DETECT_W'(i_desc[close_slot_r].cap_drops);
    end
  end

  // Mark the last frame of each ended epoch. A close clears the mark of its entry, and a stop
  // in the same cycle wins because it always follows the close of its own frame.
  assign stop_entry = i_stop_frame[HISTORY_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_mark_r <= '0;
    end else begin
      if (close_seen_r) begin
        last_mark_r[close_entry] <= 1'b0;
      end
      if (i_stop_valid && !i_stop_empty) begin
        last_mark_r[stop_entry] <= 1'b1;
      end
    end
  end

  // Frames and slots of the next linking
  assign frame_k1 = next_k_r + 1'b1;
  assign frame_k2 = next_k_r + FRAME_W'(2);
  assign slot_k = next_k_r[SLOT_W-1:0];
  assign slot_k1 = frame_k1[SLOT_W-1:0];
  assign slot_k2 = frame_k2[SLOT_W-1:0];

  // Look frames k and k+1 up, zero once they are not closed or their entries were reused
  assign entry_k = next_k_r[HISTORY_W-1:0];
  assign entry_k1 = frame_k1[HISTORY_W-1:0];
  assign known_k = history_valid_r[entry_k] && !distance[FRAME_W-1] &&
      (distance < FRAME_W'(HISTORY));
  assign known_k1 = history_valid_r[entry_k1] && !distance[FRAME_W-1] &&
      (distance != '0) && (distance <= FRAME_W'(HISTORY));
  assign count_hist_k = known_k ? history_count_r[entry_k] : '0;
  assign count_hist_k1 = known_k1 ? history_count_r[entry_k1] : '0;
  assign drops_hist_k1 = known_k1 ? history_drops_r[entry_k1] : '0;

  // Frames after the last frame of an ended epoch are empty
  assign last_k = last_mark_r[entry_k] && known_k;
  assign last_k1 = last_mark_r[entry_k1] && known_k1;
  assign empty_k1 = last_k;
  assign empty_k2 = last_k || last_k1;

  // Start once frame k+2 has closed or counts as closed, late if frame k+3 has closed too
  assign close_pending = i_close_valid || close_seen_r;
  assign distance = latest_r - next_k_r;
  assign frames_needed = last_k ? FRAME_W'(0) : (last_k1 ? FRAME_W'(1) : FRAME_W'(2));
  assign may_start = started_r && !close_pending && !distance[FRAME_W-1] &&
      (distance >= frames_needed);
  assign deadline_passed = distance >= FRAME_W'(3);
  assign intact = (i_desc[slot_k].state == SLOT_CLOSED) && (i_desc[slot_k].frame == next_k_r) &&
      (empty_k1 || ((i_desc[slot_k1].state == SLOT_CLOSED) && (i_desc[slot_k1].frame == frame_k1))) &&
      (empty_k2 || ((i_desc[slot_k2].state == SLOT_CLOSED) && (i_desc[slot_k2].frame == frame_k2)));

  // Take the LINK copy of frame k+2, or of the last frame of an ended epoch
  assign slot_link = last_k ? slot_k : (last_k1 ? slot_k1 : slot_k2);
  assign slot_geom = empty_k1 ? slot_k : slot_k1;
  assign r1_sq = radius_sq(i_desc[slot_link].link.r1);
  assign r2_sq = radius_sq(i_desc[slot_link].link.r2);
  assign rb_sq = radius_sq(i_desc[slot_link].link.rb);

  // Watch for frame k+3 closing while this linking runs
  assign running = (state_r == SEQ_CLEAR) || (state_r == SEQ_CLEAR_WAIT) ||
      (state_r == SEQ_ROUND) || (state_r == SEQ_COAST) || (state_r == SEQ_WALK);
  assign close_k3 = i_close_valid && (state_r != SEQ_IDLE) && (i_close_slot == ctx_r.slot_k - 1'b1);
  assign deadline = running && close_k3;

  assign engines_quiet = !i_claim_busy && !i_sweep_busy && !i_walk_busy && !i_rob_busy &&
      !i_commit_busy;

  // Frame-k particles that left as TRK in the last batch or as NEW in this one
  assign linked = (EVT_W + 1)'(trk_prev_r) + (EVT_W + 1)'(new_count_r);
  assign unlinked = ((EVT_W + 1)'(count_k_r) > linked) ? (EVT_W + 1)'(count_k_r) - linked : '0;
  assign detect_field = (|detect_drops_r[DETECT_W-1:EVT_W]) ? '1 : detect_drops_r[EVT_W-1:0];

  always_comb begin
    state_nxt = state_r;
    phase_nxt = phase_r;
    round_nxt = round_r;
    started_nxt = started_r;
    next_k_nxt = next_k_r;
    latest_nxt = latest_r;
    late_nxt = late_r;
    skipped_nxt = skipped_r;
    stop_nxt = stop_r;
    store_stop_nxt = store_stop_r;
    ctx_nxt = ctx_r;
    gap_limit_nxt = gap_limit_r;
    count_k_nxt = count_k_r;
    count_k1_nxt = count_k1_r;
    detect_drops_nxt = detect_drops_r;
    trk_count_nxt = trk_count_r + EVT_W'(i_trk);
    new_count_nxt = new_count_r + EVT_W'(i_born);
    end_count_nxt = end_count_r + EVT_W'(i_end_lost) + EVT_W'(i_end_late) + EVT_W'(i_end_stop);
    trk_prev_nxt = trk_prev_r;
    link_drops_nxt = link_drops_r;
    drain_nxt = drain_r;
    clear_nxt = 1'b0;
    claim_start_nxt = 1'b0;
    sweep_start_nxt = 1'b0;
    sweep_mode_nxt = sweep_mode_r;
    walk_start_nxt = 1'b0;
    o_eob_push = 1'b0;

    // Follow frame closes, the first one names the first linking
    if (close_seen_r) begin
      latest_nxt = i_desc[close_slot_r].frame;
      if (!started_r) begin
        started_nxt = 1'b1;
        next_k_nxt  = i_desc[close_slot_r].frame;
      end
    end

    if (close_k3) begin
      store_stop_nxt = 1'b1;
    end

    case (state_r)
      SEQ_IDLE: begin
        if (may_start) begin
          ctx_nxt.frame_k = next_k_r;
          ctx_nxt.slot_k = slot_k;
          ctx_nxt.slot_k1 = slot_k1;
          ctx_nxt.slot_k2 = slot_k2;
          ctx_nxt.width = i_desc[slot_geom].width;
          ctx_nxt.height = i_desc[slot_geom].height;
          ctx_nxt.r1_sq = (|r1_sq[31:DIST_W]) ? '1 : r1_sq[DIST_W-1:0];
          ctx_nxt.r2_sq = (|r2_sq[31:DIST_W]) ? '1 : r2_sq[DIST_W-1:0];
          ctx_nxt.rb_sq = (|rb_sq[31:BIRTH_DIST_W]) ? '1 : rb_sq[BIRTH_DIST_W-1:0];
          ctx_nxt.max_cand = i_desc[slot_link].link.max_cand;
          ctx_nxt.empty_k1 = empty_k1;
          ctx_nxt.empty_k2 = empty_k2;
          gap_limit_nxt = i_desc[slot_link].link.gap;
          count_k_nxt = count_hist_k;
          count_k1_nxt = empty_k1 ? '0 : count_hist_k1;
          detect_drops_nxt = empty_k1 ? '0 : drops_hist_k1;
          stop_nxt = last_k;
          trk_count_nxt = '0;
          new_count_nxt = '0;
          end_count_nxt = '0;
          store_stop_nxt = 1'b0;
          if (deadline_passed || !intact) begin
            late_nxt = 1'b1;
            skipped_nxt = !intact;
            phase_nxt = PHASE_SWEEP;
            sweep_start_nxt = 1'b1;
            sweep_mode_nxt = SWEEP_LATE;
            state_nxt = SEQ_LATE;
          end else if (empty_k1) begin
            // No track can claim in an empty frame, so go straight to the coast pass
            phase_nxt = PHASE_SWEEP;
            sweep_start_nxt = 1'b1;
            sweep_mode_nxt = SWEEP_COAST;
            state_nxt = SEQ_COAST;
          end else begin
            phase_nxt = PHASE_CLAIM;
            clear_nxt = 1'b1;
            state_nxt = SEQ_CLEAR;
          end
        end
      end

      SEQ_CLEAR: begin
        state_nxt = SEQ_CLEAR_WAIT;
      end

      SEQ_CLEAR_WAIT: begin
        if (i_clear_done) begin
          round_nxt = 2'd1;
          claim_start_nxt = 1'b1;
          state_nxt = SEQ_ROUND;
        end
      end

      SEQ_ROUND: begin
        if (!i_claim_busy) begin
          if (round_r != 2'd3) begin
            round_nxt = round_r + 1'b1;
            claim_start_nxt = 1'b1;
          end else begin
            phase_nxt = PHASE_SWEEP;
            sweep_start_nxt = 1'b1;
            sweep_mode_nxt = SWEEP_COAST;
            state_nxt = SEQ_COAST;
          end
        end
      end

      SEQ_COAST: begin
        if (!i_sweep_busy && stop_r) begin
          sweep_start_nxt = 1'b1;
          sweep_mode_nxt = SWEEP_STOP;
          state_nxt = SEQ_STOP;
        end else if (!i_sweep_busy) begin
          phase_nxt = PHASE_WALK;
          walk_start_nxt = 1'b1;
          state_nxt = SEQ_WALK;
        end
      end

      SEQ_WALK: begin
        if (!i_walk_busy && !i_rob_busy && !i_commit_busy) begin
          state_nxt = SEQ_ACCOUNT;
        end
      end

      // Let search, assign and the engines settle before the late pass. Assign may still apply
      // claims it took before the abort, so a few more cycles pass before the next clear.
      SEQ_ABORT: begin
        if (!engines_quiet || !i_search_idle || !i_clear_done) begin
          drain_nxt = DRAIN_W'(DRAIN_CYCLES);
        end else if (drain_r != '0) begin
          drain_nxt = drain_r - 1'b1;
        end else begin
          phase_nxt = PHASE_SWEEP;
          sweep_start_nxt = 1'b1;
          sweep_mode_nxt = SWEEP_LATE;
          state_nxt = SEQ_LATE;
        end
      end

      SEQ_LATE: begin
        if (!i_sweep_busy && stop_r) begin
          sweep_start_nxt = 1'b1;
          sweep_mode_nxt = SWEEP_STOP;
          state_nxt = SEQ_STOP;
        end else if (!i_sweep_busy) begin
          state_nxt = SEQ_ACCOUNT;
        end
      end

      SEQ_STOP: begin
        if (!i_sweep_busy) begin
          state_nxt = SEQ_ACCOUNT;
        end
      end

      SEQ_ACCOUNT: begin
        link_drops_nxt = (|unlinked[EVT_W:EVT_W]) ? '1 : unlinked[EVT_W-1:0];
        state_nxt = SEQ_EOB;
      end

      SEQ_EOB: begin
        if (i_out_room) begin
          o_eob_push = 1'b1;
          state_nxt  = SEQ_FINISH;
        end
      end

      // Wait for the last linked bits before the next linking reads them
      SEQ_FINISH: begin
        if (i_walk_idle && i_search_idle && engines_quiet) begin
          trk_prev_nxt = trk_count_r;
          next_k_nxt = next_k_r + 1'b1;
          late_nxt = 1'b0;
          skipped_nxt = 1'b0;
          stop_nxt = 1'b0;
          store_stop_nxt = 1'b0;
          phase_nxt = PHASE_NONE;
          state_nxt = SEQ_IDLE;
        end
      end

      default: begin
        state_nxt = SEQ_IDLE;
      end
    endcase

    if (deadline) begin
      late_nxt = 1'b1;
      drain_nxt = DRAIN_W'(DRAIN_CYCLES);
      claim_start_nxt = 1'b0;
      sweep_start_nxt = 1'b0;
      walk_start_nxt = 1'b0;
      phase_nxt = phase_r;
      state_nxt = SEQ_ABORT;
    end
  end

  // Time the phases of the running linking
  always_comb begin
    perf_nxt = perf_r;
    if (state_r == SEQ_IDLE) begin
      if (may_start) begin
        perf_nxt = '0;
        perf_nxt.cycles = 32'd1;
        perf_nxt.tracks = i_live_tracks;
      end
    end else if (state_r != SEQ_FINISH) begin
      perf_nxt.cycles = saturating_increment(perf_r.cycles);
      case (state_r)
        SEQ_CLEAR, SEQ_CLEAR_WAIT, SEQ_ROUND: perf_nxt.search = saturating_increment(perf_r.search);
        SEQ_COAST: perf_nxt.coast = saturating_increment(perf_r.coast);
        SEQ_WALK: perf_nxt.update = saturating_increment(perf_r.update);
        default: ;
      endcase
    end
  end

  // Count the drops out one pulse per cycle
  always_comb begin
    unlinked_pending_nxt = unlinked_pending_r;
    late_pending_nxt = late_pending_r;
    stat_nxt = '0;
    stat_nxt.born = i_born;
    stat_nxt.ended = i_end_lost || i_end_late || i_end_stop;
    stat_nxt.late = i_end_late;
    stat_nxt.drop_table = i_drop_table;
    stat_nxt.batch_done = o_eob_push;
    if (unlinked_pending_r != '0) begin
      stat_nxt.drop_unlinked = 1'b1;
      unlinked_pending_nxt   = unlinked_pending_r - 1'b1;
    end
    if (late_pending_r != '0) begin
      stat_nxt.drop_late = 1'b1;
      late_pending_nxt   = late_pending_r - 1'b1;
    end
    if (state_r == SEQ_ACCOUNT) begin
      if (late_r) begin
        late_pending_nxt = late_pending_nxt + PENDING_W'(unlinked);
      end else begin
        unlinked_pending_nxt = unlinked_pending_nxt + PENDING_W'(unlinked);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SEQ_IDLE;
      phase_r <= PHASE_NONE;
      round_r <= 2'd1;
      started_r <= 1'b0;
      next_k_r <= '0;
      latest_r <= '0;
      close_seen_r <= 1'b0;
      close_slot_r <= '0;
      late_r <= 1'b0;
      skipped_r <= 1'b0;
      stop_r <= 1'b0;
      store_stop_r <= 1'b0;
      ctx_r <= '0;
      gap_limit_r <= '0;
      count_k_r <= '0;
      count_k1_r <= '0;
      detect_drops_r <= '0;
      trk_count_r <= '0;
      new_count_r <= '0;
      end_count_r <= '0;
      trk_prev_r <= '0;
      link_drops_r <= '0;
      drain_r <= '0;
      clear_r <= 1'b0;
      claim_start_r <= 1'b0;
      sweep_start_r <= 1'b0;
      sweep_mode_r <= SWEEP_COAST;
      walk_start_r <= 1'b0;
      unlinked_pending_r <= '0;
      late_pending_r <= '0;
      stat_r <= '0;
      perf_r <= '0;
    end else begin
      state_r <= state_nxt;
      phase_r <= phase_nxt;
      round_r <= round_nxt;
      started_r <= started_nxt;
      next_k_r <= next_k_nxt;
      latest_r <= latest_nxt;
      close_seen_r <= i_close_valid;
      close_slot_r <= i_close_slot;
      late_r <= late_nxt;
      skipped_r <= skipped_nxt;
      stop_r <= stop_nxt;
      store_stop_r <= store_stop_nxt;
      ctx_r <= ctx_nxt;
      gap_limit_r <= gap_limit_nxt;
      count_k_r <= count_k_nxt;
      count_k1_r <= count_k1_nxt;
      detect_drops_r <= detect_drops_nxt;
      trk_count_r <= trk_count_nxt;
      new_count_r <= new_count_nxt;
      end_count_r <= end_count_nxt;
      trk_prev_r <= trk_prev_nxt;
      link_drops_r <= link_drops_nxt;
      drain_r <= drain_nxt;
      clear_r <= clear_nxt;
      claim_start_r <= claim_start_nxt;
      sweep_start_r <= sweep_start_nxt;
      sweep_mode_r <= sweep_mode_nxt;
      walk_start_r <= walk_start_nxt;
      unlinked_pending_r <= unlinked_pending_nxt;
      late_pending_r <= late_pending_nxt;
      stat_r <= stat_nxt;
      perf_r <= perf_nxt;
    end
  end

  // Outputs
  assign o_ctx = ctx_r;
  assign o_search_abort = deadline || (state_r == SEQ_ABORT);
  assign o_clear_valid = clear_r;
  assign o_clear_count = count_k1_r;
  assign o_phase = phase_r;
  assign o_abort = close_k3 || late_r || store_stop_r;
  assign o_mark = ctx_r.frame_k[0];
  assign o_gap_limit = gap_limit_r;
  assign o_frame_k1 = ctx_r.frame_k + 1'b1;
  assign o_claim_start = claim_start_r;
  assign o_claim_round = round_r;
  assign o_sweep_start = sweep_start_r;
  assign o_sweep_mode = sweep_mode_r;
  assign o_walk_start = walk_start_r;
  assign o_stat = stat_r;
  assign o_perf_valid = o_eob_push;
  assign o_perf = perf_r;
  assign o_eob = batch_record(
      {
        1'b0, stop_r, skipped_r, late_r
      },
      o_frame_k1,
      detect_field,
      link_drops_r,
      trk_count_r,
      new_count_r,
      end_count_r,
      EVT_W'(count_k1_r)
  );

`ifndef SYNTHESIS
  a_linked_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SEQ_ACCOUNT && !late_r |-> linked <= (EVT_W + 1)'(count_k_r))
  else $error("apv_tracks_seq more frame-k particles linked than stored");

  // Keep the frame of every entry, to check the look-up
  logic [FRAME_W-1:0] history_frame_r[HISTORY];

  always_ff @(posedge i_clk) begin
    if (close_seen_r) begin
      history_frame_r[close_entry] <= i_desc[close_slot_r].frame;
    end
  end

  a_history_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (known_k -> history_frame_r[entry_k] == next_k_r) &&
      (known_k1 -> history_frame_r[entry_k1] == frame_k1))
  else $error("apv_tracks_seq count history holds the wrong frame");

  a_history_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SEQ_IDLE && may_start |-> known_k && (known_k1 || empty_k1))
  else $error("apv_tracks_seq linking fell %0d frames behind, its counts were lost", distance);

  a_trk_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SEQ_EOB |-> trk_count_r <= EVT_W'(count_k1_r))
  else $error("apv_tracks_seq more TRK records than frame-(k+1) particles");

  a_one_phase_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {claim_start_r, sweep_start_r, walk_start_r}
  ))
  else $error("apv_tracks_seq two engines started together");

  a_abort_settles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == SEQ_LATE |-> late_r)
  else $error("apv_tracks_seq late pass without a deadline");
`endif

endmodule
