// Censoring window cover points

module apv_cover_window (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_reprime_start
);

  c_reprime :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_reprime_start);

endmodule
