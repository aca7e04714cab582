// Particle store RAM arbiter

module apv_pstore_arb #(
    parameter int unsigned N = 3,
    parameter int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic [N-1:0] i_request,
    output logic [N-1:0] o_grant
);

  logic [INDEX_W-1:0] last_r;
  logic [INDEX_W-1:0] last_nxt;

  // Grant the first request after the last winner
  always_comb begin
    logic [INDEX_W:0] candidate;
    o_grant  = '0;
    last_nxt = last_r;
    for (int step = N; step >= 1; step--) begin
      candidate = {1'b0, last_r} + (INDEX_W + 1)'(step);
      if (candidate >= (INDEX_W + 1)'(N)) begin
        candidate = candidate - (INDEX_W + 1)'(N);
      end
      if (i_request[candidate[INDEX_W-1:0]]) begin
        o_grant = '0;
        o_grant[candidate[INDEX_W-1:0]] = 1'b1;
        last_nxt = candidate[INDEX_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= '0;
    end else begin
      last_r <= last_nxt;
    end
  end

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("apv_pstore_arb two grants of one RAM");

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_request) == '0)
  else $error("apv_pstore_arb grant without request");

  a_request_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_request != '0) |-> (o_grant != '0))
  else $error("apv_pstore_arb request left idle");

  a_last_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) {1'b0, last_r} < (INDEX_W + 1)'(N))
  else $error("apv_pstore_arb pointer out of range");
`endif

endmodule
