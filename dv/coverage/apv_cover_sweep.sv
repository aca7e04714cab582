// Coast and end pass cover points

module apv_cover_sweep (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pass_pop,
    input logic i_force_end,
    input logic i_table_full,
    input logic i_one_point_lost
);

  c_slot_rule_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_pop && i_force_end);

  c_slot_rule_full_table :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pass_pop && i_force_end && i_table_full);

  c_one_point_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_pop && i_one_point_lost);

endmodule
