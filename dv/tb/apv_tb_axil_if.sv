// AXI4-Lite interface

interface apv_tb_axil_if (
    input logic clk,
    input logic rst_n
);
  logic        awvalid;
  logic        awready;
  logic [ 7:0] awaddr;
  logic [ 2:0] awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [ 7:0] araddr;
  logic [ 2:0] arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        irq;

  // Check that slave responses are held until taken
  bresp_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $error("AXI4-Lite: BVALID dropped or BRESP changed before BREADY");

  rresp_held :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else $error("AXI4-Lite: RVALID dropped or RDATA or RRESP changed before RREADY");

  // Check the requests of the testbench master the same way
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ))
  else $error("AXI4-Lite master: AWVALID dropped or AWADDR changed before AWREADY");

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ))
  else $error("AXI4-Lite master: WVALID dropped or WDATA changed before WREADY");

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ))
  else $error("AXI4-Lite master: ARVALID dropped or ARADDR changed before ARREADY");
endinterface
