// Record stream interface

interface apv_tb_rec_if (
    input logic clk,
    input logic rst_n
);
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic        tlast;

  // Check that an offered beat is held unchanged until it is taken
  beat_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ))
  else $error("record stream: TVALID dropped or TDATA or TLAST changed before TREADY");
endinterface
