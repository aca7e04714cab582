// Threshold cover points

module apv_cover_thresh #(
    parameter int unsigned CANDS = 2
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [CANDS-1:0] i_edge_lead,
    input logic [CANDS-1:0] i_edge_lag
);

  c_edge_lead :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_edge_lead);

  c_edge_lag :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_edge_lag);

endmodule
