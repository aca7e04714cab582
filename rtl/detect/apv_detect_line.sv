// Detection window line

module apv_detect_line
  import apv_pkg::*;
  import apv_detect_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Window sums in row order
    input logic      i_push,
    input det_sums_t i_sums,

    // Line contents, test beat fresh at TEST_POS
    output det_sums_t [LINE_DEPTH-1:0] o_line,
    output logic                       o_shift,
    output logic                       o_fresh
);

  localparam int unsigned DRAIN_W = 3;

  logic      [LINE_DEPTH-1:0] valid_r;
  det_sums_t [LINE_DEPTH-1:0] line_r;
  logic      [   DRAIN_W-1:0] drain_r;
  logic      [   DRAIN_W-1:0] split_r;
  logic                       drain;
  logic                       shift;
  logic      [LINE_DEPTH-1:0] advance;
  logic                       fresh_r;

  // Drain a finished row's tail on idle cycles. The beats of a row that starts meanwhile sit in
  // the first split_r places and hold still, and the bubble enters behind them, because the
  // lead sums of a row are read at fixed distances in the line.
  assign drain = drain_r != '0;
  assign shift = i_push || drain;

  always_comb begin
    for (int pos = 0; pos < LINE_DEPTH; pos++) begin
      advance[pos] = i_push || (drain && (DRAIN_W'(pos) >= split_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      drain_r <= '0;
      split_r <= '0;
      fresh_r <= 1'b0;
    end else begin
      fresh_r <= shift && valid_r[TEST_POS-1];
      valid_r[0] <= advance[0] ? i_push : valid_r[0];
      for (int pos = 1; pos < LINE_DEPTH; pos++) begin
        if (advance[pos]) begin
          valid_r[pos] <= (DRAIN_W'(pos) == split_r) && !i_push ? 1'b0 : valid_r[pos-1];
        end
      end
      if (i_push && i_sums.beat.cells.row_last) begin
        drain_r <= DRAIN_W'(TEST_POS);
        split_r <= '0;
      end else if (drain) begin
        drain_r <= drain_r - 1'b1;
        split_r <= (drain_r == DRAIN_W'(1)) ? '0 : split_r + DRAIN_W'(i_push);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance[0]) begin
      line_r[0] <= i_sums;
    end
    for (int pos = 1; pos < LINE_DEPTH; pos++) begin
      if (advance[pos]) begin
        line_r[pos] <= line_r[pos-1];
      end
    end
  end

  assign o_line  = line_r;
  assign o_shift = shift;
  assign o_fresh = fresh_r;

`ifndef SYNTHESIS
  // The next row's beats stay ahead of the test position until the tail has drained
  a_split_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain |-> split_r < DRAIN_W'(TEST_POS))
  else $error("apv_detect_line next row reached the test position while draining");

  a_drain_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push && i_sums.beat.cells.row_last |-> !drain)
  else $error("apv_detect_line row ended before the previous tail drained");
`endif

endmodule
