// Detection window line

module apv_detect_line
  import apv_pkg::*;
  import apv_detect_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Beats of this line's rows
    input logic      i_push,
    input det_sums_t i_sums,

    // Line contents, test beat fresh at TEST_POS
    output det_sums_t [LINE_DEPTH-1:0] o_line,
    output logic                       o_fresh
);

  localparam int unsigned DRAIN_W = 3;

  logic      [LINE_DEPTH-1:0] valid_r;
  det_sums_t [LINE_DEPTH-1:0] line_r;
  logic      [   DRAIN_W-1:0] drain_r;
  logic                       shift;
  logic                       fresh_r;

  // Shift on a new beat, or every cycle while the row's tail drains
  assign shift = i_push || (drain_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      drain_r <= '0;
      fresh_r <= 1'b0;
    end else begin
      fresh_r <= shift && valid_r[TEST_POS-1];
      if (shift) begin
        valid_r <= {valid_r[LINE_DEPTH-2:0], i_push};
      end
      if (i_push && i_sums.beat.cells.row_last) begin
        drain_r <= DRAIN_W'(TEST_POS);
      end else if (drain_r != '0) begin
        drain_r <= drain_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (shift) begin
      line_r[0] <= i_sums;
      for (int pos = 1; pos < LINE_DEPTH; pos++) begin
        line_r[pos] <= line_r[pos-1];
      end
    end
  end

  assign o_line  = line_r;
  assign o_fresh = fresh_r;

`ifndef SYNTHESIS
  // The next row of this line starts long after the tail has drained
  a_push_during_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> drain_r == '0)
  else $error("apv_detect_line beat pushed while draining");
`endif

endmodule
