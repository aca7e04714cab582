// Record stream interface

interface apv_tb_rec_if (
    input logic clk,
    input logic rst_n
);
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic        tlast;
endinterface
