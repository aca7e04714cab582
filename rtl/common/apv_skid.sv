// Output register with skid entry

module apv_skid #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,
    output logic             o_room,
    input  logic             i_take,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    input  logic             i_ready
);

  logic             valid_r;
  logic [WIDTH-1:0] data_r;
  logic             valid_nxt;
  logic             skid_valid_r;
  logic             skid_valid_nxt;
  logic             room_r;
  logic [WIDTH-1:0] skid_r;
  logic             sent;

  assign sent = valid_r && i_ready;

  // Fill the output register first and the skid entry when the output is held
  always_comb begin
    valid_nxt      = valid_r;
    skid_valid_nxt = skid_valid_r;
    if (i_flush) begin
      valid_nxt      = 1'b0;
      skid_valid_nxt = 1'b0;
    end else if (skid_valid_r) begin
      if (sent) begin
        skid_valid_nxt = 1'b0;
      end
    end else if (i_take && valid_r && !sent) begin
      skid_valid_nxt = 1'b1;
    end else if (i_take || sent) begin
      valid_nxt = i_take;
    end
  end

  // Keep the room in a flop of its own, closed in reset, so that a ready leaves from a flop and
  // i_ready ends at these registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= 1'b0;
      skid_valid_r <= 1'b0;
      room_r       <= 1'b0;
    end else begin
      valid_r      <= valid_nxt;
      skid_valid_r <= skid_valid_nxt;
      room_r       <= !skid_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (skid_valid_r) begin
      if (sent) begin
        data_r <= skid_r;
      end
    end else if (i_take) begin
      if (valid_r && !sent) begin
        skid_r <= i_data;
      end else begin
        data_r <= i_data;
      end
    end
  end

  assign o_room  = room_r;
  assign o_valid = valid_r;
  assign o_data  = data_r;

`ifndef SYNTHESIS
  a_take_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_take |-> o_room)
  else $error("apv_skid take without room");

  a_room_flop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_room == !skid_valid_r)
  else $error("apv_skid room flop out of step with the skid entry");

  a_closed_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_room)
  else $error("apv_skid room open in the first cycle after reset");

  a_skid_behind_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> valid_r)
  else $error("apv_skid skid entry without an output entry");

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ))
  else $error("apv_skid output changed while held");
`endif

endmodule
