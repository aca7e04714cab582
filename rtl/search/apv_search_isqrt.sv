// Search radius square root

module apv_search_isqrt #(
    parameter int unsigned VALUE_W = 20,
    parameter int unsigned ROOT_W  = (VALUE_W + 1) / 2
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_start,
    input  logic [VALUE_W-1:0] i_value,
    output logic               o_busy,
    output logic [ ROOT_W-1:0] o_root
);

  localparam int unsigned PADDED_W = 2 * ROOT_W;
  localparam int unsigned REM_W = ROOT_W + 2;
  localparam int unsigned STEP_W = $clog2(ROOT_W + 1);

  logic [PADDED_W-1:0] value_r;
  logic [PADDED_W-1:0] value_nxt;
  logic [   REM_W-1:0] remainder_r;
  logic [   REM_W-1:0] remainder_nxt;
  logic [  ROOT_W-1:0] root_r;
  logic [  ROOT_W-1:0] root_nxt;
  logic [  STEP_W-1:0] steps_r;
  logic [  STEP_W-1:0] steps_nxt;

  // Take one root bit per cycle, two value bits at a time
  always_comb begin
    logic [REM_W-1:0] shifted;
    logic [REM_W-1:0] trial;
    value_nxt     = value_r;
    remainder_nxt = remainder_r;
    root_nxt      = root_r;
    steps_nxt     = steps_r;
    shifted       = {remainder_r[REM_W-3:0], value_r[PADDED_W-1-:2]};
    trial         = {root_r, 2'b01};
    if (i_start) begin
      value_nxt     = PADDED_W'(i_value);
      remainder_nxt = '0;
      root_nxt      = '0;
      steps_nxt     = STEP_W'(ROOT_W);
    end else if (steps_r != '0) begin
      value_nxt = value_r << 2;
      steps_nxt = steps_r - 1'b1;
      if (shifted >= trial) begin
        remainder_nxt = shifted - trial;
        root_nxt      = {root_r[ROOT_W-2:0], 1'b1};
      end else begin
        remainder_nxt = shifted;
        root_nxt      = {root_r[ROOT_W-2:0], 1'b0};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      value_r     <= '0;
      remainder_r <= '0;
      root_r      <= '0;
      steps_r     <= '0;
    end else begin
      value_r     <= value_nxt;
      remainder_r <= remainder_nxt;
      root_r      <= root_nxt;
      steps_r     <= steps_nxt;
    end
  end

  assign o_busy = (steps_r != '0);
  assign o_root = root_r;

`ifndef SYNTHESIS
  a_steps_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) steps_r <= STEP_W'(ROOT_W))
  else $error("apv_search_isqrt step count out of range");

  a_remainder_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_busy |-> remainder_r <= {1'b0, root_r, 1'b0})
  else $error("apv_search_isqrt remainder above twice the root");
`endif

endmodule
