// Search lane

module apv_search_lane
  import apv_pkg::*;
  import apv_search_pkg::*;
#(
    parameter int unsigned CONTEXTS = SEARCH_CONTEXTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Linking context and derived radii
    input  link_ctx_t                    i_ctx,
    input  logic      [    RADIUS_W-1:0] i_radius1,
    input  logic      [    RADIUS_W-1:0] i_radius2,
    input  logic      [    RADIUS_W-1:0] i_radius_birth,
    input  logic      [      BINX_W-1:0] i_bins_x_last,
    input  logic      [      BINY_W-1:0] i_bins_y_last,
    input  logic      [CAND_COUNT_W-1:0] i_track_cap,
    input  logic                         i_abort,
    output logic                         o_idle,

    // Jobs
    input  logic i_job_valid,
    output logic o_job_ready,
    input  job_t i_job,

    // Results
    output logic   o_claim_valid,
    input  logic   i_claim_ready,
    output claim_t o_claim,
    output logic   o_birth_valid,
    input  logic   i_birth_ready,
    output birth_t o_birth,

    // Store port
    output logic    o_ps_req_valid,
    input  logic    i_ps_req_ready,
    output ps_req_t o_ps_req,
    input  logic    i_ps_rsp_valid,
    input  ps_rsp_t i_ps_rsp
);

  localparam int unsigned INDEX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;

  ctx_t                              ctx_r           [CONTEXTS];
  ctx_t                              ctx_nxt         [CONTEXTS];
  pending_t    [PS_READ_LATENCY-1:0] pending_r;
  pending_t    [PS_READ_LATENCY-1:0] pending_nxt;

  // Arbitration
  logic        [       CONTEXTS-1:0] free_mask;
  logic        [       CONTEXTS-1:0] issue_request;
  logic        [       CONTEXTS-1:0] compute_request;
  logic        [       CONTEXTS-1:0] finish_request;
  logic                              free_valid;
  logic        [        INDEX_W-1:0] free_index;
  logic                              issue_valid;
  logic        [        INDEX_W-1:0] issue_index;
  logic                              compute_valid;
  logic        [        INDEX_W-1:0] compute_index;
  logic        [       CONTEXTS-1:0] compute_open;
  logic                              pick_valid;
  logic        [        INDEX_W-1:0] pick_index;
  logic                              pick_valid_r;
  logic        [        INDEX_W-1:0] pick_index_r;
  ctx_t                              pick_ctx_r;
  logic                              finish_valid;
  logic        [        INDEX_W-1:0] finish_index;
  logic                              issue_take;
  ps_req_t                           request;
  logic                              request_valid_r;
  ps_req_t                           request_r;
  logic        [          CTX_W-1:0] request_ctx_r;
  logic                              request_room;
  logic                              request_sent;
  logic                              finish_take;
  logic                              accept;
  logic                              pending_any;

  // Responses and distances
  pending_t                          response;
  logic        [        INDEX_W-1:0] response_index;
  logic                              response_live;
  logic                              sample_valid;
  sample_t                           sample;
  logic signed [            Q_W-1:0] sample_qx;
  logic signed [            Q_W-1:0] sample_qy;
  logic                              update_valid;
  update_t                           update;
  logic        [       CONTEXTS-1:0] busy;
  logic                              ahead_valid;
  logic        [          CTX_W-1:0] ahead_ctx;
  logic        [     CAND_SEL_W-1:0] ahead_sel;
  logic        [        INDEX_W-1:0] ahead_index;
  keys_t                             dist_keys_r;

  // Frame number, geometry and max_cand are used above the lanes
  logic                              unused_ctx;

  // Ranking
  logic                              rank_ready;
  result_t                           result;
  logic                              rank_empty;

  assign unused_ctx = ^i_ctx;

  // Find free, requesting, computing and finished contexts
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      free_mask[c] = (ctx_r[c].state == CTX_FREE);
      issue_request[c]   = (ctx_r[c].state == CTX_HEAD) || (ctx_r[c].state == CTX_REC)
                        || (ctx_r[c].state == CTX_LINK);
      compute_request[c] = (ctx_r[c].state == CTX_SETUP) || (ctx_r[c].state == CTX_BOX)
                        || (ctx_r[c].state == CTX_CAND) || (ctx_r[c].state == CTX_CAND_ADD)
                        || (ctx_r[c].state == CTX_NEXT)
                        || ((ctx_r[c].state == CTX_DRAIN) && !busy[c]);
      finish_request[c] = (ctx_r[c].state == CTX_FINISH);
    end
  end

  // Take the lowest free context for a new job
  always_comb begin
    free_valid = 1'b0;
    free_index = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (free_mask[c]) begin
        free_valid = 1'b1;
        free_index = INDEX_W'(c);
      end
    end
  end

  assign o_job_ready = free_valid;
  assign accept      = i_job_valid && free_valid;

  apv_search_arb #(
      .N(CONTEXTS)
  ) u_issue_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(issue_request),
      .i_advance(issue_take),
      .o_valid  (issue_valid),
      .o_index  (issue_index)
  );

  // Pick the next arithmetic step a cycle ahead to keep the arbiter out of the adder path
  always_comb begin
    compute_open = compute_request;
    if (pick_valid_r) begin
      compute_open[pick_index_r] = 1'b0;
    end
  end

  apv_search_arb #(
      .N(CONTEXTS)
  ) u_compute_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(compute_open),
      .i_advance(pick_valid),
      .o_valid  (pick_valid),
      .o_index  (pick_index)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else begin
      pick_valid_r <= pick_valid && !i_abort;
    end
  end

  // Copy the picked context into a register for the step to read. Nothing else writes a
  // context while it waits for an arithmetic step.
  always_ff @(posedge i_clk) begin
    pick_index_r <= pick_index;
    if (pick_valid) begin
      pick_ctx_r <= ctx_r[pick_index];
    end
  end

  assign compute_valid = pick_valid_r && compute_request[pick_index_r];
  assign compute_index = pick_index_r;

  apv_search_arb #(
      .N(CONTEXTS)
  ) u_finish_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(finish_request),
      .i_advance(finish_take),
      .o_valid  (finish_valid),
      .o_index  (finish_index)
  );

  // Form the store request of the granted context
  always_comb begin
    request = '0;
    unique case (ctx_r[issue_index].frame)
      WALK_K:  request.slot = i_ctx.slot_k;
      WALK_K1: request.slot = i_ctx.slot_k1;
      default: request.slot = i_ctx.slot_k2;
    endcase
    if (ctx_r[issue_index].state == CTX_HEAD) begin
      request.op   = PS_HEAD;
      request.addr = {ctx_r[issue_index].by, ctx_r[issue_index].bx};
    end else if (ctx_r[issue_index].state == CTX_REC) begin
      request.op   = PS_REC;
      request.addr = ctx_r[issue_index].index;
    end else begin
      request.op   = PS_LINKED;
      request.slot = i_ctx.slot_k;
      request.addr = ctx_r[issue_index].cand[ctx_r[issue_index].sel].index;
    end
  end

  // Send the request from a register with a skid entry behind it. The issue arbiter sees only
  // the skid flag, so the store's ready ends at these registers.
  assign request_sent = request_valid_r && i_ps_req_ready;
  assign issue_take   = issue_valid && request_room && !i_abort;

  apv_skid #(
      .WIDTH($bits(ps_req_t) + CTX_W)
  ) u_request_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_abort),
      .o_room (request_room),
      .i_take (issue_take),
      .i_data ({request, CTX_W'(issue_index)}),
      .o_valid(request_valid_r),
      .o_data ({request_r, request_ctx_r}),
      .i_ready(i_ps_req_ready)
  );

  assign o_ps_req_valid = request_valid_r;
  assign o_ps_req       = request_r;

  // Track requests until their responses return
  always_comb begin
    pending_nxt = {pending_r[PS_READ_LATENCY-2:0], pending_t'('0)};
    if (request_sent) begin
      pending_nxt[0].valid = 1'b1;
      pending_nxt[0].stale = i_abort;
      pending_nxt[0].ctx   = request_ctx_r;
      pending_nxt[0].op    = request_r.op;
    end
    if (i_abort) begin
      for (int stage = 0; stage < PS_READ_LATENCY; stage++) begin
        pending_nxt[stage].stale = pending_nxt[stage].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_nxt;
    end
  end

  assign response       = pending_r[PS_READ_LATENCY-1];
  assign response_live  = response.valid && !response.stale && !i_abort;

  // Send each record read to the distance pipeline
  assign response_index = response.ctx[INDEX_W-1:0];

  always_comb begin
    sample_valid = response_live && (response.op == PS_REC);
    sample = '0;
    sample.ctx = response.ctx;
    sample.kind = ctx_r[response_index].kind;
    sample.phase = ctx_r[response_index].phase;
    sample.sel = ctx_r[response_index].sel;
    sample.index = ctx_r[response_index].index;
    sample.x = {ctx_r[response_index].bx, i_ps_rsp.rec.xoff};
    sample.y = {{(POS_W - BINY_W - OFF_W) {1'b0}}, ctx_r[response_index].by, i_ps_rsp.rec.yoff};
    sample.amp = i_ps_rsp.rec.amp;
    sample.sat = i_ps_rsp.rec.sat;
    sample.fallback = i_ps_rsp.rec.fallback;
    sample_qx = ctx_r[response_index].qx;
    sample_qy = ctx_r[response_index].qy;
  end

  apv_search_dist #(
      .CONTEXTS(CONTEXTS)
  ) u_dist (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_abort),
      .i_r1_sq       (i_ctx.r1_sq),
      .i_r2_sq       (i_ctx.r2_sq),
      .i_rb_sq       (i_ctx.rb_sq),
      .i_track_cap   (i_track_cap),
      .i_valid       (sample_valid),
      .i_sample      (sample),
      .i_qx          (sample_qx),
      .i_qy          (sample_qy),
      .o_ahead_valid (ahead_valid),
      .o_ahead_ctx   (ahead_ctx),
      .o_ahead_sel   (ahead_sel),
      .i_keys        (dist_keys_r),
      .o_update_valid(update_valid),
      .o_update      (update),
      .o_busy        (busy)
  );

  // Read the candidate keys of the next update from a register. A context issues at most one
  // read every four cycles, so its keys cannot change between this capture and the update.
  assign ahead_index = ahead_ctx[INDEX_W-1:0];

  always_ff @(posedge i_clk) begin
    if (ahead_valid) begin
      dist_keys_r.count       <= ctx_r[ahead_index].count;
      dist_keys_r.floor_valid <= ctx_r[ahead_index].floor_valid;
      dist_keys_r.floor_dist  <= ctx_r[ahead_index].floor_dist;
      dist_keys_r.floor_index <= ctx_r[ahead_index].floor_index;
      for (int slot = 0; slot < CAND_N; slot++) begin
        dist_keys_r.distance[slot] <= ctx_r[ahead_index].cand[slot].distance;
        dist_keys_r.index[slot]    <= ctx_r[ahead_index].cand[slot].index;
      end
      dist_keys_r.matched <= ctx_r[ahead_index].cand[ahead_sel].matched;
      dist_keys_r.cost    <= ctx_r[ahead_index].cand[ahead_sel].cost;
    end
  end

  // Hand the chosen finished context to ranking
  always_comb begin
    result       = '0;
    result.kind  = ctx_r[finish_index].kind;
    result.tag   = ctx_r[finish_index].tag;
    result.track = ctx_r[finish_index].track;
    result.round = ctx_r[finish_index].round;
    result.rank  = ctx_r[finish_index].rank;
    result.count = ctx_r[finish_index].count;
    result.found = ctx_r[finish_index].found;
    result.sel   = ctx_r[finish_index].sel;
    result.cand  = ctx_r[finish_index].cand;
  end

  assign finish_take = finish_valid && rank_ready;

  apv_search_rank u_rank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_abort),
      .i_valid      (finish_valid),
      .o_ready      (rank_ready),
      .i_result     (result),
      .o_claim_valid(o_claim_valid),
      .i_claim_ready(i_claim_ready),
      .o_claim      (o_claim),
      .o_birth_valid(o_birth_valid),
      .i_birth_ready(i_birth_ready),
      .o_birth      (o_birth),
      .o_empty      (rank_empty)
  );

  apv_search_step #(
      .CONTEXTS(CONTEXTS)
  ) u_step (
      .i_radius1      (i_radius1),
      .i_radius2      (i_radius2),
      .i_radius_birth (i_radius_birth),
      .i_bins_x_last  (i_bins_x_last),
      .i_bins_y_last  (i_bins_y_last),
      .i_empty_k1     (i_ctx.empty_k1),
      .i_empty_k2     (i_ctx.empty_k2),
      .i_abort        (i_abort),
      .i_ctx_r        (ctx_r),
      .i_accept       (accept),
      .i_accept_index (free_index),
      .i_job          (i_job),
      .i_issue_take   (issue_take),
      .i_issue_index  (issue_index),
      .i_response_live(response_live),
      .i_response_ctx (response_index),
      .i_response_op  (response.op),
      .i_ps_rsp       (i_ps_rsp),
      .i_compute_valid(compute_valid),
      .i_compute_index(compute_index),
      .i_compute_ctx  (pick_ctx_r),
      .i_update_valid (update_valid),
      .i_update       (update),
      .i_finish_take  (finish_take),
      .i_finish_index (finish_index),
      .o_ctx_nxt      (ctx_nxt)
  );

  // Reset only the context state, the other fields are written before use
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_r[c] <= ctx_nxt[c];
      if (!i_rst_n) begin
        ctx_r[c].state <= CTX_FREE;
      end
    end
  end

  // Stay busy until stale responses have drained, because a new job must not meet them
  always_comb begin
    pending_any = 1'b0;
    for (int stage = 0; stage < PS_READ_LATENCY; stage++) begin
      pending_any = pending_any || pending_r[stage].valid;
    end
  end

  assign o_idle = (&free_mask) && !request_valid_r && !pending_any && rank_empty;

`ifndef SYNTHESIS
  logic [CONTEXTS-1:0] waiting;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      waiting[c] = (ctx_r[c].state == CTX_HEAD_WAIT) || (ctx_r[c].state == CTX_REC_WAIT)
                || (ctx_r[c].state == CTX_LINK_WAIT);
    end
  end

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ps_rsp_valid == response.valid)
  else $error("apv_search_lane store response without a request, or a request without one");

  a_response_owner_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      response_live |-> waiting[response_index])
  else $error("apv_search_lane response for a context that is not waiting");

  a_sender_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      request_sent && !i_abort |-> waiting[request_ctx_r[INDEX_W-1:0]])
  else $error("apv_search_lane request sent for a context that is not waiting");

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ps_req_valid && !i_ps_req_ready && !i_abort |=> o_ps_req_valid && $stable(
      o_ps_req
  ))
  else $error("apv_search_lane store request changed before it was taken");

  a_context_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) response.valid
      |-> {1'b0, response.ctx} < (CTX_W + 1)'(CONTEXTS))
  else $error("apv_search_lane response tag out of range");

  a_job_lands_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> ctx_r[free_index].state == CTX_FREE)
  else $error("apv_search_lane job written over a busy context");

  a_compute_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) compute_valid |-> !busy[compute_index])
  else $error("apv_search_lane arithmetic step on a context with distances in flight");

  a_pick_still_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid_r |-> compute_request[pick_index_r])
  else $error("apv_search_lane picked context left its arithmetic state");

  a_response_not_computed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      response_live && compute_valid |-> response_index != compute_index)
  else $error("apv_search_lane response and arithmetic step on one context");

  a_abort_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> &free_mask)
  else $error("apv_search_lane abort left a context busy");
`endif

endmodule
