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
  logic                       row_open_r;
  logic                       shift;
  logic                       fresh_r;

  // Shift on a new beat, or on an idle cycle while a finished row's tail drains. Bubbles go only
  // between rows, because the lead sums of a row are read at fixed distances in the line. Once the
  // next row has begun, its own beats push the tail out.
  assign shift = i_push || ((drain_r != '0) && !row_open_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= '0;
      drain_r    <= '0;
      row_open_r <= 1'b0;
      fresh_r    <= 1'b0;
    end else begin
      fresh_r <= shift && valid_r[TEST_POS-1];
      if (shift) begin
        valid_r <= {valid_r[LINE_DEPTH-2:0], i_push};
      end
      if (i_push && i_sums.beat.cells.row_last) begin
        drain_r <= DRAIN_W'(TEST_POS);
      end else if (shift && (drain_r != '0)) begin
        drain_r <= drain_r - 1'b1;
      end
      if (i_push) begin
        row_open_r <= !i_sums.beat.cells.row_last;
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
  assign o_shift = shift;
  assign o_fresh = fresh_r;

`ifndef SYNTHESIS
  // Rows are far wider than the drain, so a new row always finishes the tail before its own end
  a_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push && i_sums.beat.cells.row_first |-> !row_open_r)
  else $error("apv_detect_line row started inside another row");

  a_drain_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push && i_sums.beat.cells.row_last |-> drain_r == '0)
  else $error("apv_detect_line row ended before the previous tail drained");
`endif

endmodule
