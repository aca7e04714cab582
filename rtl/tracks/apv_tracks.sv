// Track table, linking and record output

module apv_tracks
  import apv_pkg::*;
  import apv_tracks_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = 1280,
    parameter int unsigned MAX_TRACKS = 8192
) (
    input logic i_clk,
    input logic i_rst_n,

    // Particle store descriptors
    input slot_desc_t [ SLOTS-1:0] i_desc,
    input logic                    i_close_valid,
    input logic       [SLOT_W-1:0] i_close_slot,

    // End of a run
    input logic               i_stop_valid,
    input logic [FRAME_W-1:0] i_stop_frame,
    input logic               i_stop_empty,

    // Search
    output link_ctx_t o_ctx,
    output logic      o_search_abort,
    input  logic      i_search_idle,
    output logic      o_job_valid,
    input  logic      i_job_ready,
    output job_t      o_job,

    // Assign
    output logic                      o_clear_valid,
    output logic        [COUNT_W-1:0] o_clear_count,
    input  logic                      i_clear_done,
    input  logic                      i_claim_applied,
    input  logic        [COUNT_W-1:0] i_held_count,
    output logic                      o_lookup_valid,
    input  logic                      i_lookup_ready,
    output lookup_req_t               o_lookup,
    input  logic                      i_lookup_rsp_valid,
    input  lookup_rsp_t               i_lookup_rsp,

    // Particle store port
    output logic    o_ps_req_valid,
    input  logic    i_ps_req_ready,
    output ps_req_t o_ps_req,
    input  logic    i_ps_rsp_valid,
    input  ps_rsp_t i_ps_rsp,

    // Record stream
    output logic        o_rec_tvalid,
    input  logic        i_rec_tready,
    output logic [63:0] o_rec_tdata,
    output logic        o_rec_tlast,

    output stat_evt_t                o_stat,
    output logic       [COUNT_W-1:0] o_live_tracks,
    output logic                     o_link_perf_valid,
    output link_perf_t               o_link_perf
);

  // Live track count, and its copy for the register block
  logic         [COUNT_W-1:0] live_tracks;
  logic         [COUNT_W-1:0] live_tracks_r;

  // Sequencer
  phase_e                     phase;
  logic         [FRAME_W-1:0] frame;
  logic                       mark;
  logic         [ SLOT_W-1:0] walk_slot;
  logic         [  DIM_W-1:0] width;
  logic         [  DIM_W-1:0] height;
  logic         [  GAP_W-1:0] gap_limit;
  logic                       claim_begin;
  logic                       claim_start;
  logic         [ROUND_W-1:0] claim_round;
  logic                       claim_halt;
  logic                       claim_abort;
  logic                       claim_stopping_nxt;
  logic                       claim_busy;
  logic                       sweep_start;
  sweep_mode_e                sweep_mode;
  logic                       sweep_claims;
  logic                       sweep_late;
  logic         [COUNT_W-1:0] unheld;
  logic         [COUNT_W-1:0] free;
  logic                       sweep_busy;
  logic                       walk_start;
  logic                       walk_stop;
  logic                       update_claims;
  logic                       walk_busy;
  logic                       update_busy;
  logic                       eob_push;
  logic                       drops_counted;
  logic                       stop_linked;

  // Batch unit
  logic                       close_seen;
  logic         [ SLOT_W-1:0] close_slot;
  logic         [FRAME_W-1:0] frame_k;
  logic         [FRAME_W-1:0] distance;
  logic                       known_k;
  logic                       known_k1;
  logic                       last_k;
  logic                       last_k1;
  logic         [COUNT_W-1:0] history_count_k;
  logic         [   DROP_W:0] history_drops_k;
  logic         [COUNT_W-1:0] history_count_k1;
  logic         [   DROP_W:0] history_drops_k1;
  run_end_cfg_t               end_cfg_k;
  logic                       link_idle;
  logic                       link_start;
  logic                       link_timed;
  logic                       time_search;
  logic                       time_coast;
  logic                       time_update;
  logic                       account;
  logic                       batch_late;
  logic                       batch_skipped;
  logic                       batch_lost;
  logic                       batch_stop;
  logic         [COUNT_W-1:0] batch_count;
  logic         [   DROP_W:0] detect_drops;
  rec_t                       eob_record;

  // Track table
  logic                       tab_valid;
  table_req_t                 tab_req;
  track_t                     tab_rdata;
  logic                       alloc_ok;
  logic         [  TRK_W-1:0] alloc_slot;
  logic         [  GEN_W-1:0] alloc_gen;
  logic                       table_full;
  logic         [COUNT_W-1:0] hwm;
  logic         [COUNT_W-1:0] one_point_r;
  logic         [COUNT_W-1:0] limit_established;
  logic         [COUNT_W-1:0] limit_one_point;

  // Engine ports
  logic                       claim_tab_valid;
  logic         [  TRK_W-1:0] claim_tab_slot;
  logic                       claim_lookup_valid;
  lookup_req_t                claim_lookup;
  logic                       sweep_tab_valid;
  table_req_t                 sweep_tab_req;
  logic                       sweep_lookup_valid;
  lookup_req_t                sweep_lookup;
  logic                       sweep_rec_push;
  rec_t                       sweep_record;
  logic                       end_lost;
  logic                       end_late;
  logic                       end_stop;
  logic                       end_one_point;
  logic                       update_tab_valid;
  table_req_t                 update_tab_req;
  logic                       update_lookup_valid;
  lookup_req_t                update_lookup;
  logic                       update_rec_push;
  rec_t                       update_record;
  logic                       trk_event;
  logic                       born_event;
  logic                       drop_table_event;
  logic                       promoted_event;

  // Walk path
  logic                       part_valid;
  logic                       part_pop;
  particle_t                  part;

  // Output
  logic                       out_push;
  rec_t                       out_record;
  logic                       out_room;

  // Look-up output stage
  logic                       lookup_valid;
  lookup_req_t                lookup;
  logic                       lookup_room;
  logic                       lookup_valid_r;
  lookup_req_t                lookup_r;

  logic                       in_claim;
  logic                       in_sweep;
  logic                       in_walk;

  assign in_claim = phase == PHASE_CLAIM;
  assign in_sweep = phase == PHASE_SWEEP;
  assign in_walk  = phase == PHASE_WALK;

  apv_tracks_seq #(
      .MAX_TRACKS(MAX_TRACKS)
  ) u_seq (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_desc              (i_desc),
      .i_close_valid       (i_close_valid),
      .i_close_slot        (i_close_slot),
      .o_close_seen        (close_seen),
      .o_close_slot        (close_slot),
      .o_frame_k           (frame_k),
      .o_distance          (distance),
      .i_known_k           (known_k),
      .i_known_k1          (known_k1),
      .i_last_k            (last_k),
      .i_last_k1           (last_k1),
      .i_count_k           (history_count_k),
      .i_drops_k           (history_drops_k),
      .i_count_k1          (history_count_k1),
      .i_drops_k1          (history_drops_k1),
      .i_end_cfg_k         (end_cfg_k),
      .o_ctx               (o_ctx),
      .o_search_abort      (o_search_abort),
      .i_search_idle       (i_search_idle),
      .o_clear_valid       (o_clear_valid),
      .o_clear_count       (o_clear_count),
      .i_clear_done        (i_clear_done),
      .i_held_count        (i_held_count),
      .o_phase             (phase),
      .o_frame             (frame),
      .o_mark              (mark),
      .o_walk_slot         (walk_slot),
      .o_width             (width),
      .o_height            (height),
      .o_gap_limit         (gap_limit),
      .o_claim_begin       (claim_begin),
      .o_claim_start       (claim_start),
      .o_claim_round       (claim_round),
      .o_claim_halt        (claim_halt),
      .o_claim_abort       (claim_abort),
      .o_claim_stopping_nxt(claim_stopping_nxt),
      .i_claim_busy        (claim_busy),
      .o_sweep_start       (sweep_start),
      .o_sweep_mode        (sweep_mode),
      .o_sweep_claims      (sweep_claims),
      .o_sweep_late        (sweep_late),
      .o_unheld            (unheld),
      .o_free              (free),
      .i_sweep_busy        (sweep_busy),
      .o_walk_start        (walk_start),
      .o_walk_stop         (walk_stop),
      .o_update_claims     (update_claims),
      .i_walk_busy         (walk_busy),
      .i_update_busy       (update_busy),
      .o_idle              (link_idle),
      .o_link_start        (link_start),
      .o_link_timed        (link_timed),
      .o_time_search       (time_search),
      .o_time_coast        (time_coast),
      .o_time_update       (time_update),
      .o_account           (account),
      .o_late              (batch_late),
      .o_skipped           (batch_skipped),
      .o_lost              (batch_lost),
      .o_stop              (batch_stop),
      .o_count             (batch_count),
      .o_detect_drops      (detect_drops),
      .i_out_room          (out_room),
      .i_drops_counted     (drops_counted),
      .o_eob_push          (eob_push),
      .o_stop_linked       (stop_linked),
      .i_live_tracks       (live_tracks)
  );

  apv_tracks_batch u_batch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_desc         (i_desc),
      .i_close_seen   (close_seen),
      .i_close_slot   (close_slot),
      .i_stop_valid   (i_stop_valid),
      .i_stop_frame   (i_stop_frame),
      .i_stop_empty   (i_stop_empty),
      .i_stop_linked  (stop_linked),
      .i_frame_k      (frame_k),
      .i_distance     (distance),
      .o_known_k      (known_k),
      .o_known_k1     (known_k1),
      .o_last_k       (last_k),
      .o_last_k1      (last_k1),
      .o_count_k      (history_count_k),
      .o_drops_k      (history_drops_k),
      .o_count_k1     (history_count_k1),
      .o_drops_k1     (history_drops_k1),
      .o_end_cfg_k    (end_cfg_k),
      .i_idle         (link_idle),
      .i_link_start   (link_start),
      .i_link_timed   (link_timed),
      .i_time_search  (time_search),
      .i_time_coast   (time_coast),
      .i_time_update  (time_update),
      .i_account      (account),
      .i_late         (batch_late),
      .i_skipped      (batch_skipped),
      .i_lost         (batch_lost),
      .i_stop         (batch_stop),
      .i_frame        (frame),
      .i_count        (batch_count),
      .i_detect_drops (detect_drops),
      .i_trk          (trk_event),
      .i_born         (born_event),
      .i_drop_table   (drop_table_event),
      .i_end_lost     (end_lost),
      .i_end_late     (end_late),
      .i_end_stop     (end_stop),
      .i_eob_push     (eob_push),
      .o_drops_counted(drops_counted),
      .o_eob          (eob_record),
      .o_stat         (o_stat),
      .i_live_tracks  (live_tracks),
      .o_perf_valid   (o_link_perf_valid),
      .o_perf         (o_link_perf)
  );

  apv_tracks_table #(
      .MAX_TRACKS(MAX_TRACKS)
  ) u_table (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req_valid (tab_valid),
      .i_req       (tab_req),
      .o_rdata     (tab_rdata),
      .o_alloc_ok  (alloc_ok),
      .o_alloc_slot(alloc_slot),
      .o_alloc_gen (alloc_gen),
      .o_full      (table_full),
      .o_hwm       (hwm),
      .o_live      (live_tracks)
  );

  // Send the live count from a flop, because the table forms it from two registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_tracks_r <= '0;
    end else begin
      live_tracks_r <= live_tracks;
    end
  end

  assign o_live_tracks = live_tracks_r;

  // Count the live one-point tracks, so that a round skips a kind with no track
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      one_point_r <= '0;
    end else begin
      one_point_r <= one_point_r + COUNT_W'(born_event) - COUNT_W'(promoted_event) -
          COUNT_W'(end_one_point);
    end
  end

  apv_tracks_claim u_claim (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_begin            (claim_begin),
      .i_start            (claim_start),
      .i_round            (claim_round),
      .i_halt             (claim_halt),
      .i_abort            (claim_abort),
      .i_stopping_nxt     (claim_stopping_nxt),
      .o_busy             (claim_busy),
      .i_hwm              (hwm),
      .i_has_established  (live_tracks != one_point_r),
      .i_has_one_point    (one_point_r != '0),
      .o_tab_valid        (claim_tab_valid),
      .o_tab_slot         (claim_tab_slot),
      .i_tab_rdata        (tab_rdata),
      .o_lookup_valid     (claim_lookup_valid),
      .i_lookup_ready     (lookup_room && in_claim),
      .o_lookup           (claim_lookup),
      .i_lookup_rsp_valid (i_lookup_rsp_valid && in_claim),
      .i_lookup_rsp       (i_lookup_rsp),
      .o_job_valid        (o_job_valid),
      .i_job_ready        (i_job_ready),
      .o_job              (o_job),
      .i_claim_applied    (i_claim_applied),
      .o_limit_established(limit_established),
      .o_limit_one_point  (limit_one_point)
  );

  apv_tracks_sweep u_sweep (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_start            (sweep_start),
      .i_mode             (sweep_mode),
      .o_busy             (sweep_busy),
      .i_hwm              (hwm),
      .i_claims           (sweep_claims),
      .i_late             (sweep_late),
      .i_limit_established(limit_established),
      .i_limit_one_point  (limit_one_point),
      .i_unheld           (unheld),
      .i_free             (free),
      .i_gap_limit        (gap_limit),
      .i_width            (width),
      .i_height           (height),
      .i_frame            (frame),
      .i_mark             (mark),
      .o_tab_valid        (sweep_tab_valid),
      .o_tab_req          (sweep_tab_req),
      .i_tab_rdata        (tab_rdata),
      .o_lookup_valid     (sweep_lookup_valid),
      .i_lookup_ready     (lookup_room && in_sweep),
      .o_lookup           (sweep_lookup),
      .i_lookup_rsp_valid (i_lookup_rsp_valid && in_sweep),
      .i_lookup_rsp       (i_lookup_rsp),
      .i_out_room         (out_room),
      .o_rec_push         (sweep_rec_push),
      .o_rec              (sweep_record),
      .o_end_lost         (end_lost),
      .o_end_late         (end_late),
      .o_end_stop         (end_stop),
      .o_end_one_point    (end_one_point)
  );

  apv_tracks_walk u_walk (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (walk_start),
      .i_stop        (walk_stop),
      .o_busy        (walk_busy),
      .i_slot        (walk_slot),
      .i_width       (width),
      .i_height      (height),
      .o_ps_req_valid(o_ps_req_valid),
      .i_ps_req_ready(i_ps_req_ready),
      .o_ps_req      (o_ps_req),
      .i_ps_rsp_valid(i_ps_rsp_valid),
      .i_ps_rsp      (i_ps_rsp),
      .o_part_valid  (part_valid),
      .i_part_pop    (part_pop),
      .o_part        (part)
  );

  apv_tracks_update u_update (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (walk_start),
      .i_claims          (update_claims),
      .o_busy            (update_busy),
      .i_frame           (frame),
      .i_mark            (mark),
      .i_part_valid      (part_valid),
      .o_part_pop        (part_pop),
      .i_part            (part),
      .o_lookup_valid    (update_lookup_valid),
      .i_lookup_ready    (lookup_room && in_walk),
      .o_lookup          (update_lookup),
      .i_lookup_rsp_valid(i_lookup_rsp_valid && in_walk),
      .i_lookup_rsp      (i_lookup_rsp),
      .o_tab_valid       (update_tab_valid),
      .o_tab_req         (update_tab_req),
      .i_tab_rdata       (tab_rdata),
      .i_alloc_ok        (alloc_ok),
      .i_alloc_slot      (alloc_slot),
      .i_alloc_gen       (alloc_gen),
      .i_table_full      (table_full),
      .i_out_room        (out_room),
      .o_rec_push        (update_rec_push),
      .o_rec             (update_record),
      .o_trk             (trk_event),
      .o_born            (born_event),
      .o_drop_table      (drop_table_event),
      .o_promoted        (promoted_event)
  );

  // Give the table and the look-up port to the engine of the current phase
  always_comb begin
    tab_valid = 1'b0;
    tab_req = '0;
    tab_req.op = TABLE_READ;
    tab_req.slot = claim_tab_slot;
    lookup_valid = 1'b0;
    lookup = claim_lookup;
    case (phase)
      PHASE_CLAIM: begin
        tab_valid = claim_tab_valid;
        lookup_valid = claim_lookup_valid;
      end
      PHASE_SWEEP: begin
        tab_valid = sweep_tab_valid;
        tab_req = sweep_tab_req;
        lookup_valid = sweep_lookup_valid;
        lookup = sweep_lookup;
      end
      PHASE_WALK: begin
        tab_valid = update_tab_valid;
        tab_req = update_tab_req;
        lookup_valid = update_lookup_valid;
        lookup = update_lookup;
      end
      default: begin
      end
    endcase
  end

  // Register the look-up port. A request waits in the stage until the claim table takes it, and
  // the engine that made it stays in its phase until the answer returns.
  assign lookup_room = !lookup_valid_r || i_lookup_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r <= 1'b0;
    end else if (lookup_room) begin
      lookup_valid_r <= lookup_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lookup_room) begin
      lookup_r <= lookup;
    end
  end

  assign o_lookup_valid = lookup_valid_r;
  assign o_lookup = lookup_r;

  // Merge the record sources, only one of which is active
  always_comb begin
    out_push   = sweep_rec_push || update_rec_push || eob_push;
    out_record = eob_record;
    if (sweep_rec_push) begin
      out_record = sweep_record;
    end else if (update_rec_push) begin
      out_record = update_record;
    end
  end

  apv_tracks_out u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (out_push),
      .i_record    (out_record),
      .o_room      (out_room),
      .o_rec_tvalid(o_rec_tvalid),
      .i_rec_tready(i_rec_tready),
      .o_rec_tdata (o_rec_tdata),
      .o_rec_tlast (o_rec_tlast)
  );

`ifndef SYNTHESIS
  logic in_linking;

  assign in_linking = phase != PHASE_NONE;

  a_one_record_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {sweep_rec_push, update_rec_push, eob_push}
  ))
  else $error("apv_tracks two record sources in one cycle");

  a_one_table_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {claim_tab_valid, sweep_tab_valid, update_tab_valid}
  ))
  else $error("apv_tracks two engines on the track table");

  a_engine_in_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (claim_tab_valid -> in_claim) && (sweep_tab_valid -> in_sweep) &&
      (update_tab_valid -> in_walk))
  else $error("apv_tracks engine used the table outside its phase");

  a_ctx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_linking && $past(
      in_linking
  ) |-> $stable(
      o_ctx
  ))
  else $error("apv_tracks context changed during a linking");

  a_one_point_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) one_point_r <= live_tracks)
  else $error("apv_tracks more one-point tracks than live tracks");

  a_stop_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eob_push && eob_record[REC_W-6] |-> live_tracks == '0 && one_point_r == '0)
  else $error("apv_tracks live tracks left after the stop batch");

  a_walk_slot_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ps_req_valid |-> in_walk && (o_ps_req.slot == walk_slot))
  else $error("apv_tracks store read outside the walk");

  // Answers go to the engine of the phase that asked
  phase_e       lookup_phase_r;
  logic   [3:0] lookup_owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_phase_r <= PHASE_NONE;
      lookup_owed_r  <= '0;
    end else begin
      if (lookup_room && lookup_valid) begin
        lookup_phase_r <= phase;
      end
      lookup_owed_r <= lookup_owed_r + 4'(o_lookup_valid && i_lookup_ready) -
          4'(i_lookup_rsp_valid);
    end
  end

  a_lookup_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lookup_valid && !i_lookup_ready |=> o_lookup_valid && $stable(
      o_lookup
  ))
  else $error("apv_tracks look-up dropped or changed under back-pressure");

  a_lookup_own_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lookup_valid |-> lookup_phase_r == phase)
  else $error("apv_tracks look-up waits in the port after its phase ended");

  a_lookup_answer_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_rsp_valid |-> lookup_owed_r != '0)
  else $error("apv_tracks look-up answer without a request");

  a_lookup_phase_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase != $past(
      phase
  ) |-> lookup_owed_r == '0 && !o_lookup_valid)
  else $error("apv_tracks phase changed with a look-up outstanding");

  a_width_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_linking |-> 32'(o_ctx.width) <= MAX_WIDTH)
  else $error("apv_tracks linking width above MAX_WIDTH");
`endif

endmodule
