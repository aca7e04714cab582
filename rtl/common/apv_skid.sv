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
  logic             skid_valid_r;
  logic [WIDTH-1:0] skid_r;
  logic             sent;

  // The producer sees only the skid flag, so i_ready ends at these registers
  assign o_room = !skid_valid_r;
  assign sent   = valid_r && i_ready;

  // Fill the output register first and the skid entry when the output is held
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r      <= 1'b0;
      skid_valid_r <= 1'b0;
    end else if (skid_valid_r) begin
      if (sent) begin
        skid_valid_r <= 1'b0;
      end
    end else if (i_take && valid_r && !sent) begin
      skid_valid_r <= 1'b1;
    end else if (i_take || sent) begin
      valid_r <= i_take;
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

  assign o_valid = valid_r;
  assign o_data  = data_r;

`ifndef SYNTHESIS
  a_take_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_take |-> o_room)
  else $error("apv_skid take without room");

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
