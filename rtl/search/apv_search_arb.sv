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
  logic [      N-1:0] at_or_after;
  logic [      N-1:0] upper;
  logic [      N-1:0] pool;
  logic [      N-1:0] grant;

  // Keep the requests at or after the pointer, or all of them when none is
  always_comb begin
    for (int bit_index = 0; bit_index < N; bit_index++) begin
      at_or_after[bit_index] = (INDEX_W'(bit_index) >= pointer_r);
    end
  end

  assign upper = i_request & at_or_after;
  assign pool  = (upper != '0) ? upper : i_request;

  // Take the lowest request of the pool, then encode it with an OR tree
  assign grant = pool & (~pool + 1'b1);

  always_comb begin
    o_index = '0;
    for (int bit_index = 0; bit_index < N; bit_index++) begin
      if (grant[bit_index]) begin
        o_index = o_index | INDEX_W'(bit_index);
      end
    end
  end

  assign o_valid = (i_request != '0);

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

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant))
  else $error("apv_search_arb more than one request granted");
`endif

endmodule
