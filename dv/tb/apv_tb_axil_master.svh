// AXI4-Lite master

class apv_tb_axil_master;

  virtual apv_tb_axil_if vif;
  int writes;
  int reads;
  bit irq_enabled;
  bit read_busy;
  int address_wait;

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
    if (addr[7:2] == 6'h09 && strb[0] && data[4:0] != '0) irq_enabled = 1'b1;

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
    address_wait = 0;
    do begin
      @(posedge vif.clk);
      address_wait++;
    end while (!vif.arready);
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
    if (addr[7:2] == '0 && data != 32'h4150_5610) fail($sformatf("ID reads 0x%08h", data));
  endtask

  // Look for both write channels ready before the next edge, for at most limit cycles
  task wait_write_ready(int limit);
    for (int i = 0; i < limit; i++) begin
      @(posedge vif.clk);
      #(200ps);
      if (vif.awready && vif.wready) return;
    end
  endtask

  // Offer AW and W together now, blocking when called between edges
  task offer_write(bit [7:0] addr, bit [31:0] data, bit [3:0] strb, bit between_edges);
    if (between_edges) begin
      vif.awvalid = 1'b1;
      vif.awaddr  = addr;
      vif.wvalid  = 1'b1;
      vif.wdata   = data;
      vif.wstrb   = strb;
    end else begin
      vif.awvalid <= 1'b1;
      vif.awaddr  <= addr;
      vif.wvalid  <= 1'b1;
      vif.wdata   <= data;
      vif.wstrb   <= strb;
    end
  endtask

  // Finish a write offered with offer_write, given what the first edge accepted
  task finish_write(bit [7:0] addr, bit [31:0] data, bit aw_done, bit w_done);
    bit [1:0] resp;
    bit [1:0] expected;

    forever begin
      if (aw_done) vif.awvalid <= 1'b0;
      if (w_done) vif.wvalid <= 1'b0;
      if (aw_done && w_done) break;
      @(posedge vif.clk);
      aw_done |= vif.awready;
      w_done  |= vif.wready;
    end
    vif.bready <= 1'b1;
    do @(posedge vif.clk); while (!vif.bvalid);
    resp = vif.bresp;
    vif.bready <= 1'b0;
    writes++;
    if (addr[7:2] == 6'h09 && data[4:0] != '0) irq_enabled = 1'b1;
    expected = expected_resp(addr);
    if (resp != expected) begin
      fail($sformatf(
           "write 0x%02h = 0x%08h answered BRESP %0d, expected %0d", addr, data, resp, expected));
    end
  endtask

  // Read one register and compare the bits of mask
  task check_read(bit [7:0] addr, bit [31:0] expected, bit [31:0] mask);
    bit [31:0] data;
    bit [ 1:0] resp;

    read(addr, data, resp);
    if ((data & mask) != (expected & mask)) begin
      fail($sformatf("read 0x%02h returned 0x%08h, expected 0x%08h (mask 0x%08h)", addr, data,
                     expected, mask));
    end
    note($sformatf("axil: read 0x%02h = 0x%08h as expected", addr, data));
  endtask

  // Wait for o_irq to reach a level
  task wait_irq(bit level, int limit);
    for (int i = 0; i < limit; i++) begin
      if (vif.irq == level) begin
        note($sformatf("axil: o_irq is %0d", level));
        return;
      end
      @(posedge vif.clk);
    end
    fail($sformatf("o_irq did not reach %0d within %0d cycles", level, limit));
  endtask

  // Read random registers in the background, mostly mapped ones
  task poll(int mean_gap);
    bit [ 7:0] addr;
    bit [31:0] data;
    bit [ 1:0] resp;

    forever begin
      repeat ($urandom_range(0, 2 * mean_gap)) @(posedge vif.clk);
      if ($urandom_range(7) == 0) addr = 8'($urandom);
      else addr = 8'($urandom_range(0, 8'h8B));
      read(addr, data, resp);
    end
  endtask

endclass
