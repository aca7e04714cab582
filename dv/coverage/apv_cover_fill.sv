// Store fill cover points

module apv_cover_fill (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_side_partial,
    input logic i_head_row_end,
    input logic i_row_partial
);

  c_side_partial_flush :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_side_partial);

  c_head_partial_word :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_head_row_end && i_row_partial);

endmodule
