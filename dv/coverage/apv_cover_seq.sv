// Linking sequence cover points

module apv_cover_seq (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_first_start,
    input logic i_first_done,
    input logic i_stop_batch,
    input logic i_cut_start
);

  logic stopped_r;

  // Remember a run end until the next first-frame pass starts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stopped_r <= 1'b0;
    end else if (i_first_start) begin
      stopped_r <= 1'b0;
    end else if (i_stop_batch) begin
      stopped_r <= 1'b1;
    end
  end

  c_first_frame_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_first_done);

  c_first_frame_after_stop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_first_start && stopped_r);

  c_walk_cut :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cut_start);

endmodule
