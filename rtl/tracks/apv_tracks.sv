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

    // End of an epoch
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
    input  logic      i_birth_valid,
    output logic      o_birth_ready,
    input  birth_t    i_birth,

    // Assign
    output logic                      o_clear_valid,
    output logic        [COUNT_W-1:0] o_clear_count,
    input  logic                      i_clear_done,
    input  logic                      i_claim_applied,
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

  // Sequencer
  phase_e                    phase;
  logic                      abort;
  logic                      mark;
  logic        [  GAP_W-1:0] gap_limit;
  logic        [FRAME_W-1:0] frame_k1;
  logic                      claim_start;
  logic        [ROUND_W-1:0] claim_round;
  logic                      claim_busy;
  logic                      sweep_start;
  sweep_mode_e               sweep_mode;
  logic                      sweep_busy;
  logic                      walk_start;
  logic                      walk_busy;
  logic                      walk_idle;
  logic                      rob_busy;
  logic                      commit_busy;
  logic                      eob_push;
  rec_t                      eob_record;

  // Track table
  logic                      tab_valid;
  table_req_t                tab_req;
  track_t                    tab_rdata;
  logic                      alloc_ok;
  logic        [  TRK_W-1:0] alloc_slot;
  logic        [  GEN_W-1:0] alloc_gen;
  logic                      table_full;
  logic        [COUNT_W-1:0] hwm;

  // Engine ports
  logic                      claim_tab_valid;
  table_req_t                claim_tab_req;
  logic                      claim_lookup_valid;
  lookup_req_t               claim_lookup;
  logic                      claim_job_valid;
  job_t                      claim_job;
  logic                      sweep_tab_valid;
  table_req_t                sweep_tab_req;
  logic                      sweep_lookup_valid;
  lookup_req_t               sweep_lookup;
  logic                      sweep_rec_push;
  rec_t                      sweep_record;
  logic                      end_lost;
  logic                      end_late;
  logic                      end_stop;
  logic                      rob_lookup_valid;
  lookup_req_t               rob_lookup;
  logic                      rob_job_valid;
  job_t                      rob_job;
  logic                      commit_tab_valid;
  table_req_t                commit_tab_req;
  logic                      commit_rec_push;
  rec_t                      commit_record;
  logic                      trk_event;
  logic                      born_event;
  logic                      drop_table_event;

  // Walk path
  logic                      part_valid;
  logic                      part_pop;
  particle_t                 part;
  logic                      set_valid;
  set_req_t                  set_req;
  logic                      set_room;
  logic        [  SEQ_W-1:0] set_k_seq;
  logic                      head_valid;
  rob_entry_t                head;
  logic                      retire;
  logic                      rejob;

  // Output
  logic                      out_push;
  rec_t                      out_record;
  logic                      out_room;

  logic                      in_claim;
  logic                      in_sweep;
  logic                      in_walk;
  logic                      k1_reopened;

  assign in_claim = phase == PHASE_CLAIM;
  assign in_sweep = phase == PHASE_SWEEP;
  assign in_walk = phase == PHASE_WALK;

  // Watch frame k+1's slot, which a short frame k+4 can reopen while a late walk still drains
  assign k1_reopened = (i_desc[o_ctx.slot_k1].state != SLOT_CLOSED) ||
      (i_desc[o_ctx.slot_k1].frame != frame_k1);

  apv_tracks_seq u_seq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_desc        (i_desc),
      .i_close_valid (i_close_valid),
      .i_close_slot  (i_close_slot),
      .i_stop_valid  (i_stop_valid),
      .i_stop_frame  (i_stop_frame),
      .i_stop_empty  (i_stop_empty),
      .o_ctx         (o_ctx),
      .o_search_abort(o_search_abort),
      .i_search_idle (i_search_idle),
      .o_clear_valid (o_clear_valid),
      .o_clear_count (o_clear_count),
      .i_clear_done  (i_clear_done),
      .o_phase       (phase),
      .o_abort       (abort),
      .o_mark        (mark),
      .o_gap_limit   (gap_limit),
      .o_frame_k1    (frame_k1),
      .o_claim_start (claim_start),
      .o_claim_round (claim_round),
      .i_claim_busy  (claim_busy),
      .o_sweep_start (sweep_start),
      .o_sweep_mode  (sweep_mode),
      .i_sweep_busy  (sweep_busy),
      .o_walk_start  (walk_start),
      .i_walk_busy   (walk_busy),
      .i_rob_busy    (rob_busy),
      .i_commit_busy (commit_busy),
      .i_walk_idle   (walk_idle),
      .i_trk         (trk_event),
      .i_born        (born_event),
      .i_drop_table  (drop_table_event),
      .i_end_lost    (end_lost),
      .i_end_late    (end_late),
      .i_end_stop    (end_stop),
      .i_out_room    (out_room),
      .o_eob_push    (eob_push),
      .o_eob         (eob_record),
      .o_stat        (o_stat),
      .i_live_tracks (o_live_tracks),
      .o_perf_valid  (o_link_perf_valid),
      .o_perf        (o_link_perf)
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
      .o_live      (o_live_tracks)
  );

  apv_tracks_claim u_claim (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (claim_start),
      .i_round           (claim_round),
      .i_abort           (abort),
      .o_busy            (claim_busy),
      .i_hwm             (hwm),
      .o_tab_valid       (claim_tab_valid),
      .o_tab_req         (claim_tab_req),
      .i_tab_rdata       (tab_rdata),
      .o_lookup_valid    (claim_lookup_valid),
      .i_lookup_ready    (i_lookup_ready && in_claim),
      .o_lookup          (claim_lookup),
      .i_lookup_rsp_valid(i_lookup_rsp_valid),
      .i_lookup_rsp      (i_lookup_rsp),
      .o_job_valid       (claim_job_valid),
      .i_job_ready       (i_job_ready && in_claim),
      .o_job             (claim_job),
      .i_claim_applied   (i_claim_applied)
  );

  apv_tracks_sweep u_sweep (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (sweep_start),
      .i_mode            (sweep_mode),
      .i_abort           (abort),
      .o_busy            (sweep_busy),
      .i_hwm             (hwm),
      .i_mark            (mark),
      .i_none_held       (o_ctx.empty_k1),
      .i_gap_limit       (gap_limit),
      .i_width           (o_ctx.width),
      .i_height          (o_ctx.height),
      .i_frame           (frame_k1),
      .o_tab_valid       (sweep_tab_valid),
      .o_tab_req         (sweep_tab_req),
      .i_tab_rdata       (tab_rdata),
      .o_lookup_valid    (sweep_lookup_valid),
      .i_lookup_ready    (i_lookup_ready && in_sweep),
      .o_lookup          (sweep_lookup),
      .i_lookup_rsp_valid(i_lookup_rsp_valid),
      .i_lookup_rsp      (i_lookup_rsp),
      .i_out_room        (out_room),
      .o_rec_push        (sweep_rec_push),
      .o_rec             (sweep_record),
      .o_end_lost        (end_lost),
      .o_end_late        (end_late),
      .o_end_stop        (end_stop)
  );

  apv_tracks_walk u_walk (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (walk_start),
      .i_abort       (abort),
      .i_k1_reopened (k1_reopened),
      .o_busy        (walk_busy),
      .o_idle        (walk_idle),
      .i_slot_k      (o_ctx.slot_k),
      .i_slot_k1     (o_ctx.slot_k1),
      .i_width       (o_ctx.width),
      .i_height      (o_ctx.height),
      .o_ps_req_valid(o_ps_req_valid),
      .i_ps_req_ready(i_ps_req_ready),
      .o_ps_req      (o_ps_req),
      .i_ps_rsp_valid(i_ps_rsp_valid),
      .i_ps_rsp      (i_ps_rsp),
      .o_part_valid  (part_valid),
      .i_part_pop    (part_pop),
      .o_part        (part),
      .i_set_valid   (set_valid),
      .i_set         (set_req),
      .o_set_room    (set_room),
      .o_set_k_seq   (set_k_seq)
  );

  apv_tracks_rob u_rob (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_abort           (abort),
      .o_busy            (rob_busy),
      .i_part_valid      (part_valid),
      .o_part_pop        (part_pop),
      .i_part            (part),
      .o_lookup_valid    (rob_lookup_valid),
      .i_lookup_ready    (i_lookup_ready && in_walk),
      .o_lookup          (rob_lookup),
      .i_lookup_rsp_valid(i_lookup_rsp_valid),
      .i_lookup_rsp      (i_lookup_rsp),
      .o_job_valid       (rob_job_valid),
      .i_job_ready       (i_job_ready && in_walk),
      .o_job             (rob_job),
      .i_birth_valid     (i_birth_valid),
      .o_birth_ready     (o_birth_ready),
      .i_birth           (i_birth),
      .i_set_k_seq       (set_k_seq),
      .o_head_valid      (head_valid),
      .o_head            (head),
      .i_retire          (retire),
      .i_rejob           (rejob)
  );

  apv_tracks_commit u_commit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (walk_start),
      .i_abort     (abort),
      .o_busy      (commit_busy),
      .i_frame_k   (o_ctx.frame_k),
      .i_frame_k1  (frame_k1),
      .i_slot_k    (o_ctx.slot_k),
      .i_slot_k1   (o_ctx.slot_k1),
      .i_mark      (mark),
      .i_head_valid(head_valid),
      .i_head      (head),
      .o_retire    (retire),
      .o_rejob     (rejob),
      .o_tab_valid (commit_tab_valid),
      .o_tab_req   (commit_tab_req),
      .i_tab_rdata (tab_rdata),
      .i_alloc_ok  (alloc_ok),
      .i_alloc_slot(alloc_slot),
      .i_alloc_gen (alloc_gen),
      .i_table_full(table_full),
      .i_out_room  (out_room),
      .o_rec_push  (commit_rec_push),
      .o_rec       (commit_record),
      .i_set_room  (set_room),
      .o_set_valid (set_valid),
      .o_set       (set_req),
      .o_trk       (trk_event),
      .o_born      (born_event),
      .o_drop_table(drop_table_event)
  );

  // Give the shared ports to the engine of the current phase
  always_comb begin
    tab_valid = 1'b0;
    tab_req = claim_tab_req;
    o_lookup_valid = 1'b0;
    o_lookup = claim_lookup;
    o_job_valid = 1'b0;
    o_job = claim_job;
    case (phase)
      PHASE_CLAIM: begin
        tab_valid = claim_tab_valid;
        o_lookup_valid = claim_lookup_valid;
        o_job_valid = claim_job_valid;
      end
      PHASE_SWEEP: begin
        tab_valid = sweep_tab_valid;
        tab_req = sweep_tab_req;
        o_lookup_valid = sweep_lookup_valid;
        o_lookup = sweep_lookup;
      end
      PHASE_WALK: begin
        tab_valid = commit_tab_valid;
        tab_req = commit_tab_req;
        o_lookup_valid = rob_lookup_valid;
        o_lookup = rob_lookup;
        o_job_valid = rob_job_valid;
        o_job = rob_job;
      end
      default: begin
      end
    endcase
  end

  // Merge the record sources, only one of which is active
  always_comb begin
    out_push   = sweep_rec_push || commit_rec_push || eob_push;
    out_record = eob_record;
    if (sweep_rec_push) begin
      out_record = sweep_record;
    end else if (commit_rec_push) begin
      out_record = commit_record;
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
  logic deadline_seen_r;
  logic in_linking;

  // Remember that frame k+3 closed during this linking
  assign in_linking = phase != PHASE_NONE;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deadline_seen_r <= 1'b0;
    end else if (!in_linking) begin
      deadline_seen_r <= 1'b0;
    end else if (i_close_valid && (i_close_slot == o_ctx.slot_k - 1'b1)) begin
      deadline_seen_r <= 1'b1;
    end
  end

  a_deadline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (deadline_seen_r || (in_linking && i_close_valid && (i_close_slot == o_ctx.slot_k - 1'b1)))
      |-> !(o_ps_req_valid && (o_ps_req.op != PS_SET || o_ps_req.slot == o_ctx.slot_k)))
  else $error("apv_tracks store read after frame k+3 closed");

  a_one_record_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {sweep_rec_push, commit_rec_push, eob_push}
  ))
  else $error("apv_tracks two record sources in one cycle");

  a_one_table_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {claim_tab_valid, sweep_tab_valid, commit_tab_valid}
  ))
  else $error("apv_tracks two engines on the track table");

  a_ctx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_linking && $past(
      in_linking
  ) |-> $stable(
      o_ctx
  ))
  else $error("apv_tracks context changed during a linking");

  a_stop_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eob_push && eob_record[REC_W-6] |-> o_live_tracks == '0)
  else $error("apv_tracks live tracks left after the stop batch");

  a_empty_frame_unread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_linking && o_ctx.empty_k1 |-> !o_ps_req_valid || o_ps_req.slot != o_ctx.slot_k1)
  else $error("apv_tracks read of an empty frame");

  a_width_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_linking |-> 32'(o_ctx.width) <= MAX_WIDTH)
  else $error("apv_tracks linking width above MAX_WIDTH");
`endif

endmodule
