// Track search

module apv_search
  import apv_pkg::*;
  import apv_search_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = 1280,
    parameter int unsigned MAX_HEIGHT = 1024,
    parameter int unsigned CONTEXTS   = SEARCH_CONTEXTS
) (
    input logic i_clk,
    input logic i_rst_n,

    input  link_ctx_t i_ctx,
    input  logic      i_abort,
    output logic      o_idle,

    // Jobs
    input  logic i_job_valid,
    output logic o_job_ready,
    input  job_t i_job,

    // Results
    output logic   o_claim_valid,
    input  logic   i_claim_ready,
    output claim_t o_claim,

    // Store ports, one per lane
    output logic    [SEARCH_STORE_PORTS-1:0] o_ps_req_valid,
    input  logic    [SEARCH_STORE_PORTS-1:0] i_ps_req_ready,
    output ps_req_t [SEARCH_STORE_PORTS-1:0] o_ps_req,
    input  logic    [SEARCH_STORE_PORTS-1:0] i_ps_rsp_valid,
    input  ps_rsp_t [SEARCH_STORE_PORTS-1:0] i_ps_rsp,
    input  head_t   [SEARCH_STORE_PORTS-1:0] i_ps_rsp_pair
);

  localparam int unsigned MAX_BINS_X = (MAX_WIDTH + 15) / 16;
  localparam int unsigned MAX_BINS_Y = (MAX_HEIGHT + 15) / 16;
  localparam int unsigned BINS_X_W = BINX_W + 1;
  localparam int unsigned BINS_Y_W = BINY_W + 1;
  localparam int unsigned JOBS_W = $clog2(SEARCH_LANES * (CONTEXTS + 3) + 4);
  localparam int unsigned ROOT_W = (DIST_W + 1) / 2;

  // Derived radii and bin limits
  logic                                       primed_r;
  logic    [      DIST_W-1:0]                 r1_sq_r;
  logic    [      DIST_W-1:0]                 r2_sq_r;
  logic    [      DIST_W-1:0]                 rb_sq_r;
  logic    [       DIM_W-1:0]                 width_r;
  logic    [       DIM_W-1:0]                 height_r;
  logic    [             2:0]                 max_cand_r;
  logic    [CAND_COUNT_W-1:0]                 track_cap_r;
  logic    [CAND_COUNT_W-1:0]                 track_cap;
  logic    [      BINX_W-1:0]                 bins_x_last_r;
  logic    [      BINY_W-1:0]                 bins_y_last_r;
  logic    [    BINS_X_W-1:0]                 bins_x;
  logic    [    BINS_Y_W-1:0]                 bins_y;
  logic                                       ctx_changed;
  logic                                       derived_ok;
  logic    [             4:0]                 root_busy;
  logic    [  DIAGONAL_W-1:0]                 diagonal1_root;
  logic    [  DIAGONAL_W-1:0]                 diagonal_near_root;
  logic    [      ROOT_W-1:0]                 radius1_root;
  logic    [      ROOT_W-1:0]                 radius2_root;
  logic    [      ROOT_W-1:0]                 radius_near_root;

  // Lanes
  logic    [SEARCH_LANES-1:0]                 lane_job_valid;
  logic    [SEARCH_LANES-1:0]                 lane_job_ready;
  logic    [SEARCH_LANES-1:0]                 lane_job_spare;
  logic    [SEARCH_LANES-1:0]                 lane_idle;
  logic    [SEARCH_LANES-1:0][LANE_PORTS-1:0] lane_req_valid;
  logic    [SEARCH_LANES-1:0][LANE_PORTS-1:0] lane_req_ready;
  ps_req_t [SEARCH_LANES-1:0][LANE_PORTS-1:0] lane_req;
  logic    [SEARCH_LANES-1:0][LANE_PORTS-1:0] lane_rsp_valid;
  ps_rsp_t [SEARCH_LANES-1:0][LANE_PORTS-1:0] lane_rsp;
  head_t   [SEARCH_LANES-1:0][LANE_PORTS-1:0] lane_pair;
  logic    [SEARCH_LANES-1:0]                 lane_claim_valid;
  logic    [SEARCH_LANES-1:0]                 lane_claim_ready;
  claim_t  [SEARCH_LANES-1:0]                 lane_claim;
  logic                                       job_lane_r;
  logic                                       job_lane;
  logic                                       job_take;
  logic                                       job_ready_nxt;
  logic                                       job_ready_r;

  // Output with a skid entry
  logic                                       claim_valid_r;
  claim_t                                     claim_r;
  logic                                       claim_load;
  logic                                       claim_take;
  logic                                       claim_pick_valid;
  logic                                       claim_pick;
  logic                                       claim_valid_nxt;
  logic                                       idle_nxt;
  logic                                       idle_r;

  // Recompute the radii, bin limits and candidate cap whenever the context changes
  assign ctx_changed = !primed_r || (i_ctx.r1_sq != r1_sq_r) || (i_ctx.r2_sq != r2_sq_r)
                    || (i_ctx.rb_sq != rb_sq_r) || (i_ctx.width != width_r)
                    || (i_ctx.height != height_r) || (i_ctx.max_cand != max_cand_r);

  apv_search_isqrt #(
      .VALUE_W(DIST_W)
  ) u_root1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(ctx_changed),
      .i_value(i_ctx.r1_sq),
      .o_busy (root_busy[0]),
      .o_root (radius1_root)
  );

  apv_search_isqrt #(
      .VALUE_W(DIST_W)
  ) u_root2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(ctx_changed),
      .i_value(i_ctx.r2_sq),
      .o_busy (root_busy[1]),
      .o_root (radius2_root)
  );

  apv_search_isqrt #(
      .VALUE_W(DIST_W)
  ) u_root_near (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(ctx_changed),
      .i_value(i_ctx.rb_sq),
      .o_busy (root_busy[2]),
      .o_root (radius_near_root)
  );

  // Bound the columns of rows away from the centre by sqrt(2 r^2)
  apv_search_isqrt #(
      .VALUE_W(DIST_W + 1)
  ) u_diagonal1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(ctx_changed),
      .i_value({i_ctx.r1_sq, 1'b0}),
      .o_busy (root_busy[3]),
      .o_root (diagonal1_root)
  );

  apv_search_isqrt #(
      .VALUE_W(DIST_W + 1)
  ) u_diagonal_near (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(ctx_changed),
      .i_value({i_ctx.rb_sq, 1'b0}),
      .o_busy (root_busy[4]),
      .o_root (diagonal_near_root)
  );

  // Count bins across and down, within the largest frame
  always_comb begin
    bins_x = BINS_X_W'((i_ctx.width + DIM_W'(15)) >> 4);
    bins_y = BINS_Y_W'((i_ctx.height + DIM_W'(15)) >> 4);
    if (bins_x > BINS_X_W'(MAX_BINS_X)) begin
      bins_x = BINS_X_W'(MAX_BINS_X);
    end
    if (bins_y > BINS_Y_W'(MAX_BINS_Y)) begin
      bins_y = BINS_Y_W'(MAX_BINS_Y);
    end
    if (bins_x == '0) begin
      bins_x = BINS_X_W'(1);
    end
    if (bins_y == '0) begin
      bins_y = BINS_Y_W'(1);
    end
  end

  // Clamp max_cand into 1 to 4
  always_comb begin
    if (i_ctx.max_cand == 3'd0) begin
      track_cap = CAND_COUNT_W'(1);
    end else if (i_ctx.max_cand > 3'(TRACK_CANDS)) begin
      track_cap = CAND_COUNT_W'(TRACK_CANDS);
    end else begin
      track_cap = CAND_COUNT_W'(i_ctx.max_cand);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      primed_r <= 1'b0;
    end else if (ctx_changed) begin
      primed_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctx_changed) begin
      r1_sq_r       <= i_ctx.r1_sq;
      r2_sq_r       <= i_ctx.r2_sq;
      rb_sq_r       <= i_ctx.rb_sq;
      width_r       <= i_ctx.width;
      height_r      <= i_ctx.height;
      max_cand_r    <= i_ctx.max_cand;
      track_cap_r   <= track_cap;
      bins_x_last_r <= BINX_W'(bins_x - 1'b1);
      bins_y_last_r <= BINY_W'(bins_y - 1'b1);
    end
  end

  // Let the lanes step only on settled radii. Each lane registers this flag with the radii, and
  // a job taken in the cycle that the context changes waits in its setup state until the new
  // roots are out.
  assign derived_ok = !ctx_changed && (root_busy == '0);

  // Steer jobs to the preferred lane, or to the other when it is full
  always_comb begin
    job_lane = job_lane_r;
    if (!lane_job_ready[job_lane_r]) begin
      job_lane = !job_lane_r;
    end
  end

  // Send the ready from a flop. A lane that takes no job keeps its free context, and one that
  // takes a job still has one left when it had a spare, so the registered ready never promises
  // a context that is not there. It can open a cycle later than the lanes free a context.
  assign job_ready_nxt = |((lane_job_ready & ~lane_job_valid) | lane_job_spare);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_ready_r <= 1'b0;
    end else begin
      job_ready_r <= job_ready_nxt;
    end
  end

  // Take jobs whenever the ready is up, so that no input reaches it. A job taken in an abort
  // cycle is dropped with the others.
  assign o_job_ready = job_ready_r;
  assign job_take    = i_job_valid && o_job_ready;

  always_comb begin
    lane_job_valid           = '0;
    lane_job_valid[job_lane] = job_take;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_lane_r <= 1'b0;
    end else if (job_take) begin
      job_lane_r <= !job_lane;
    end
  end

  // Number the store ports by frame, then lane: the frame-(k+1) ports come first
  for (genvar lane = 0; lane < SEARCH_LANES; lane++) begin : g_port_map
    for (genvar port = 0; port < LANE_PORTS; port++) begin : g_port
      assign o_ps_req_valid[port*SEARCH_LANES+lane] = lane_req_valid[lane][port];
      assign o_ps_req[port*SEARCH_LANES+lane]       = lane_req[lane][port];
      assign lane_req_ready[lane][port]             = i_ps_req_ready[port*SEARCH_LANES+lane];
      assign lane_rsp_valid[lane][port]             = i_ps_rsp_valid[port*SEARCH_LANES+lane];
      assign lane_rsp[lane][port]                   = i_ps_rsp[port*SEARCH_LANES+lane];
      assign lane_pair[lane][port]                  = i_ps_rsp_pair[port*SEARCH_LANES+lane];
    end
  end

  for (genvar lane = 0; lane < SEARCH_LANES; lane++) begin : g_lane
    apv_search_lane #(
        .CONTEXTS(CONTEXTS)
    ) u_lane (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_ctx          (i_ctx),
        .i_radius1      (RADIUS_W'(radius1_root)),
        .i_radius2      (RADIUS_W'(radius2_root)),
        .i_radius_near  (RADIUS_W'(radius_near_root)),
        .i_diagonal1    (diagonal1_root),
        .i_diagonal_near(diagonal_near_root),
        .i_bins_x_last  (bins_x_last_r),
        .i_bins_y_last  (bins_y_last_r),
        .i_track_cap    (track_cap_r),
        .i_derived_ok   (derived_ok),
        .i_abort        (i_abort),
        .o_idle         (lane_idle[lane]),
        .i_job_valid    (lane_job_valid[lane]),
        .o_job_ready    (lane_job_ready[lane]),
        .o_job_spare    (lane_job_spare[lane]),
        .i_job          (i_job),
        .o_claim_valid  (lane_claim_valid[lane]),
        .i_claim_ready  (lane_claim_ready[lane]),
        .o_claim        (lane_claim[lane]),
        .o_ps_req_valid (lane_req_valid[lane]),
        .i_ps_req_ready (lane_req_ready[lane]),
        .o_ps_req       (lane_req[lane]),
        .i_ps_rsp_valid (lane_rsp_valid[lane]),
        .i_ps_rsp       (lane_rsp[lane]),
        .i_ps_rsp_pair  (lane_pair[lane])
    );
  end

  // Merge the lanes into one claim stream. The lanes see only the skid flag, never the
  // downstream ready, so that ready ends at the output registers.
  apv_search_arb #(
      .N(SEARCH_LANES)
  ) u_claim_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(lane_claim_valid),
      .i_advance(claim_load),
      .o_valid  (claim_pick_valid),
      .o_index  (claim_pick)
  );

  assign claim_take = claim_load && claim_pick_valid && !i_abort;

  always_comb begin
    lane_claim_ready             = '0;
    lane_claim_ready[claim_pick] = claim_take;
  end

  apv_skid #(
      .WIDTH($bits(claim_t))
  ) u_claim_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_abort),
      .o_room (claim_load),
      .i_take (claim_take),
      .i_data (lane_claim[claim_pick]),
      .o_valid(claim_valid_r),
      .o_data (claim_r),
      .i_ready(i_claim_ready)
  );

  // Send the claim straight from its flop. A claim still on the port in the first abort cycle
  // is dropped by the claim table, which sees the same abort.
  assign o_claim_valid = claim_valid_r;
  assign o_claim = claim_r;

  // Follow the claim register into the next cycle, the way the skid entry fills it
  assign claim_valid_nxt = !i_abort && (claim_take || (claim_valid_r
      && (!i_claim_ready || !claim_load)));

  // Register the idle one cycle behind the lane idles. Lanes that are idle stay idle until they
  // take a job, so only a job taken now or a claim still on the port holds it low.
  assign idle_nxt = (&lane_idle) && !job_take && !claim_valid_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b1;
    end else begin
      idle_r <= idle_nxt;
    end
  end

  assign o_idle = idle_r;

`ifndef SYNTHESIS
  logic [JOBS_W-1:0] jobs_r;
  logic              claim_done;

  assign claim_done = o_claim_valid && i_claim_ready;

  // Count jobs between acceptance and their one result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      jobs_r <= '0;
    end else begin
      jobs_r <= jobs_r + JOBS_W'(job_take) - JOBS_W'(claim_done);
    end
  end

  a_result_has_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) jobs_r >= JOBS_W'(claim_done))
  else $error("apv_search result without an outstanding job");

  a_jobs_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      jobs_r <= JOBS_W'(SEARCH_LANES * (CONTEXTS + 3) + 3))
  else $error("apv_search more jobs outstanding than places to hold them");

  a_idle_means_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) o_idle |-> jobs_r == '0)
  else $error("apv_search idle with a job outstanding");

  a_claim_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      o_claim_valid && !i_claim_ready |=> o_claim_valid && $stable(
      o_claim
  ))
  else $error("apv_search claim changed under back-pressure");

  a_no_claim_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> !o_claim_valid)
  else $error("apv_search claim offered after an abort");

  a_not_ready_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_job_ready && !o_claim_valid)
  else $error("apv_search port ready in the cycle after a reset edge");

  logic drained;
  logic drained_r;
  logic lanes_kept_r;
  logic ready_due_r;

  assign drained = (&lane_idle) && !claim_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drained_r    <= 1'b0;
      lanes_kept_r <= 1'b0;
      ready_due_r  <= 1'b0;
    end else begin
      drained_r    <= drained && !job_take;
      lanes_kept_r <= (&lane_idle) && !job_take;
      ready_due_r  <= |(lane_job_ready & ~lane_job_valid);
    end
  end

  a_idle_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> drained)
  else $error("apv_search idle before the lanes and the claim register are drained");

  a_idle_one_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drained_r && drained |-> o_idle)
  else $error("apv_search idle more than a cycle after the unit drained");

  a_idle_lanes_stay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lanes_kept_r |-> &lane_idle)
  else $error("apv_search idle lane left idle without a job");

  a_idle_low_after_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_take |=> !o_idle)
  else $error("apv_search idle in the cycle after a job was taken");

  a_claim_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> claim_valid_r == $past(
      claim_valid_nxt
  ))
  else $error("apv_search claim register out of step with its next value");

  a_ready_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_ready |-> |lane_job_ready)
  else $error("apv_search job ready without a free context");

  a_take_lands_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_take |-> lane_job_ready[job_lane])
  else $error("apv_search job steered to a lane without a free context");

  a_ready_one_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_due_r |-> o_job_ready)
  else $error("apv_search job ready more than a cycle after a lane had a free context");

  a_ctx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_idle |-> !ctx_changed)
  else $error("apv_search linking context changed with jobs in flight");

  // The lanes register the radii behind derived_ok and use the copies a cycle later
  a_roots_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) derived_ok |=> $stable(
      {radius1_root, radius2_root, radius_near_root, diagonal1_root, diagonal_near_root}
  ))
  else $error("apv_search root changed in the cycle after it was settled");

  a_geometry_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_idle |-> i_ctx.width <= DIM_W'(MAX_WIDTH) && i_ctx.height <= DIM_W'(MAX_HEIGHT))
  else $error("apv_search geometry above the largest frame");
`endif

endmodule
