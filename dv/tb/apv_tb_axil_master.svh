// AXI4-Lite master

class apv_tb_axil_master;

  virtual apv_tb_axil_if vif;
  int writes;
  int reads;
  bit irq_enabled;
  bit read_busy;

  function new(virtual apv_tb_axil_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.awvalid = 1'b0;
    vif.awaddr  = '0;
    vif.awprot  = '0;
    vif.wvalid  = 1'b0;
    vif.wdata   = '0;
    vif.wstrb   = '0;
    vif.bready  = 1'b0;
    vif.arvalid = 1'b0;
    vif.araddr  = '0;
    vif.arprot  = '0;
    vif.rready  = 1'b0;
  endfunction

  // Offer AW and W in a random order, then take B after a random delay
  task write(bit [7:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    int order;
    int aw_delay;
    int w_delay;
    bit [1:0] resp;
    bit [1:0] expected;

    order = $urandom_range(2);
    case (order)
      0: begin
        aw_delay = 0;
        w_delay  = $urandom_range(1, 3);
      end
      1: begin
        aw_delay = $urandom_range(1, 3);
        w_delay  = 0;
      end
      default: begin
        aw_delay = 0;
        w_delay  = 0;
      end
    endcase

    fork
      begin
        repeat (aw_delay) @(posedge vif.clk);
        vif.awvalid <= 1'b1;
        vif.awaddr  <= addr;
        vif.awprot  <= 3'($urandom);
        do @(posedge vif.clk); while (!vif.awready);
        vif.awvalid <= 1'b0;
        vif.awaddr  <= 8'($urandom);
      end
      begin
        repeat (w_delay) @(posedge vif.clk);
        vif.wvalid <= 1'b1;
        vif.wdata  <= data;
        vif.wstrb  <= strb;
        do @(posedge vif.clk); while (!vif.wready);
        vif.wvalid <= 1'b0;
        vif.wdata  <= $urandom;
        vif.wstrb  <= 4'($urandom);
      end
    join

    repeat ($urandom_range(2)) @(posedge vif.clk);
    vif.bready <= 1'b1;
    do @(posedge vif.clk); while (!vif.bvalid);
    resp = vif.bresp;
    vif.bready <= 1'b0;
    writes++;
    if (addr == 8'h24 && strb[0] && data[3:0] != '0) irq_enabled = 1'b1;

    expected = expected_resp(addr);
    if (resp != expected) begin
      fail($sformatf(
           "write 0x%02h = 0x%08h answered BRESP %0d, expected %0d", addr, data, resp, expected));
    end
  endtask

  task read(bit [7:0] addr, output bit [31:0] data, output bit [1:0] resp);
    bit [1:0] expected;

    while (read_busy) @(posedge vif.clk);
    read_busy = 1'b1;
    vif.arvalid <= 1'b1;
    vif.araddr  <= addr;
    vif.arprot  <= 3'($urandom);
    do @(posedge vif.clk); while (!vif.arready);
    vif.arvalid <= 1'b0;
    vif.araddr  <= 8'($urandom);

    repeat ($urandom_range(2)) @(posedge vif.clk);
    vif.rready <= 1'b1;
    do @(posedge vif.clk); while (!vif.rvalid);
    data = vif.rdata;
    resp = vif.rresp;
    vif.rready <= 1'b0;
    read_busy = 1'b0;
    reads++;

    expected = expected_resp(addr);
    if (resp != expected) begin
      fail($sformatf("read 0x%02h answered RRESP %0d, expected %0d", addr, resp, expected));
    end
    if (expected == RESP_SLVERR && data != '0) begin
      fail($sformatf("unmapped read 0x%02h returned 0x%08h", addr, data));
    end
    if (addr[7:2] == '0 && data != 32'h4150_5601) fail($sformatf("ID reads 0x%08h", data));
  endtask

  // Read random registers in the background, mostly mapped ones
  task poll(int mean_gap);
    bit [ 7:0] addr;
    bit [31:0] data;
    bit [ 1:0] resp;

    forever begin
      repeat ($urandom_range(0, 2 * mean_gap)) @(posedge vif.clk);
      if ($urandom_range(7) == 0) addr = 8'($urandom);
      else addr = 8'($urandom_range(0, 8'h87));
      read(addr, data, resp);
    end
  endtask

endclass
