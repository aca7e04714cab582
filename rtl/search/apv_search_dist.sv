// Search distance pipeline

module apv_search_dist
  import apv_pkg::*;
  import apv_search_pkg::*;
#(
    parameter int unsigned CONTEXTS = SEARCH_CONTEXTS
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_valid,
    input  sample_t                      i_sample,
    input  logic signed [       Q_W-1:0] i_qx,
    input  logic signed [       Q_W-1:0] i_qy,
    output logic                         o_valid,
    output sample_t                      o_sample,
    output logic        [   DIST2_W-1:0] o_dist2,
    output logic        [  CONTEXTS-1:0] o_busy,
    output logic                         o_ahead_valid,
    output logic        [     CTX_W-1:0] o_ahead_ctx,
    output logic        [CAND_SEL_W-1:0] o_ahead_sel
);

  localparam int unsigned STAGES = 5;
  localparam logic [DELTA_W-1:0] DELTA_MAX = '1;

  logic    [STAGES-1:0] valid_r;
  sample_t [STAGES-1:0] sample_r;

  logic signed [Q_W-1:0] qx_r;
  logic signed [Q_W-1:0] qy_r;
  logic signed [Q_W-1:0] dx_r;
  logic signed [Q_W-1:0] dy_r;
  logic [DELTA_W-1:0] abs_x_r;
  logic [DELTA_W-1:0] abs_y_r;
  logic [SQUARE_W-1:0] square_x_r;
  logic [SQUARE_W-1:0] square_y_r;
  logic [DIST2_W-1:0] dist2_r;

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
    qx_r       <= i_qx;
    qy_r       <= i_qy;
    dx_r       <= $signed({{(Q_W - POS_W) {1'b0}}, sample_r[0].x}) - qx_r;
    dy_r       <= $signed({{(Q_W - POS_W) {1'b0}}, sample_r[0].y}) - qy_r;
    abs_x_r    <= clamp_abs(dx_r);
    abs_y_r    <= clamp_abs(dy_r);
    square_x_r <= abs_x_r * abs_x_r;
    square_y_r <= abs_y_r * abs_y_r;
    dist2_r    <= DIST2_W'(square_x_r) + DIST2_W'(square_y_r);
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_sample = sample_r[STAGES-1];
  assign o_dist2 = dist2_r;

  // Show the next sample a cycle early, so its context can be read ahead
  assign o_ahead_valid = valid_r[STAGES-2];
  assign o_ahead_ctx    = sample_r[STAGES-2].ctx;
  assign o_ahead_sel    = sample_r[STAGES-2].sel;

  // Flag contexts that still have samples in flight
  always_comb begin
    o_busy = '0;
    for (int stage = 0; stage < STAGES; stage++) begin
      if (valid_r[stage]) begin
        o_busy[sample_r[stage].ctx] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_busy_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> {1'b0, i_sample.ctx} < (CTX_W + 1)'(CONTEXTS))
  else $error("apv_search_dist sample from a context that does not exist");

  a_context_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[STAGES-1] && valid_r[STAGES-2]
      |-> sample_r[STAGES-1].ctx != sample_r[STAGES-2].ctx)
  else $error("apv_search_dist two samples of one context in adjacent stages");

  a_flush_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> valid_r == '0)
  else $error("apv_search_dist flush left a sample");
`endif

endmodule
