// Reset interface

interface apv_tb_reset_if (
    input logic clk
);
  logic rst_n;
endinterface
