// AXI4-Lite master

class apv_tb_axil_master;

  virtual apv_tb_axil_if vif;
  int writes;
  int reads;
  bit read_busy;
  int address_wait;
  int unsigned stress_state;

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

  // Draw from a generator of its own, which takes nothing from the $urandom stream of the case
  function int unsigned draw(int unsigned limit);
    stress_state ^= stress_state << 13;
    stress_state ^= stress_state >> 17;
    stress_state ^= stress_state << 5;
    return stress_state % (limit + 1);
  endfunction

  function bit [7:0] stress_address();
    int unsigned pick;
    pick = draw(15);
    if (pick == 0) return 8'(draw(255));
    if (pick < 4) return 8'(8'h04 + 4 * draw(7)) | 8'(draw(3));
    if (pick < 12) return 8'(8'h04 + 4 * draw(8));
    return 8'(4 * draw(8'h8C / 4));
  endfunction

  // Drive ready on one response channel until the given number of responses is taken
  task automatic take_responses(bit read_channel, int count);
    int taken;
    int waited;

    while (taken < count) begin
      if (read_channel) vif.rready <= draw(3) != 0;
      else vif.bready <= draw(3) != 0;
      @(posedge vif.clk);
      if (read_channel ? (vif.rvalid && vif.rready) : (vif.bvalid && vif.bready)) begin
        taken++;
        waited = 0;
      end else if (++waited > 2000) begin
        fail($sformatf(
             "AXI4-Lite: %s response %0d of %0d did not come within 2000 cycles",
             read_channel ? "read" : "write",
             taken,
             count
             ));
      end
    end
    if (read_channel) vif.rready <= 1'b0;
    else vif.bready <= 1'b0;
  endtask

  // Offer a list of requests on one address channel, back to back or with short gaps
  task automatic offer_requests(int channel, ref bit [7:0] addr[$], ref bit [31:0] data[$],
                                ref bit [3:0] strb[$]);
    int waited;

    foreach (addr[i]) begin
      repeat ((draw(2) == 0) ? draw(3) : 0) @(posedge vif.clk);
      case (channel)
        0: begin
          vif.arvalid <= 1'b1;
          vif.araddr  <= addr[i];
          vif.arprot  <= 3'(draw(7));
        end
        1: begin
          vif.awvalid <= 1'b1;
          vif.awaddr  <= addr[i];
          vif.awprot  <= 3'(draw(7));
        end
        default: begin
          vif.wvalid <= 1'b1;
          vif.wdata  <= data[i];
          vif.wstrb  <= strb[i];
        end
      endcase
      waited = 0;
      do begin
        @(posedge vif.clk);
        if (++waited > 2000)
          fail($sformatf("AXI4-Lite: channel %0d request %0d never taken", channel, i));
      end while (!(channel == 0 ? vif.arready : (channel == 1 ? vif.awready : vif.wready)));
      case (channel)
        0: vif.arvalid <= 1'b0;
        1: vif.awvalid <= 1'b0;
        default: vif.wvalid <= 1'b0;
      endcase
    end
  endtask

  // Reads and writes on all five channels at once, with the same word often on both sides
  task automatic stress(int count);
    bit [ 7:0] read_addr  [$];
    bit [ 7:0] write_addr [$];
    bit [31:0] write_data [$];
    bit [ 3:0] write_strb [$];
    bit [31:0] unused_data[$];
    bit [ 3:0] unused_strb[$];
    bit [ 7:0] addr;
    bit [31:0] data;

    for (int i = 0; i < count; i++) begin
      addr = stress_address();
      data = {16'(draw(16'hFFFF)), 16'(draw(16'hFFFF))};

      // Keep STAT_CLEAR and IRQ_STATUS writes without effect, so the counters stay comparable
      if ((addr & 8'hFC) inside {8'h20, 8'h28}) data = '0;
      write_addr.push_back(addr);
      write_data.push_back(data);
      write_strb.push_back(4'(draw(15)));
      read_addr.push_back((draw(1) == 0) ? addr : stress_address());
    end
    fork
      offer_requests(0, read_addr, unused_data, unused_strb);
      offer_requests(1, write_addr, write_data, write_strb);
      offer_requests(2, write_addr, write_data, write_strb);
      take_responses(1'b1, count);
      take_responses(1'b0, count);
    join
    reads += count;
    writes += count;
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
      w_done |= vif.wready;
    end
    vif.bready <= 1'b1;
    do @(posedge vif.clk); while (!vif.bvalid);
    resp = vif.bresp;
    vif.bready <= 1'b0;
    writes++;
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
      fail($sformatf(
           "read 0x%02h returned 0x%08h, expected 0x%08h (mask 0x%08h)", addr, data, expected, mask
           ));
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
