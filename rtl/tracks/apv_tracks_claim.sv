// Claim round pass

module apv_tracks_claim
  import apv_pkg::*;
  import apv_tracks_pkg::*;
#(
    parameter int unsigned JOB_DEPTH = 4
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_start,
    input  logic [ROUND_W-1:0] i_round,
    input  logic               i_abort,
    output logic               o_busy,
    input  logic [COUNT_W-1:0] i_hwm,

    // Track table
    output logic       o_tab_valid,
    output table_req_t o_tab_req,
    input  track_t     i_tab_rdata,

    // Round state look-up
    output logic        o_lookup_valid,
    input  logic        i_lookup_ready,
    output lookup_req_t o_lookup,
    input  logic        i_lookup_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // The claim entry half serves the walk
    input  lookup_rsp_t i_lookup_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Search jobs
    output logic o_job_valid,
    input  logic i_job_ready,
    output job_t o_job,
    input  logic i_claim_applied
);

  localparam int unsigned FIFO_COUNT_W = $clog2(JOB_DEPTH + 1);

  logic                      active_r;
  logic                      active_nxt;
  logic   [     ROUND_W-1:0] round_r;
  logic   [     COUNT_W-1:0] index_r;
  logic   [     COUNT_W-1:0] index_nxt;
  logic   [     COUNT_W-1:0] issued_r;
  logic   [     COUNT_W-1:0] issued_nxt;
  logic   [     COUNT_W-1:0] applied_r;
  logic   [     COUNT_W-1:0] applied_nxt;
  logic                      stage1_valid_r;
  logic   [       TRK_W-1:0] stage1_track_r;
  logic                      stage2_valid_r;
  logic   [       TRK_W-1:0] stage2_track_r;
  /* verilator lint_off UNUSEDSIGNAL */  // Age, gap and generation do not go to search
  track_t                    stage2_entry_r;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                      pass_left;
  logic                      credit;
  logic                      issue;
  logic                      needs_state;
  logic                      pending;
  logic                      push;
  job_t                      push_job;
  logic                      fifo_full;
  logic                      fifo_empty;
  logic                      fifo_pop;
  logic   [FIFO_COUNT_W-1:0] fifo_count;
  logic                      drained;
  logic                      finished;

  assign needs_state = round_r != 2'd1;
  assign pass_left = index_r < i_hwm;

  // Reserve job FIFO space for every read in flight
  assign credit = (32'(fifo_count) + 32'(stage1_valid_r) + 32'(stage2_valid_r)) < JOB_DEPTH;
  assign issue = active_r && !i_abort && pass_left && credit && (!needs_state || i_lookup_ready);

  // Read the track and its round state together
  always_comb begin
    o_tab_valid = issue;
    o_tab_req = '0;
    o_tab_req.op = TABLE_READ;
    o_tab_req.slot = TRK_W'(index_r);
    o_lookup_valid = active_r && !i_abort && pass_left && credit && needs_state;
    o_lookup.kind = LOOKUP_STATE;
    o_lookup.index = PART_W'(index_r);
  end

  // Pick the tracks that claim in this round
  always_comb begin
    case (round_r)
      2'd1: pending = 1'b1;
      2'd2: pending = i_lookup_rsp.state.pend2;
      default: pending = i_lookup_rsp.state.pend3;
    endcase
    push = stage2_valid_r && stage2_entry_r.valid && pending && !i_abort;
    push_job = '0;
    push_job.kind = JOB_TRACK;
    push_job.track = stage2_track_r;
    push_job.round = round_r;
    push_job.rank = (round_r == 2'd1) ? '0 : i_lookup_rsp.state.rank + 1'b1;
    push_job.px = stage2_entry_r.px;
    push_job.py = {1'b0, stage2_entry_r.py};
    push_job.vx = stage2_entry_r.vx;
    push_job.vy = stage2_entry_r.vy;
  end

  apv_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (push_job),
      .o_full (fifo_full),
      .i_pop  (fifo_pop),
      .o_data (o_job),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  // Drop queued jobs on abort
  assign o_job_valid = !fifo_empty && !i_abort;
  assign fifo_pop = !fifo_empty && (i_abort || i_job_ready);

  assign drained = !stage1_valid_r && !stage2_valid_r && fifo_empty;
  assign finished = active_r && drained && (i_abort || (!pass_left && (applied_r == issued_r)));
  assign o_busy = active_r || i_start;

  // Step the pass and count jobs against applied claims
  always_comb begin
    active_nxt  = active_r;
    index_nxt   = index_r;
    issued_nxt  = issued_r;
    applied_nxt = applied_r;
    if (i_start) begin
      active_nxt  = 1'b1;
      index_nxt   = '0;
      issued_nxt  = '0;
      applied_nxt = '0;
    end else begin
      if (issue) begin
        index_nxt = index_r + 1'b1;
      end
      if (o_job_valid && i_job_ready) begin
        issued_nxt = issued_r + 1'b1;
      end
      if (i_claim_applied && active_r) begin
        applied_nxt = applied_r + 1'b1;
      end
      if (finished) begin
        active_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      round_r <= 2'd1;
      index_r <= '0;
      issued_r <= '0;
      applied_r <= '0;
      stage1_valid_r <= 1'b0;
      stage2_valid_r <= 1'b0;
    end else begin
      active_r  <= active_nxt;
      index_r   <= index_nxt;
      issued_r  <= issued_nxt;
      applied_r <= applied_nxt;
      if (i_start) begin
        round_r <= i_round;
      end
      stage1_valid_r <= issue;
      stage2_valid_r <= stage1_valid_r;
    end
  end

  // Align the table word with the look-up response
  always_ff @(posedge i_clk) begin
    stage1_track_r <= TRK_W'(index_r);
    stage2_track_r <= stage1_track_r;
    stage2_entry_r <= i_tab_rdata;
  end

`ifndef SYNTHESIS
  a_state_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage2_valid_r && needs_state |-> i_lookup_rsp_valid)
  else $error("apv_tracks_claim round state missing");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !fifo_full)
  else $error("apv_tracks_claim job FIFO overflow");

  a_applied_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r && !i_abort |-> applied_r <= issued_r)
  else $error("apv_tracks_claim more claims applied than jobs issued");

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready && !i_abort |=> $stable(
      o_job
  ) || i_abort)
  else $error("apv_tracks_claim job changed under back-pressure");
`endif

endmodule
