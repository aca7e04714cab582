// Sensor stream interface

interface apv_tb_pix_if (
    input logic clk,
    input logic rst_n
);
  logic        tvalid;
  logic        tready;
  logic [39:0] tdata;
  logic        tuser;
  logic        tlast;
endinterface
