// Claim table cover points

module apv_cover_assign
  import apv_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_evict,
    input logic [ROUND_W-1:0] i_round,

    // Decided claims
    input logic i_decide,
    input logic i_one_point,
    input logic i_win,
    input logic i_holder_one_point,

    // Victim state merged into the word built the cycle before
    input logic i_victim_merge,
    input logic i_victim_word
);

  c_evict_round1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evict && (i_round == 2'd1));

  c_evict_round2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evict && (i_round == 2'd2));

  c_evict_round3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evict && (i_round == 2'd3));

  c_one_point_won :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_decide && i_one_point && i_win);

  c_one_point_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_decide && i_one_point && !i_win);

  c_one_point_evicted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decide && !i_one_point && i_win && i_holder_one_point);

  c_victim_state_forward :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_victim_merge && i_victim_word);

endmodule
