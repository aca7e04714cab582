// Divider miter

module apv_fit_div_miter (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_start,
    input logic signed [15:0] i_num,
    input logic signed [15:0] i_den
);

  logic              gold_ready;
  logic              gold_done;
  logic signed [5:0] gold_result;
  logic              gate_ready;
  logic              gate_done;
  logic signed [5:0] gate_result;
  logic              first_r = 1'b1;

  apv_fit_div_gold u_gold (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (i_start),
      .o_ready (gold_ready),
      .i_num   (i_num),
      .i_den   (i_den),
      .o_done  (gold_done),
      .o_result(gold_result)
  );

  apv_fit_div_gate u_gate (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (i_start),
      .o_ready (gate_ready),
      .i_num   (i_num),
      .i_den   (i_den),
      .o_done  (gate_done),
      .o_result(gate_result)
  );

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // Start both from reset and keep the start contract of the divider
  always_comb begin
    if (first_r) assume (!i_rst_n);
    assume (!i_start || gold_ready);
  end

  // Compare what the fitter sees
  always_comb begin
    if (!first_r) begin
      assert (gold_ready == gate_ready);
      assert (gold_done == gate_done);
      assert (!gold_done || gold_result == gate_result);
    end
  end

endmodule
