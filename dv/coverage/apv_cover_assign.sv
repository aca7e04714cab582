// Claim table cover points

module apv_cover_assign
  import apv_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_evict,
    input logic [ROUND_W-1:0] i_round
);

  c_evict_round1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evict && (i_round == 2'd1));

  c_evict_round2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evict && (i_round == 2'd2));

  c_evict_round3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evict && (i_round == 2'd3));

endmodule
