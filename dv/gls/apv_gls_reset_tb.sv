// Netlist reset testbench

`timescale 1ns / 1ps

module apv_gls_reset_tb;

  localparam realtime HALF_PERIOD = 1.042ns;
  localparam int CONTROL_W = 9;

  int reset_cycles = 200;
  int idle_cycles = 50;
  int errors = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  wire pix_tready;
  wire rec_tvalid;
  wire [63:0] rec_tdata;
  wire rec_tlast;
  wire awready;
  wire wready;
  wire bvalid;
  wire [1:0] bresp;
  wire arready;
  wire rvalid;
  wire [31:0] rdata;
  wire [1:0] rresp;
  wire irq;

  always #(HALF_PERIOD) clk = ~clk;

  // Hold every input idle and known
  apv_top u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_pix_tvalid  (1'b0),
      .o_pix_tready  (pix_tready),
      .i_pix_tdata   (40'd0),
      .i_pix_tuser   (1'b0),
      .i_pix_tlast   (1'b0),
      .o_rec_tvalid  (rec_tvalid),
      .i_rec_tready  (1'b1),
      .o_rec_tdata   (rec_tdata),
      .o_rec_tlast   (rec_tlast),
      .i_axil_awvalid(1'b0),
      .o_axil_awready(awready),
      .i_axil_awaddr (8'd0),
      .i_axil_awprot (3'd0),
      .i_axil_wvalid (1'b0),
      .o_axil_wready (wready),
      .i_axil_wdata  (32'd0),
      .i_axil_wstrb  (4'd0),
      .o_axil_bvalid (bvalid),
      .i_axil_bready (1'b1),
      .o_axil_bresp  (bresp),
      .i_axil_arvalid(1'b0),
      .o_axil_arready(arready),
      .i_axil_araddr (8'd0),
      .i_axil_arprot (3'd0),
      .o_axil_rvalid (rvalid),
      .i_axil_rready (1'b1),
      .o_axil_rdata  (rdata),
      .o_axil_rresp  (rresp),
      .o_irq         (irq)
  );

  wire [CONTROL_W-1:0] control = {
    pix_tready, rec_tvalid, awready, wready, bvalid, arready, rvalid, irq, rec_tvalid & rec_tlast
  };

  // Report a control output that is unknown or differs from the expected value where one is given
  task automatic check(input string phase, input int cycle, input logic [CONTROL_W-1:0] expected,
                       input logic [CONTROL_W-1:0] mask);
    if ($isunknown(control) || ((control ^ expected) & mask) != '0) begin
      errors++;
      if (errors <= 10) begin
        $display(
            "gls-reset: %s cycle %0d: pix_tready %b rec_tvalid %b awready %b wready %b bvalid %b",
            phase, cycle, pix_tready, rec_tvalid, awready, wready, bvalid);
        $display("gls-reset:   arready %b rvalid %b irq %b rec_tlast %b, expected %b under mask %b",
                 arready, rvalid, irq, rec_tlast, expected, mask);
      end
    end
  endtask

  initial begin
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("idle_cycles=%d", idle_cycles));
    $display("gls-reset: netlist from X, %0d cycles in reset, %0d idle after it", reset_cycles,
             idle_cycles);

    // Check the outputs from the second reset edge on
    @(posedge clk);
    for (int cycle = 1; cycle < reset_cycles; cycle++) begin
      @(negedge clk);
      if (cycle >= 2) check("in reset", cycle, '0, '1);
      if (cycle % 50 == 0) $display("gls-reset: reset cycle %0d, %0d errors", cycle, errors);
    end

    // Release reset and expect the idle state, with the AXI4-Lite ready outputs known
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < idle_cycles; cycle++) begin
      @(negedge clk);
      check("after reset", cycle, 9'b1_0000_0000, 9'b1_1001_0111);
    end

    if (errors == 0) begin
      $display("PASS gls-reset: every control output known from the second reset edge on");
    end else begin
      $display("FAIL gls-reset: %0d cycles with a control output unknown or wrong", errors);
    end
    $finish;
  end

endmodule
