// Search round-robin arbiter

module apv_search_arb #(
    parameter int unsigned N = 4,
    parameter int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [      N-1:0] i_request,
    input  logic               i_advance,
    output logic               o_valid,
    output logic [INDEX_W-1:0] o_index
);

  logic [INDEX_W-1:0] pointer_r;
  logic [INDEX_W-1:0] pointer_nxt;

  // Pick the first request at or after the pointer
  always_comb begin
    logic [INDEX_W:0] candidate;
    o_valid = 1'b0;
    o_index = '0;
    for (int step = N - 1; step >= 0; step--) begin
      candidate = {1'b0, pointer_r} + (INDEX_W + 1)'(step);
      if (candidate >= (INDEX_W + 1)'(N)) begin
        candidate = candidate - (INDEX_W + 1)'(N);
      end
      if (i_request[candidate[INDEX_W-1:0]]) begin
        o_valid = 1'b1;
        o_index = candidate[INDEX_W-1:0];
      end
    end
  end

  // Move past the granted request
  always_comb begin
    pointer_nxt = pointer_r;
    if (i_advance && o_valid) begin
      pointer_nxt = (o_index == INDEX_W'(N - 1)) ? '0 : o_index + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pointer_r <= '0;
    end else begin
      pointer_r <= pointer_nxt;
    end
  end

`ifndef SYNTHESIS
  a_pointer_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) {1'b0, pointer_r} < (INDEX_W + 1)'(N))
  else $error("apv_search_arb pointer out of range");

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> i_request[o_index])
  else $error("apv_search_arb grant without request");
`endif

endmodule
