// Reset driver

class apv_tb_reset;

  virtual apv_tb_reset_if vif;
  apv_tb_axil_master axil;
  apv_tb_host_monitor monitor;
  virtual apv_tb_pix_if pix;
  int resets;

  function new(virtual apv_tb_reset_if vif, apv_tb_axil_master axil);
    this.vif  = vif;
    this.axil = axil;
  endfunction

  // Hold reset, then use the register port from the first cycle after it
  task apply(int cycles, bit overlap = 1'b0, bit mid_traffic = 1'b0);
    note($sformatf("reset: held for %0d cycles", cycles));
    if (mid_traffic) cut_transfers();
    vif.rst_n <= 1'b0;

    // Offer sensor beats during reset, a start of frame first, which the block must lose
    for (int i = 0; i < cycles; i++) begin
      pix.tvalid <= 1'b1;
      pix.tdata  <= 40'({axil.draw(32'hFFFF_FFFF), 8'(axil.draw(255))});
      pix.tuser  <= (i == 0) || axil.draw(7) == 0;
      pix.tlast  <= axil.draw(3) == 0;
      @(posedge vif.clk);
    end
    pix.tvalid <= 1'b0;
    vif.rst_n  <= 1'b1;
    resets++;
    if (!overlap) begin
      fork
        first_read();
        first_write();
      join
      check_registers();
      return;
    end

    // Return at once, so the caller offers its own first-cycle accesses beside the read
    fork
      first_read();
    join_none
    #0;
  endtask

  // Leave a read and a write unanswered when reset comes, so no stale response may follow it
  task cut_transfers();
    bit [7:0] read_word;
    bit [7:0] write_word;
    bit ar_done;
    bit aw_done;
    bit w_done;

    read_word  = 8'(4 * axil.draw(8'h22));
    write_word = 8'(8'h04 + 4 * axil.draw(6));
    axil.vif.rready  <= 1'b0;
    axil.vif.bready  <= 1'b0;
    axil.vif.arvalid <= 1'b1;
    axil.vif.araddr  <= read_word;
    axil.vif.awvalid <= 1'b1;
    axil.vif.awaddr  <= write_word;
    axil.vif.wvalid  <= 1'b1;
    axil.vif.wdata   <= {axil.draw(32'hFFFF_FFFF)};
    axil.vif.wstrb   <= 4'hF;
    for (int i = 0; i < 4 && !(ar_done && aw_done && w_done); i++) begin
      @(posedge vif.clk);
      ar_done |= axil.vif.arready;
      aw_done |= axil.vif.awready;
      w_done |= axil.vif.wready;
      if (ar_done) axil.vif.arvalid <= 1'b0;
      if (aw_done) axil.vif.awvalid <= 1'b0;
      if (w_done) axil.vif.wvalid <= 1'b0;
    end
    axil.vif.arvalid <= 1'b0;
    axil.vif.awvalid <= 1'b0;
    axil.vif.wvalid  <= 1'b0;
    note($sformatf(
         "reset: cuts a read of 0x%02h (taken %0d) and a write of 0x%02h (taken %0d %0d)",
         read_word,
         ar_done,
         write_word,
         aw_done,
         w_done
         ));
  endtask

  task first_read();
    bit [31:0] id_value;
    bit [ 1:0] id_resp;

    // The readies rise in the second cycle after reset, so the read waits exactly one cycle
    axil.read(8'h00, id_value, id_resp);
    if (axil.address_wait != 2) begin
      fail($sformatf(
           "ID read offered in the first cycle after reset taken at edge %0d, expected edge 2",
           axil.address_wait
           ));
    end
  endtask

  // Write in the first cycle after reset, beside the ID read
  task first_write();
    bit [31:0] black;

    black = 32'(axil.draw(10'h3FF));
    axil.offer_write(8'h0C, black, 4'hF, 1'b0);
    @(posedge vif.clk);
    if (axil.vif.awready || axil.vif.wready) begin
      fail($sformatf(
           "write channel ready in the first cycle after reset (awready %0d wready %0d)",
           axil.vif.awready,
           axil.vif.wready
           ));
    end
    @(posedge vif.clk);
    if (!axil.vif.awready || !axil.vif.wready) begin
      fail($sformatf(
           "write offered in the first cycle after reset not taken in the second (awready %0d wready %0d)",
           axil.vif.awready,
           axil.vif.wready
           ));
    end
    axil.finish_write(8'h0C, black, 1'b1, 1'b1);
    axil.check_read(8'h0C, black, 32'hFFFF_FFFF);
  endtask

  // Read every word, stress the register port, then put back the reset values
  task check_registers();
    bit [31:0] data;
    bit [ 1:0] resp;

    for (int word = 0; word <= 8'h8C; word += 4) begin
      axil.read(8'(word), data, resp);
      if (word >= 8'h20 && word != 8'h24 && word != 8'h28 && data != '0) begin
        fail($sformatf("register 0x%02h reads 0x%08h after reset, expected 0", word, data));
      end
    end
    axil.stress(24);
    for (int word = 8'h04; word <= 8'h1C; word += 4) begin
      axil.write(8'(word), apv_tb_host_monitor::reset_value(8'(word)));
    end
    axil.write(8'h24, 32'h0);
    note($sformatf(
         "reset: register port stressed, every word read, %0d reads in the write cycle of their word",
         monitor.same_cycle_accesses
         ));
  endtask

endclass
