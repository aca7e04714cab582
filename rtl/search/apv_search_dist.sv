// Search distance pipeline

module apv_search_dist
  import apv_pkg::*;
  import apv_search_pkg::*;
#(
    parameter int unsigned CONTEXTS = SEARCH_CONTEXTS
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_flush,
    input  logic        [      DIST_W-1:0] i_r1_sq,
    input  logic        [      DIST_W-1:0] i_r2_sq,
    input  logic        [      DIST_W-1:0] i_rb_sq,
    input  logic        [CAND_COUNT_W-1:0] i_track_cap,
    input  logic                           i_valid,
    input  sample_t                        i_sample,
    input  logic        [       POS_W-1:0] i_x,
    input  logic        [       POS_W-1:0] i_y,
    input  logic signed [         Q_W-1:0] i_qx,
    input  logic signed [         Q_W-1:0] i_qy,
    output logic                           o_ahead_valid,
    output logic        [       CTX_W-1:0] o_ahead_ctx,
    output logic        [  CAND_SEL_W-1:0] o_ahead_sel,
    input  keys_t                          i_keys,
    output logic                           o_update_valid,
    output update_t                        o_update,
    output logic        [    CONTEXTS-1:0] o_busy
);

  // Capture, subtract, fold, square, sum, then the keep decision
  localparam int unsigned STAGES = 6;
  localparam int unsigned SUM_STAGE = 4;
  localparam int unsigned INDEX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;
  localparam int unsigned NEAR_W = DIST_W + PART_W;
  localparam logic [DELTA_W-1:0] DELTA_MAX = '1;

  logic    [STAGES-1:0] valid_r;
  sample_t [STAGES-1:0] sample_r;

  logic [POS_W-1:0] x_r;
  logic [POS_W-1:0] y_r;
  logic signed [Q_W-1:0] qx_r;
  logic signed [Q_W-1:0] qy_r;
  logic signed [Q_W-1:0] dx_r;
  logic signed [Q_W-1:0] dy_r;
  logic [SUM_STAGE-2:0][OFFSET_W-1:0] offset_x_r;
  logic [SUM_STAGE-2:0][OFFSET_W-1:0] offset_y_r;
  logic [DELTA_W-1:0] abs_x_r;
  logic [DELTA_W-1:0] abs_y_r;
  logic [SQUARE_W-1:0] square_x_r;
  logic [SQUARE_W-1:0] square_y_r;
  logic [DIST2_W-1:0] dist2_r;
  update_t update_nxt;
  update_t update_r;
  logic [CONTEXTS-1:0] busy_nxt;
  logic [CONTEXTS-1:0] busy_r;

  // Clamp a delta magnitude to the multiplier width
  function automatic logic [DELTA_W-1:0] clamp_abs(input logic signed [Q_W-1:0] delta);
    logic [Q_W-1:0] magnitude;
    magnitude = delta[Q_W-1] ? Q_W'(-delta) : Q_W'(delta);
    clamp_abs = (|magnitude[Q_W-1:DELTA_W]) ? DELTA_MAX : magnitude[DELTA_W-1:0];
  endfunction

  // Track sample validity through every stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // Carry sample fields alongside
  always_ff @(posedge i_clk) begin
    sample_r <= {sample_r[STAGES-2:0], i_sample};
  end

  // Capture centre, subtract, fold, square and sum
  always_ff @(posedge i_clk) begin
    x_r        <= i_x;
    y_r        <= i_y;
    qx_r       <= i_qx;
    qy_r       <= i_qy;
    dx_r       <= $signed({{(Q_W - POS_W) {1'b0}}, x_r}) - qx_r;
    dy_r       <= $signed({{(Q_W - POS_W) {1'b0}}, y_r}) - qy_r;
    offset_x_r <= {offset_x_r[SUM_STAGE-3:0], OFFSET_W'(dx_r)};
    offset_y_r <= {offset_y_r[SUM_STAGE-3:0], OFFSET_W'(dy_r)};
    abs_x_r    <= clamp_abs(dx_r);
    abs_y_r    <= clamp_abs(dy_r);
    square_x_r <= abs_x_r * abs_x_r;
    square_y_r <= abs_y_r * abs_y_r;
    dist2_r    <= DIST2_W'(square_x_r) + DIST2_W'(square_y_r);
  end

  // Ask for the keys of the context whose sum arrives next cycle
  assign o_ahead_valid = valid_r[SUM_STAGE-1];
  assign o_ahead_ctx   = sample_r[SUM_STAGE-1].ctx;
  assign o_ahead_sel   = sample_r[SUM_STAGE-1].sel;

  // Decide where a candidate goes in the sorted list, or whether it meets a continuation
  always_comb begin
    sample_t                    summed;
    logic    [      DIST_W-1:0] limit;
    logic    [CAND_COUNT_W-1:0] cap;
    logic    [      NEAR_W-1:0] order;
    logic    [CAND_COUNT_W-1:0] position;
    logic                       in_range;
    logic                       in_r2;
    logic    [      DIST_W-1:0] best;
    summed                    = sample_r[SUM_STAGE];
    update_nxt                = '0;
    update_nxt.ctx            = summed.ctx;
    update_nxt.sel            = summed.sel;
    update_nxt.slot           = summed.slot;
    update_nxt.fresh.distance = dist2_r[DIST_W-1:0];
    update_nxt.fresh.index    = summed.index;
    update_nxt.fresh.dx       = offset_x_r[SUM_STAGE-2];
    update_nxt.fresh.dy       = offset_y_r[SUM_STAGE-2];
    update_nxt.cost           = dist2_r[DIST_W-1:0];
    if (summed.kind == JOB_ESTABLISHED) begin
      limit = i_r1_sq;
      cap   = i_track_cap;
    end else begin
      limit = i_rb_sq;
      cap   = CAND_COUNT_W'(CAND_N);
    end
    // A matched slot holds its best continuation in place of its distance
    best     = i_keys.distance[summed.slot];
    in_range = (dist2_r <= DIST2_W'(limit));
    in_r2    = (dist2_r <= DIST2_W'(i_r2_sq));
    order    = {dist2_r[DIST_W-1:0], summed.index};
    position = CAND_COUNT_W'(CAND_N);
    for (int slot = CAND_N - 1; slot >= 0; slot--) begin
      if (CAND_COUNT_W'(slot) >= i_keys.count || order < {i_keys.distance[slot], i_keys.index[slot]})
      begin
        position = CAND_COUNT_W'(slot);
      end
    end
    update_nxt.position = position[CAND_SEL_W-1:0];
    update_nxt.count    = (i_keys.count < cap) ? i_keys.count + 1'b1 : cap;
    if (summed.phase == PHASE_COLLECT) begin
      update_nxt.insert = in_range && (position < cap);
    end else begin
      update_nxt.match = in_r2 && (!i_keys.matched || dist2_r[DIST_W-1:0] < best);
    end
  end

  always_ff @(posedge i_clk) begin
    update_r <= update_nxt;
  end

  assign o_update_valid = valid_r[STAGES-1];
  assign o_update       = update_r;

  // Flag contexts that will have samples in flight next cycle, from a register
  always_comb begin
    busy_nxt = '0;
    if (!i_flush) begin
      if (i_valid) begin
        busy_nxt[i_sample.ctx[INDEX_W-1:0]] = 1'b1;
      end
      for (int stage = 0; stage < STAGES - 1; stage++) begin
        if (valid_r[stage]) begin
          busy_nxt[sample_r[stage].ctx[INDEX_W-1:0]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      busy_r <= busy_nxt;
    end
  end

  assign o_busy = busy_r;

`ifndef SYNTHESIS
  logic [CONTEXTS-1:0] busy_now;

  always_comb begin
    busy_now = '0;
    for (int stage = 0; stage < STAGES; stage++) begin
      if (valid_r[stage]) begin
        busy_now[sample_r[stage].ctx[INDEX_W-1:0]] = 1'b1;
      end
    end
  end

  a_busy_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r == busy_now)
  else $error("apv_search_dist busy flags disagree with the stages");

  // Keys are read a stage ahead, so no update of the same context may sit between
  a_context_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[SUM_STAGE-1]
      |-> !(valid_r[SUM_STAGE] && sample_r[SUM_STAGE].ctx == sample_r[SUM_STAGE-1].ctx)
       && !(valid_r[STAGES-1] && sample_r[STAGES-1].ctx == sample_r[SUM_STAGE-1].ctx))
  else $error("apv_search_dist two samples of one context too close together");

  a_busy_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> {1'b0, i_sample.ctx} < (CTX_W + 1)'(CONTEXTS))
  else $error("apv_search_dist sample from a context that does not exist");

  a_flush_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> valid_r == '0)
  else $error("apv_search_dist flush left a sample");
`endif

endmodule
