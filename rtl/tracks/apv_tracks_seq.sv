// Link sequencer

module apv_tracks_seq
  import apv_pkg::*;
  import apv_tracks_pkg::*;
#(
    parameter int unsigned MAX_TRACKS   = 8192,
    parameter int unsigned DRAIN_CYCLES = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Slot descriptors from the store
    input slot_desc_t [ SLOTS-1:0] i_desc,
    input logic                    i_close_valid,
    input logic       [SLOT_W-1:0] i_close_slot,

    // Count history of the batch unit
    output logic                       o_close_seen,
    output logic         [ SLOT_W-1:0] o_close_slot,
    output logic         [FRAME_W-1:0] o_frame_k,
    output logic         [FRAME_W-1:0] o_distance,
    input  logic                       i_known_k,
    input  logic                       i_known_k1,
    input  logic                       i_last_k,
    input  logic                       i_last_k1,
    input  logic         [COUNT_W-1:0] i_count_k,
    input  logic         [   DROP_W:0] i_drops_k,
    input  logic         [COUNT_W-1:0] i_count_k1,
    input  logic         [   DROP_W:0] i_drops_k1,
    input  run_end_cfg_t               i_end_cfg_k,

    // Linking context, search and claim table control
    output link_ctx_t               o_ctx,
    output logic                    o_search_abort,
    input  logic                    i_search_idle,
    output logic                    o_clear_valid,
    output logic      [COUNT_W-1:0] o_clear_count,
    input  logic                    i_clear_done,
    input  logic      [COUNT_W-1:0] i_held_count,

    // Engine control
    output phase_e                    o_phase,
    output logic        [FRAME_W-1:0] o_frame,
    output logic                      o_mark,
    output logic        [ SLOT_W-1:0] o_walk_slot,
    output logic        [  DIM_W-1:0] o_width,
    output logic        [  DIM_W-1:0] o_height,
    output logic        [  GAP_W-1:0] o_gap_limit,
    output logic                      o_claim_begin,
    output logic                      o_claim_start,
    output logic        [ROUND_W-1:0] o_claim_round,
    output logic                      o_claim_halt,
    output logic                      o_claim_abort,
    output logic                      o_claim_stopping_nxt,
    input  logic                      i_claim_busy,
    output logic                      o_sweep_start,
    output sweep_mode_e               o_sweep_mode,
    output logic                      o_sweep_claims,
    output logic                      o_sweep_late,
    output logic        [COUNT_W-1:0] o_unheld,
    output logic        [COUNT_W-1:0] o_free,
    input  logic                      i_sweep_busy,
    output logic                      o_walk_start,
    output logic                      o_walk_stop,
    output logic                      o_update_claims,
    input  logic                      i_walk_busy,
    input  logic                      i_update_busy,

    // Batch state
    output logic               o_idle,
    output logic               o_link_start,
    output logic               o_link_timed,
    output logic               o_time_search,
    output logic               o_time_coast,
    output logic               o_time_update,
    output logic               o_account,
    output logic               o_late,
    output logic               o_skipped,
    output logic               o_lost,
    output logic               o_stop,
    output logic [COUNT_W-1:0] o_count,
    output logic [   DROP_W:0] o_detect_drops,

    // End of batch
    input  logic               i_out_room,
    input  logic               i_drops_counted,
    output logic               o_eob_push,
    output logic               o_stop_linked,
    input  logic [COUNT_W-1:0] i_live_tracks
);

  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);
  localparam int unsigned DETECT_W = DROP_W + 1;

  typedef enum logic [3:0] {
    SEQ_IDLE       = 4'd0,
    SEQ_FIRST      = 4'd1,
    SEQ_CLEAR      = 4'd2,
    SEQ_CLEAR_WAIT = 4'd3,
    SEQ_ROUND      = 4'd4,
    SEQ_DRAIN      = 4'd5,
    SEQ_ABANDON    = 4'd6,
    SEQ_SETTLE     = 4'd7,
    SEQ_COAST      = 4'd8,
    SEQ_WALK       = 4'd9,
    SEQ_STOP       = 4'd10,
    SEQ_ACCOUNT    = 4'd11,
    SEQ_EOB        = 4'd12,
    SEQ_FINISH     = 4'd13,
    SEQ_CUT        = 4'd14
  } seq_e;

  seq_e                       state_r;
  seq_e                       state_nxt;
  phase_e                     phase_r;
  phase_e                     phase_nxt;
  logic        [ ROUND_W-1:0] round_r;
  logic        [ ROUND_W-1:0] round_nxt;
  logic                       started_r;
  logic                       started_nxt;
  logic                       first_due_r;
  logic                       first_due_nxt;
  logic                       first_r;
  logic                       first_nxt;
  logic        [ FRAME_W-1:0] next_k_r;
  logic        [ FRAME_W-1:0] next_k_nxt;
  logic        [ FRAME_W-1:0] latest_r;
  logic        [ FRAME_W-1:0] latest_nxt;
  logic        [ FRAME_W-1:0] distance_r;
  logic        [ FRAME_W-1:0] distance_nxt;
  logic                       advance;
  logic                       close_seen_r;
  logic        [  SLOT_W-1:0] close_slot_r;
  logic                       late_r;
  logic                       late_nxt;
  logic                       skipped_r;
  logic                       skipped_nxt;
  logic                       lost_r;
  logic                       lost_nxt;
  logic                       stop_r;
  logic                       stop_nxt;
  logic                       claims_r;
  logic                       claims_nxt;
  logic                       walk_r;
  logic                       walk_nxt;
  logic                       cut_r;
  logic                       cut_nxt;
  link_ctx_t                  ctx_r;
  link_ctx_t                  ctx_nxt;
  logic        [ FRAME_W-1:0] frame_r;
  logic        [ FRAME_W-1:0] frame_nxt;
  logic        [  SLOT_W-1:0] walk_slot_r;
  logic        [  SLOT_W-1:0] walk_slot_nxt;
  logic        [   GAP_W-1:0] gap_limit_r;
  logic        [   GAP_W-1:0] gap_limit_nxt;
  logic        [ COUNT_W-1:0] count_r;
  logic        [ COUNT_W-1:0] count_nxt;
  logic        [DETECT_W-1:0] detect_drops_r;
  logic        [DETECT_W-1:0] detect_drops_nxt;
  logic        [ COUNT_W-1:0] unheld_r;
  logic        [ COUNT_W-1:0] unheld_nxt;
  logic        [ COUNT_W-1:0] free_r;
  logic        [ COUNT_W-1:0] free_nxt;
  logic        [ DRAIN_W-1:0] drain_r;
  logic        [ DRAIN_W-1:0] drain_nxt;
  logic                       clear_r;
  logic                       clear_nxt;
  logic                       claim_begin_r;
  logic                       claim_begin_nxt;
  logic                       claim_start_r;
  logic                       claim_start_nxt;
  logic                       sweep_start_r;
  logic                       sweep_start_nxt;
  sweep_mode_e                sweep_mode_r;
  sweep_mode_e                sweep_mode_nxt;
  logic                       walk_start_r;
  logic                       walk_start_nxt;
  logic                       halt_r;
  logic                       abort_r;

  logic        [ FRAME_W-1:0] frame_k1;
  logic        [ FRAME_W-1:0] frame_k2;
  logic        [  SLOT_W-1:0] slot_k;
  logic        [  SLOT_W-1:0] slot_k1;
  logic        [  SLOT_W-1:0] slot_k2;
  logic        [ FRAME_W-1:0] distance;
  logic                       empty_k1;
  logic                       empty_k2;
  logic        [ FRAME_W-1:0] frames_needed;
  logic                       close_pending;
  logic                       may_first;
  logic                       may_start;
  logic                       deadline_passed;
  logic                       intact_k;
  logic                       intact;
  logic        [  SLOT_W-1:0] slot_link;
  logic        [        31:0] r1_sq;
  logic        [        31:0] r2_sq;
  logic        [        31:0] rb_sq;
  logic                       in_rounds;
  logic                       deadline;
  logic                       reopened;

  // Frames and slots of the next linking, or of the first frame of a run
  assign frame_k1 = next_k_r + 1'b1;
  assign frame_k2 = next_k_r + FRAME_W'(2);
  assign slot_k = next_k_r[SLOT_W-1:0];
  assign slot_k1 = frame_k1[SLOT_W-1:0];
  assign slot_k2 = frame_k2[SLOT_W-1:0];
  assign distance = distance_r;

  // Frames after the last frame of a run are empty
  assign empty_k1 = i_last_k;
  assign empty_k2 = i_last_k || i_last_k1;
  assign frames_needed = i_last_k ? FRAME_W'(0) : (i_last_k1 ? FRAME_W'(1) : FRAME_W'(2));

  // Start once the frames are closed, and note whether they are still in the store
  assign close_pending = i_close_valid || close_seen_r;
  assign may_first = started_r && first_due_r && !close_pending && !distance[FRAME_W-1];
  assign may_start = started_r && !first_due_r && !close_pending && !distance[FRAME_W-1] &&
      (distance >= frames_needed);
  assign deadline_passed = !distance[FRAME_W-1] && (distance >= FRAME_W'(3));
  assign intact_k = (i_desc[slot_k].state == SLOT_CLOSED) && (i_desc[slot_k].frame == next_k_r);
  assign intact =
      (empty_k1 || ((i_desc[slot_k1].state == SLOT_CLOSED) && (i_desc[slot_k1].frame == frame_k1))) &&
      (empty_k2 || ((i_desc[slot_k2].state == SLOT_CLOSED) && (i_desc[slot_k2].frame == frame_k2)));

  // Take the LINK copy of frame k+2, or of frame k+1 when it ends the run
  assign slot_link = i_last_k1 ? slot_k1 : slot_k2;
  assign r1_sq = radius_sq(i_desc[slot_link].link.r1);
  assign r2_sq = radius_sq(i_desc[slot_link].link.r2);
  assign rb_sq = radius_sq(i_desc[slot_link].link.rb);

  // Stop the rounds once frame k+3 has closed
  assign in_rounds = (state_r == SEQ_CLEAR) || (state_r == SEQ_CLEAR_WAIT) || (state_r == SEQ_ROUND);
  assign deadline = in_rounds && !distance[FRAME_W-1] &&
      ((latest_r - ctx_r.frame_k) >= FRAME_W'(3));

  // Watch the walked frame, whose slot a long host stall can reopen
  assign reopened = (i_desc[walk_slot_r].state != SLOT_CLOSED) ||
      (i_desc[walk_slot_r].frame != frame_r);

  always_comb begin
    state_nxt = state_r;
    phase_nxt = phase_r;
    round_nxt = round_r;
    started_nxt = started_r;
    first_due_nxt = first_due_r;
    first_nxt = first_r;
    next_k_nxt = next_k_r;
    advance = 1'b0;
    latest_nxt = latest_r;
    late_nxt = late_r;
    skipped_nxt = skipped_r;
    lost_nxt = lost_r;
    stop_nxt = stop_r;
    claims_nxt = claims_r;
    walk_nxt = walk_r;
    cut_nxt = cut_r;
    ctx_nxt = ctx_r;
    frame_nxt = frame_r;
    walk_slot_nxt = walk_slot_r;
    gap_limit_nxt = gap_limit_r;
    count_nxt = count_r;
    detect_drops_nxt = detect_drops_r;
    unheld_nxt = unheld_r;
    free_nxt = free_r;
    drain_nxt = drain_r;
    clear_nxt = 1'b0;
    claim_begin_nxt = 1'b0;
    claim_start_nxt = 1'b0;
    sweep_start_nxt = 1'b0;
    sweep_mode_nxt = sweep_mode_r;
    walk_start_nxt = 1'b0;
    o_eob_push = 1'b0;

    // Follow frame closes, the first one names the first frame
    if (close_seen_r) begin
      latest_nxt = i_desc[close_slot_r].frame;
      if (!started_r) begin
        started_nxt = 1'b1;
        next_k_nxt  = i_desc[close_slot_r].frame;
      end
    end

    case (state_r)
      SEQ_IDLE: begin
        late_nxt = 1'b0;
        skipped_nxt = 1'b0;
        lost_nxt = 1'b0;
        stop_nxt = 1'b0;
        claims_nxt = 1'b0;
        walk_nxt = 1'b0;
        cut_nxt = 1'b0;

        // Report the first frame of a run on its own
        if (may_first) begin
          first_nxt = 1'b1;
          frame_nxt = next_k_r;
          walk_slot_nxt = slot_k;
          ctx_nxt = '0;
          ctx_nxt.frame_k = next_k_r - 1'b1;
          ctx_nxt.slot_k1 = slot_k;
          ctx_nxt.slot_k2 = slot_k1;
          ctx_nxt.width = i_desc[slot_k].width;
          ctx_nxt.height = i_desc[slot_k].height;
          count_nxt = intact_k ? i_desc[slot_k].count : (i_known_k ? i_count_k : '0);
          detect_drops_nxt = intact_k ? DETECT_W'(i_desc[slot_k].fifo_drops) +
              DETECT_W'(i_desc[slot_k].cap_drops) : (i_known_k ? i_drops_k : '0);
          if (intact_k) begin
            walk_nxt = 1'b1;
            phase_nxt = PHASE_WALK;
            walk_start_nxt = 1'b1;
            state_nxt = SEQ_FIRST;
          end else begin
            late_nxt = 1'b1;
            skipped_nxt = 1'b1;
            lost_nxt = !i_known_k;
            state_nxt = SEQ_ACCOUNT;
          end
        end else if (may_start) begin
          first_nxt = 1'b0;
          frame_nxt = frame_k1;
          walk_slot_nxt = slot_k1;
          ctx_nxt.frame_k = next_k_r;
          ctx_nxt.slot_k1 = slot_k1;
          ctx_nxt.slot_k2 = slot_k2;
          ctx_nxt.empty_k1 = empty_k1;
          ctx_nxt.empty_k2 = empty_k2;
          if (empty_k1) begin
            // A stop linking searches nothing, and slot k may already hold a frame of the next run
            ctx_nxt.width = i_end_cfg_k.width;
            ctx_nxt.height = i_end_cfg_k.height;
            ctx_nxt.r1_sq = '0;
            ctx_nxt.r2_sq = '0;
            ctx_nxt.rb_sq = '0;
            ctx_nxt.max_cand = '0;
            gap_limit_nxt = i_end_cfg_k.gap;
          end else begin
            ctx_nxt.width = i_desc[slot_k1].width;
            ctx_nxt.height = i_desc[slot_k1].height;
            ctx_nxt.r1_sq = (|r1_sq[31:DIST_W]) ? '1 : r1_sq[DIST_W-1:0];
            ctx_nxt.r2_sq = (|r2_sq[31:DIST_W]) ? '1 : r2_sq[DIST_W-1:0];
            ctx_nxt.rb_sq = (|rb_sq[31:DIST_W]) ? '1 : rb_sq[DIST_W-1:0];
            ctx_nxt.max_cand = i_desc[slot_link].link.max_cand;
            gap_limit_nxt = i_desc[slot_link].link.gap;
          end
          stop_nxt = i_last_k;
          if (empty_k1) begin
            count_nxt = '0;
            detect_drops_nxt = '0;
          end else if (intact) begin
            count_nxt = i_desc[slot_k1].count;
            detect_drops_nxt = DETECT_W'(i_desc[slot_k1].fifo_drops) +
                DETECT_W'(i_desc[slot_k1].cap_drops);
          end else begin
            count_nxt = i_known_k1 ? i_count_k1 : '0;
            detect_drops_nxt = i_known_k1 ? i_drops_k1 : '0;
          end
          claim_begin_nxt = 1'b1;
          phase_nxt = PHASE_SWEEP;
          sweep_start_nxt = 1'b1;
          sweep_mode_nxt = SWEEP_COAST;
          unheld_nxt = '0;
          free_nxt = COUNT_W'(MAX_TRACKS) - i_live_tracks;
          state_nxt = SEQ_COAST;
          if (!intact) begin
            // Frame k+1 or k+2 was overwritten, so nothing is read and every track ends late
            late_nxt = 1'b1;
            skipped_nxt = 1'b1;
            lost_nxt = !i_known_k1;
            sweep_mode_nxt = SWEEP_SKIP;
          end else if (empty_k1) begin
            // No track can hold a particle of an empty frame
          end else if (deadline_passed) begin
            // Frame k+3 closed first, so no search runs and every particle starts a track
            late_nxt   = 1'b1;
            walk_nxt   = 1'b1;
            unheld_nxt = i_desc[slot_k1].count;
          end else begin
            claims_nxt = 1'b1;
            walk_nxt = 1'b1;
            phase_nxt = PHASE_CLAIM;
            sweep_start_nxt = 1'b0;
            clear_nxt = 1'b1;
            state_nxt = SEQ_CLEAR;
          end
        end
      end

      SEQ_FIRST: begin
        if (reopened) begin
          late_nxt = 1'b1;
        end
        if (!i_walk_busy && !i_update_busy && !walk_start_r) begin
          state_nxt = SEQ_ACCOUNT;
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
        if (!i_claim_busy && !claim_start_r) begin
          if (round_r != 2'd3) begin
            round_nxt = round_r + 1'b1;
            claim_start_nxt = 1'b1;
          end else begin
            state_nxt = SEQ_SETTLE;
          end
        end
      end

      // Searches already handed over finish, and their claims stand
      SEQ_DRAIN: begin
        if (reopened) begin
          drain_nxt = DRAIN_W'(DRAIN_CYCLES);
          state_nxt = SEQ_ABANDON;
        end else if (!i_claim_busy && !claim_start_r && i_search_idle && i_clear_done) begin
          state_nxt = SEQ_SETTLE;
        end
      end

      // Frame k+1 is gone before the rounds settled, so the linking is given up like a skip
      SEQ_ABANDON: begin
        if (i_claim_busy || !i_search_idle || !i_clear_done) begin
          drain_nxt = DRAIN_W'(DRAIN_CYCLES);
        end else if (drain_r != '0) begin
          drain_nxt = drain_r - 1'b1;
        end else begin
          walk_nxt = 1'b0;
          phase_nxt = PHASE_SWEEP;
          sweep_start_nxt = 1'b1;
          sweep_mode_nxt = SWEEP_SKIP;
          state_nxt = SEQ_COAST;
        end
      end

      // The held count is exact once every claim has been applied
      SEQ_SETTLE: begin
        unheld_nxt = (count_r > i_held_count) ? count_r - i_held_count : '0;
        free_nxt = COUNT_W'(MAX_TRACKS) - i_live_tracks;
        phase_nxt = PHASE_SWEEP;
        sweep_start_nxt = 1'b1;
        sweep_mode_nxt = SWEEP_COAST;
        state_nxt = SEQ_COAST;
      end

      SEQ_COAST: begin
        if (!i_sweep_busy && !sweep_start_r) begin
          if (walk_r && reopened) begin
            // Frame k+1 is gone before its walk, so every track left ends late
            late_nxt = 1'b1;
            walk_nxt = 1'b0;
            sweep_start_nxt = 1'b1;
            sweep_mode_nxt = SWEEP_SKIP;
            state_nxt = SEQ_CUT;
          end else if (walk_r) begin
            phase_nxt = PHASE_WALK;
            walk_start_nxt = 1'b1;
            state_nxt = SEQ_WALK;
          end else if (stop_r) begin
            sweep_start_nxt = 1'b1;
            sweep_mode_nxt = SWEEP_STOP;
            state_nxt = SEQ_STOP;
          end else begin
            state_nxt = SEQ_ACCOUNT;
          end
        end
      end

      SEQ_WALK: begin
        if (reopened) begin
          late_nxt = 1'b1;
          cut_nxt  = 1'b1;
        end
        if (!i_walk_busy && !i_update_busy && !walk_start_r) begin
          if (cut_nxt && claims_r) begin
            phase_nxt = PHASE_SWEEP;
            sweep_start_nxt = 1'b1;
            sweep_mode_nxt = SWEEP_CUT;
            state_nxt = SEQ_CUT;
          end else begin
            state_nxt = SEQ_ACCOUNT;
          end
        end
      end

      // End the tracks that a cut walk left holding a particle it never reported
      SEQ_CUT: begin
        if (!i_sweep_busy && !sweep_start_r) begin
          state_nxt = SEQ_ACCOUNT;
        end
      end

      SEQ_STOP: begin
        if (!i_sweep_busy && !sweep_start_r) begin
          state_nxt = SEQ_ACCOUNT;
        end
      end

      SEQ_ACCOUNT: begin
        state_nxt = SEQ_EOB;
      end

      SEQ_EOB: begin
        if (i_out_room && i_drops_counted) begin
          o_eob_push = 1'b1;
          state_nxt  = SEQ_FINISH;
        end
      end

      // A run's first frame is linked next, otherwise the following frame
      SEQ_FINISH: begin
        if (i_search_idle && !i_claim_busy && !i_sweep_busy && !i_walk_busy && !i_update_busy) begin
          if (first_r) begin
            first_due_nxt = 1'b0;
          end else begin
            next_k_nxt = next_k_r + 1'b1;
            advance = 1'b1;
            if (stop_r) begin
              first_due_nxt = 1'b1;
            end
          end
          phase_nxt = PHASE_NONE;
          state_nxt = SEQ_IDLE;
        end
      end

      default: begin
        state_nxt = SEQ_IDLE;
      end
    endcase

    // Stop issuing searches at the deadline
    if (deadline) begin
      late_nxt = 1'b1;
      claim_start_nxt = 1'b0;
      state_nxt = SEQ_DRAIN;
    end
  end

  // Step the frame distance from its own register. Frames close in number order, so a close adds
  // one and the end of a linking takes one away. This keeps the search idle input, which ends a
  // linking, off the subtractor of the two frame numbers.
  always_comb begin
    if (close_seen_r && !started_r) begin
      distance_nxt = '0;
    end else if (close_seen_r && !advance) begin
      distance_nxt = distance_r + 1'b1;
    end else if (advance && !close_seen_r) begin
      distance_nxt = distance_r - 1'b1;
    end else begin
      distance_nxt = distance_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SEQ_IDLE;
      phase_r <= PHASE_NONE;
      round_r <= 2'd1;
      started_r <= 1'b0;
      first_due_r <= 1'b1;
      first_r <= 1'b0;
      next_k_r <= '0;
      latest_r <= '0;
      distance_r <= '0;
      close_seen_r <= 1'b0;
      close_slot_r <= '0;
      late_r <= 1'b0;
      skipped_r <= 1'b0;
      lost_r <= 1'b0;
      stop_r <= 1'b0;
      claims_r <= 1'b0;
      walk_r <= 1'b0;
      cut_r <= 1'b0;
      ctx_r <= '0;
      frame_r <= '0;
      walk_slot_r <= '0;
      gap_limit_r <= '0;
      count_r <= '0;
      detect_drops_r <= '0;
      unheld_r <= '0;
      free_r <= '0;
      drain_r <= '0;
      clear_r <= 1'b0;
      claim_begin_r <= 1'b0;
      claim_start_r <= 1'b0;
      sweep_start_r <= 1'b0;
      sweep_mode_r <= SWEEP_COAST;
      walk_start_r <= 1'b0;
      halt_r <= 1'b0;
      abort_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      phase_r <= phase_nxt;
      round_r <= round_nxt;
      started_r <= started_nxt;
      first_due_r <= first_due_nxt;
      first_r <= first_nxt;
      next_k_r <= next_k_nxt;
      latest_r <= latest_nxt;
      distance_r <= distance_nxt;
      close_seen_r <= i_close_valid;
      close_slot_r <= i_close_slot;
      late_r <= late_nxt;
      skipped_r <= skipped_nxt;
      lost_r <= lost_nxt;
      stop_r <= stop_nxt;
      claims_r <= claims_nxt;
      walk_r <= walk_nxt;
      cut_r <= cut_nxt;
      ctx_r <= ctx_nxt;
      frame_r <= frame_nxt;
      walk_slot_r <= walk_slot_nxt;
      gap_limit_r <= gap_limit_nxt;
      count_r <= count_nxt;
      detect_drops_r <= detect_drops_nxt;
      unheld_r <= unheld_nxt;
      free_r <= free_nxt;
      drain_r <= drain_nxt;
      clear_r <= clear_nxt;
      claim_begin_r <= claim_begin_nxt;
      claim_start_r <= claim_start_nxt;
      sweep_start_r <= sweep_start_nxt;
      sweep_mode_r <= sweep_mode_nxt;
      walk_start_r <= walk_start_nxt;

      // Decode halt and abort from the next state, so that both leave from flops without delay
      halt_r <= state_nxt == SEQ_DRAIN;
      abort_r <= state_nxt == SEQ_ABANDON;
    end
  end

  // Outputs
  assign o_ctx = ctx_r;
  assign o_search_abort = abort_r;
  assign o_clear_valid = clear_r;
  assign o_clear_count = count_r;
  assign o_phase = phase_r;
  assign o_frame = frame_r;
  assign o_mark = frame_r[0];
  assign o_walk_slot = walk_slot_r;
  assign o_width = ctx_r.width;
  assign o_height = ctx_r.height;
  assign o_gap_limit = gap_limit_r;
  assign o_claim_begin = claim_begin_r;
  assign o_claim_start = claim_start_r;
  assign o_claim_round = round_r;
  assign o_claim_halt = halt_r;
  assign o_claim_abort = abort_r;
  assign o_claim_stopping_nxt = (state_nxt == SEQ_DRAIN) || (state_nxt == SEQ_ABANDON);
  assign o_sweep_start = sweep_start_r;
  assign o_sweep_mode = sweep_mode_r;
  assign o_sweep_claims = claims_r;
  assign o_sweep_late = late_r;
  assign o_unheld = unheld_r;
  assign o_free = free_r;
  assign o_walk_start = walk_start_r;
  assign o_walk_stop = reopened && ((state_r == SEQ_FIRST) || (state_r == SEQ_WALK));
  assign o_update_claims = claims_r;
  assign o_close_seen = close_seen_r;
  assign o_close_slot = close_slot_r;
  assign o_frame_k = next_k_r;
  assign o_stop_linked = (state_r == SEQ_FINISH) && (state_nxt == SEQ_IDLE) && !first_r && stop_r;
  assign o_distance = distance_r;
  assign o_idle = state_r == SEQ_IDLE;
  assign o_link_start = may_first || may_start;
  assign o_link_timed = (state_r != SEQ_IDLE) && (state_r != SEQ_FINISH);
  assign o_time_search = in_rounds;
  assign o_time_coast = state_r == SEQ_COAST;
  assign o_time_update = (state_r == SEQ_FIRST) || (state_r == SEQ_WALK);
  assign o_account = state_r == SEQ_ACCOUNT;
  assign o_late = late_r;
  assign o_skipped = skipped_r;
  assign o_lost = lost_r;
  assign o_stop = stop_r;
  assign o_count = count_r;
  assign o_detect_drops = detect_drops_r;

`ifndef SYNTHESIS
  a_one_phase_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {claim_start_r, sweep_start_r, walk_start_r}
  ))
  else $error("apv_tracks_seq two engines started together");

  a_stop_has_no_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop_r && (state_r != SEQ_IDLE) |-> !walk_r)
  else $error("apv_tracks_seq stop linking with an update pass");

  a_skip_reads_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      skipped_r && (state_r != SEQ_IDLE) |-> !walk_r && !claims_r)
  else $error("apv_tracks_seq skipped linking reads the store");

  a_reopen_cuts_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == SEQ_WALK) && reopened |-> o_walk_stop ##1 late_r && cut_r)
  else $error("apv_tracks_seq reopened slot did not cut the walk");

  a_reopen_stops_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == SEQ_FIRST) && reopened |-> o_walk_stop ##1 late_r)
  else $error("apv_tracks_seq reopened slot did not stop the first-frame pass");

  a_distance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) distance_r == latest_r - next_k_r)
  else $error("apv_tracks_seq frame distance register out of step");

  a_halt_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) halt_r == (state_r == SEQ_DRAIN))
  else $error("apv_tracks_seq halt flop out of step with the state");

  a_abort_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_r == (state_r == SEQ_ABANDON))
  else $error("apv_tracks_seq abort flop out of step with the state");

  // Record the geometry and gap of every frame as it closes, by its low frame bits, so that the
  // values a stop linking starts with can be checked long after the frame's slot was reused
  localparam int unsigned RECORD_W = 8;
  localparam int unsigned RECORDS = 1 << RECORD_W;

  logic         [ RECORDS-1:0] record_valid_r;
  logic         [ FRAME_W-1:0] record_frame_r [RECORDS];
  run_end_cfg_t                record_cfg_r   [RECORDS];
  logic         [RECORD_W-1:0] record_entry;
  logic                        stop_start_r;
  logic         [ FRAME_W-1:0] stop_frame_r;
  logic         [RECORD_W-1:0] stop_entry;

  assign record_entry = i_desc[close_slot_r].frame[RECORD_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_valid_r <= '0;
    end else if (close_seen_r) begin
      record_valid_r[record_entry] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (close_seen_r) begin
      record_frame_r[record_entry]      <= i_desc[close_slot_r].frame;
      record_cfg_r[record_entry].width  <= i_desc[close_slot_r].width;
      record_cfg_r[record_entry].height <= i_desc[close_slot_r].height;
      record_cfg_r[record_entry].gap    <= i_desc[close_slot_r].link.gap;
    end
  end

  // Note each stop linking as it starts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_start_r <= 1'b0;
    end else begin
      stop_start_r <= (state_r == SEQ_IDLE) && !may_first && may_start && i_last_k;
    end
  end

  always_ff @(posedge i_clk) begin
    stop_frame_r <= next_k_r;
  end

  assign stop_entry = stop_frame_r[RECORD_W-1:0];

  a_stop_cfg_recorded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stop_start_r && record_valid_r[stop_entry] &&
      (record_frame_r[stop_entry] == stop_frame_r) |->
      (ctx_r.width == record_cfg_r[stop_entry].width) &&
      (ctx_r.height == record_cfg_r[stop_entry].height) &&
      (gap_limit_r == record_cfg_r[stop_entry].gap))
  else
    $error(
        "apv_tracks_seq stop linking of frame %0d started with another frame's geometry or gap",
        stop_frame_r
    );

  a_stop_cfg_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == SEQ_IDLE) && may_start && i_last_k && (i_desc[slot_k].state == SLOT_CLOSED) &&
      (i_desc[slot_k].frame == next_k_r) |->
      (i_end_cfg_k.width == i_desc[slot_k].width) && (i_end_cfg_k.height == i_desc[slot_k].height) &&
      (i_end_cfg_k.gap == i_desc[slot_k].link.gap))
  else $error("apv_tracks_seq run end geometry or gap differs from its frame");

  // The count history and the deadline both assume that frames close in number order
  a_close_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      close_seen_r && started_r |-> i_desc[close_slot_r].frame == latest_r + 1'b1)
  else $error("apv_tracks_seq a frame closed out of number order");
`endif

endmodule
