// Register block unit testbench

module apv_regs_tb
  import apv_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = 1280,
    parameter int unsigned MAX_HEIGHT = 1024
);

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int unsigned RANDOM_WRITES = 3000;
  localparam int unsigned COUNT_CYCLES = 2000;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic                         awvalid = 1'b0;
  logic                         awready;
  logic       [AXIL_ADDR_W-1:0] awaddr = '0;
  logic                         wvalid = 1'b0;
  logic                         wready;
  logic       [           31:0] wdata = '0;
  logic       [            3:0] wstrb = '0;
  logic                         bvalid;
  logic                         bready = 1'b0;
  logic       [            1:0] bresp;
  logic                         arvalid = 1'b0;
  logic                         arready;
  logic       [AXIL_ADDR_W-1:0] araddr = '0;
  logic                         rvalid;
  logic                         rready = 1'b0;
  logic       [           31:0] rdata;
  logic       [            1:0] rresp;
  cfg_t                         cfg_next;
  stat_evt_t                    stat = '0;
  logic       [    COUNT_W-1:0] live_tracks = '0;
  logic                         link_perf_valid = 1'b0;
  link_perf_t                   link_perf = '0;
  logic                         irq;

  apv_regs #(
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_axil_awvalid   (awvalid),
      .o_axil_awready   (awready),
      .i_axil_awaddr    (awaddr),
      .i_axil_awprot    (3'b000),
      .i_axil_wvalid    (wvalid),
      .o_axil_wready    (wready),
      .i_axil_wdata     (wdata),
      .i_axil_wstrb     (wstrb),
      .o_axil_bvalid    (bvalid),
      .i_axil_bready    (bready),
      .o_axil_bresp     (bresp),
      .i_axil_arvalid   (arvalid),
      .o_axil_arready   (arready),
      .i_axil_araddr    (araddr),
      .i_axil_arprot    (3'b000),
      .o_axil_rvalid    (rvalid),
      .i_axil_rready    (rready),
      .o_axil_rdata     (rdata),
      .o_axil_rresp     (rresp),
      .o_cfg_next       (cfg_next),
      .i_stat           (stat),
      .i_live_tracks    (live_tracks),
      .i_link_perf_valid(link_perf_valid),
      .i_link_perf      (link_perf),
      .o_irq            (irq)
  );

  always #1 clk = !clk;

  int unsigned errors = 0;
  int unsigned checks = 0;

  // Reference register file, written from the register map
  logic [31:0] model[logic [7:0]];
  logic [31:0] counts[logic [7:0]];
  logic [31:0] links[logic [7:0]];

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("apv_regs_tb: ERROR at %0t: %s", $time, what);
    end
  endtask

  function automatic bit is_rw(logic [7:0] addr);
    return addr inside {8'h04, 8'h08, 8'h0C, 8'h10, 8'h14, 8'h18, 8'h1C, 8'h24};
  endfunction

  function automatic bit is_counter(logic [7:0] addr);
    return addr inside {8'h40, 8'h44, 8'h4C, 8'h50, 8'h54, 8'h58, 8'h5C, 8'h60, 8'h64, 8'h68,
                        8'h6C, 8'h88};
  endfunction

  function automatic bit is_link(logic [7:0] addr);
    return addr inside {8'h70, 8'h74, 8'h78, 8'h7C, 8'h80, 8'h84};
  endfunction

  function automatic bit is_mapped(logic [7:0] addr);
    return is_rw(addr) || is_counter(addr) || is_link(addr) ||
        addr inside {8'h00, 8'h20, 8'h28, 8'h48};
  endfunction

  function automatic logic [31:0] field_mask(logic [7:0] addr);
    case (addr)
      8'h04:   return 32'h0000_0001;
      8'h08:   return 32'h07FF_07FF;
      8'h0C:   return 32'h0000_03FF;
      8'h10:   return 32'h03FF_0031;
      8'h14:   return 32'h007F_7F7F;
      8'h18:   return 32'h007F_7F7F;
      8'h1C:   return 32'h0000_0307;
      8'h24:   return 32'h0000_001F;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [6:0] radius(logic [6:0] value, int exp_max, logic [6:0] replacement);
    return ($signed(value[6:3]) > exp_max) ? replacement : value;
  endfunction

  // A birth radius above 24 pixels becomes 24 pixels
  function automatic logic [6:0] birth_radius(logic [6:0] value);
    real pixels = (1.0 + value[2:0] / 8.0) * (2.0 ** $signed(value[6:3]));
    return (pixels > 24.0) ? 7'h24 : value;
  endfunction

  // Apply the illegal value corrections
  function automatic logic [31:0] correct(logic [7:0] addr, logic [31:0] word);
    int unsigned width;
    int unsigned height;
    int unsigned cand;
    word &= field_mask(addr);
    case (addr)
      8'h08: begin
        width  = word[10:0] & ~32'd3;
        height = word[26:16];
        if (width < 64) width = 64;
        if (width > MAX_WIDTH) width = MAX_WIDTH;
        if (height < 16) height = 16;
        if (height > MAX_HEIGHT) height = MAX_HEIGHT;
        word[10:0]  = 11'(width);
        word[26:16] = 11'(height);
      end
      8'h18: begin
        word[6:0]   = radius(word[6:0], 2, 7'h17);
        word[14:8]  = radius(word[14:8], 2, 7'h17);
        word[22:16] = birth_radius(word[22:16]);
      end
      8'h1C: begin
        cand = word[2:0];
        if (cand == 0) cand = 1;
        if (cand > 4) cand = 4;
        word[2:0] = 3'(cand);
      end
      default: ;
    endcase
    return word;
  endfunction

  task automatic model_reset();
    model.delete();
    model[8'h04] = 32'h0000_0000;
    model[8'h08] = {5'd0, 11'd1024, 5'd0, 11'd1280};
    model[8'h0C] = 32'd64;
    model[8'h10] = {6'd0, 10'd24, 10'd0, 2'd2, 3'd0, 1'b1};
    model[8'h14] = 32'h0014_100C;
    model[8'h18] = 32'h0022_0A14;
    model[8'h1C] = 32'h0000_0104;
    model[8'h24] = 32'h0;
    model[8'h20] = 32'h0;
    counts.delete();
    for (int a = 8'h40; a <= 8'h6C; a += 4) counts[8'(a)] = 32'h0;
    counts[8'h88] = 32'h0;
    clear_links();
  endtask

  task automatic clear_links();
    for (int a = 8'h70; a <= 8'h84; a += 4) links[8'(a)] = 32'h0;
  endtask

  // A finished linking replaces the figures and may raise the maximum
  task automatic model_link(link_perf_t value);
    links[8'h70] = value.cycles;
    links[8'h74] = value.search;
    links[8'h78] = value.coast;
    links[8'h7C] = value.update;
    links[8'h80] = 32'(value.tracks);
    if (value.cycles > links[8'h84]) links[8'h84] = value.cycles;
  endtask

  // Draw linking figures, mostly small, sometimes near the top of the range
  function automatic link_perf_t random_link();
    link_perf_t value;
    value.cycles = ($urandom_range(0, 7) == 0) ? $urandom : 32'($urandom_range(0, 500000));
    value.search = $urandom;
    value.coast  = $urandom;
    value.update = $urandom;
    value.tracks = COUNT_W'($urandom);
    return value;
  endfunction

  function automatic logic [31:0] model_read(logic [7:0] addr);
    if (addr == 8'h00) return 32'h4150_5610;
    if (addr == 8'h48) return 32'(live_tracks);
    if (is_counter(addr)) return counts[addr];
    if (is_link(addr)) return links[addr];
    if (model.exists(addr)) return model[addr];
    return 32'h0;
  endfunction

  // Expected cfg_t fields from the model
  function automatic cfg_t model_cfg();
    cfg_t value;
    value.run                = model[8'h04][0];
    value.geom.width         = model[8'h08][10:0];
    value.geom.height        = model[8'h08][26:16];
    value.geom.black         = model[8'h0C][9:0];
    value.detect.ref16       = model[8'h10][0];
    value.detect.guard       = model[8'h10][5:4];
    value.detect.min_amp     = model[8'h10][25:16];
    value.detect.censor      = model[8'h14][6:0];
    value.detect.edge_factor = model[8'h14][14:8];
    value.detect.k           = model[8'h14][22:16];
    value.link.r1            = model[8'h18][6:0];
    value.link.r2            = model[8'h18][14:8];
    value.link.rb            = model[8'h18][22:16];
    value.link.max_cand      = model[8'h1C][2:0];
    value.link.gap           = model[8'h1C][9:8];
    return value;
  endfunction

  // AXI4-Lite master, driven and sampled at the falling edge
  task automatic send_aw(logic [7:0] addr, int unsigned delay);
    repeat (delay) @(negedge clk);
    awvalid = 1'b1;
    awaddr  = addr;
    while (!awready) @(negedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    awaddr  = 8'($urandom);
  endtask

  task automatic send_w(logic [31:0] data, logic [3:0] strb, int unsigned delay);
    repeat (delay) @(negedge clk);
    wvalid = 1'b1;
    wdata  = data;
    wstrb  = strb;
    while (!wready) @(negedge clk);
    @(negedge clk);
    wvalid = 1'b0;
    wdata  = $urandom;
  endtask

  task automatic axi_write(logic [7:0] addr, logic [31:0] data, logic [3:0] strb,
                           output logic [1:0] resp);
    int unsigned aw_delay = $urandom_range(0, 3);
    int unsigned w_delay = $urandom_range(0, 3);
    int unsigned b_delay = $urandom_range(0, 3);
    fork
      send_aw(addr, aw_delay);
      send_w(data, strb, w_delay);
    join
    repeat (b_delay) begin
      check(!awready && !wready, "a second write was accepted while BVALID was pending");
      @(negedge clk);
    end
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axi_read(logic [7:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int unsigned r_delay = $urandom_range(0, 3);
    arvalid = 1'b1;
    araddr  = addr;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    repeat (r_delay) begin
      check(!arready, "a second read was accepted while RVALID was pending");
      @(negedge clk);
    end
    rready = 1'b1;
    while (!rvalid) @(negedge clk);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  // Write through the bus and the model
  task automatic write_reg(logic [7:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [ 1:0] resp;
    logic [31:0] mask;
    axi_write(addr, data, strb, resp);
    check(resp == (is_mapped(addr) ? OKAY : SLVERR), $sformatf(
          "write 0x%02h answered %0d", addr, resp));
    for (int i = 0; i < 4; i++) mask[8*i+:8] = {8{strb[i]}};
    if (is_rw(addr)) begin
      model[addr] = correct(addr, (model[addr] & ~mask) | (data & mask));
    end else if (addr == 8'h20) begin
      model[addr] &= ~(data & mask);
    end else if (addr == 8'h28 && strb[0] && data[0]) begin
      foreach (counts[a]) counts[a] = 32'h0;
      clear_links();
    end
  endtask

  task automatic read_check(logic [7:0] addr);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    check(resp == (is_mapped(addr) ? OKAY : SLVERR), $sformatf(
          "read 0x%02h answered %0d", addr, resp));
    check(data == model_read(addr), $sformatf(
          "read 0x%02h returned %08h, expected %08h", addr, data, model_read(addr)));
  endtask

  task automatic read_all();
    for (int a = 0; a < 256; a += 4) read_check(8'(a));
    check(cfg_next == model_cfg(), "o_cfg_next differs from the register contents");
  endtask

  // Check the ports once reset has taken effect at an edge, and in the first cycle after it
  logic reset_sampled;

  always @(posedge clk) begin
    reset_sampled <= !rst_n;
  end

  always @(negedge clk) begin
    if (reset_sampled) begin
      check(!awready && !wready && !arready && !bvalid && !rvalid,
            "a ready or valid is high in reset or in the first cycle after it");
    end
  end

  // Count the events that reach the counters
  task automatic drive_events(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      stat               = '0;
      stat.frame         = ($urandom_range(0, 3) == 0);
      stat.input_error   = ($urandom_range(0, 7) == 0);
      stat.peaks         = 2'($urandom_range(0, 2));
      stat.drop_fifo     = 2'($urandom_range(0, 5) == 0 ? $urandom_range(1, 2) : 0);
      stat.drop_cap      = ($urandom_range(0, 5) == 0);
      stat.born          = ($urandom_range(0, 3) == 0);
      stat.ended         = ($urandom_range(0, 3) == 0);
      stat.drop_unlinked = ($urandom_range(0, 5) == 0);
      stat.drop_table    = ($urandom_range(0, 9) == 0);
      stat.late          = ($urandom_range(0, 9) == 0);
      stat.drop_late     = ($urandom_range(0, 9) == 0);
      stat.acct_lost     = ($urandom_range(0, 19) == 0);
      stat.batch_done    = ($urandom_range(0, 9) == 0);
      live_tracks        = COUNT_W'($urandom);
      link_perf_valid    = ($urandom_range(0, 15) == 0);
      link_perf          = random_link();
      model_events(stat);
      if (link_perf_valid) model_link(link_perf);
    end
    @(negedge clk);
    stat = '0;
    link_perf_valid = 1'b0;
  endtask

  task automatic model_events(stat_evt_t value);
    counts[8'h40] += 32'(value.frame);
    counts[8'h44] += 32'(value.peaks);
    counts[8'h4C] += 32'(value.born);
    counts[8'h50] += 32'(value.ended);
    counts[8'h54] += 32'(value.drop_fifo);
    counts[8'h58] += 32'(value.drop_cap);
    counts[8'h5C] += 32'(value.drop_unlinked);
    counts[8'h60] += 32'(value.drop_table);
    counts[8'h64] += 32'(value.late);
    counts[8'h68] += 32'(value.input_error);
    counts[8'h6C] += 32'(value.drop_late);
    counts[8'h88] += 32'(value.acct_lost);
    model[8'h20][0] |= value.batch_done;
    model[8'h20][1] |= (value.drop_fifo != 0) || value.drop_cap || value.drop_unlinked
                     || value.drop_table || value.drop_late;
    model[8'h20][2] |= value.late;
    model[8'h20][3] |= value.input_error;
    model[8'h20][4] |= value.acct_lost;
  endtask

  // Write in one cycle with both channels, optionally checking that o_cfg_next holds the old set
  // until the write's edge, or with an event in that cycle
  task automatic write_in_one_cycle(logic [7:0] addr, logic [31:0] data, bit check_held,
                                    stat_evt_t event_value, bit with_link = 1'b0);
    cfg_t cfg_before;
    @(negedge clk);
    check(awready && wready, "write channels not ready for a single-cycle write");
    awvalid         = 1'b1;
    awaddr          = addr;
    wvalid          = 1'b1;
    wdata           = data;
    wstrb           = 4'hF;
    stat            = event_value;
    link_perf_valid = with_link;
    link_perf       = random_link();
    cfg_before      = cfg_next;
    @(negedge clk);
    awvalid         = 1'b0;
    wvalid          = 1'b0;
    stat            = '0;
    link_perf_valid = 1'b0;
    if (check_held) begin
      check(cfg_before == model_cfg(), "o_cfg_next in the write cycle already held the write");
    end
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
  endtask

  initial begin
    int unsigned        seed;
    logic        [ 7:0] addr;
    logic        [31:0] data;
    logic        [ 1:0] resp;
    stat_evt_t          event_value;
    cfg_t               committed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    $display("apv_regs_tb: access in the first cycle after reset");
    fork
      read_check(8'h00);
      begin
        @(negedge clk);
        check(awready && wready && arready, "not ready in the second cycle after reset");
      end
    join

    $display("apv_regs_tb: reset values and unmapped reads");
    read_all();

    $display("apv_regs_tb: illegal values");
    for (int i = 0; i < 64; i++) begin
      write_reg(8'h08, {
                5'd0,
                11'($urandom_range(0, 40) + (i < 32 ? 0 : 1000 + 30 * i)),
                5'd0,
                11'($urandom_range(0, 2047))
                }, 4'hF);
      read_check(8'h08);
    end
    for (int cand = 0; cand < 8; cand++) begin
      write_reg(8'h1C, {22'd0, 2'(cand), 5'd0, 3'(cand)}, 4'hF);
      read_check(8'h1C);
    end
    for (int e = 0; e < 16; e++) begin
      write_reg(8'h18, {9'd0, 4'(e), 3'(e), 1'b0, 4'(e + 1), 3'(e), 1'b0, 4'(e), 3'(7 - e)}, 4'hF);
      read_check(8'h18);
      check(cfg_next == model_cfg(), "o_cfg_next differs after a LINK0 write");
    end
    for (int code = 0; code < 128; code++) begin
      write_reg(8'h18, {9'd0, 7'(code), 16'h0A14}, 4'hF);
      read_check(8'h18);
    end
    write_reg(8'h18, {9'd0, 7'h25, 16'h0A14}, 4'hF);
    check(cfg_next.link.rb == 7'h24, "rb of 26 pixels not corrected to 24 pixels");
    write_reg(8'h18, {9'd0, 7'h24, 16'h0A14}, 4'hF);
    check(cfg_next.link.rb == 7'h24, "rb of 24 pixels not kept");
    write_reg(8'h18, {9'd0, 7'h2C, 16'h0A14}, 4'hF);
    check(cfg_next.link.rb == 7'h24, "rb of 48 pixels not corrected to 24 pixels");

    $display("apv_regs_tb: random writes with strobes, unmapped and read-only addresses");
    for (int i = 0; i < RANDOM_WRITES; i++) begin
      addr = ($urandom_range(0, 3) == 0) ? 8'($urandom) & 8'hFC : 8'($urandom_range(0, 11) * 4);
      write_reg(addr, $urandom, 4'($urandom));
      if ($urandom_range(0, 3) == 0) read_check(8'($urandom_range(0, 11) * 4));
      if ($urandom_range(0, 9) == 0) read_check(8'($urandom) & 8'hFC);
    end
    read_all();

    $display("apv_regs_tb: a second address or data beat waits for the first write");
    for (int order = 0; order < 2; order++) begin
      @(negedge clk);
      if (order == 0) begin
        awvalid = 1'b1;
        awaddr  = 8'h0C;
      end else begin
        wvalid = 1'b1;
        wdata  = 32'h155;
        wstrb  = 4'hF;
      end
      @(negedge clk);
      if (order == 0) begin
        awaddr = 8'h04;
      end else begin
        wdata = 32'h0;
      end
      repeat (3) begin
        check(order == 0 ? !awready : !wready, "a second beat was accepted before the write");
        @(negedge clk);
      end
      awvalid = 1'b0;
      wvalid  = 1'b0;
      if (order == 0) begin
        send_w(32'h155, 4'hF, 0);
      end else begin
        send_aw(8'h0C, 0);
      end
      bready = 1'b1;
      while (!bvalid) @(negedge clk);
      @(negedge clk);
      bready = 1'b0;
      model[8'h0C] = 32'h155;
      read_all();
    end

    $display("apv_regs_tb: counters, interrupts and W1C");
    write_reg(8'h28, 32'h1, 4'h1);
    write_reg(8'h20, 32'h1F, 4'hF);
    drive_events(COUNT_CYCLES);
    read_all();
    for (int bits = 0; bits < 32; bits++) begin
      write_reg(8'h24, 32'(bits), 4'hF);
      @(negedge clk);
      check(irq == |(model[8'h20][4:0] & 5'(bits)), $sformatf("o_irq wrong for enable %h", bits));
    end
    write_reg(8'h20, 32'h15, 4'h1);
    read_check(8'h20);
    write_reg(8'h20, 32'h1F, 4'hE);
    read_check(8'h20);
    @(negedge clk);
    check(irq == |(model[8'h20][4:0] & model[8'h24][4:0]), "o_irq wrong after a clear");

    $display("apv_regs_tb: each interrupt source alone");
    for (int source = 0; source < 13; source++) begin
      write_reg(8'h20, 32'h1F, 4'h1);
      @(negedge clk);
      stat = '0;
      case (source)
        0: stat.batch_done = 1'b1;
        1: stat.drop_fifo = 2'd1;
        2: stat.drop_fifo = 2'd2;
        3: stat.drop_cap = 1'b1;
        4: stat.drop_unlinked = 1'b1;
        5: stat.drop_table = 1'b1;
        6: stat.drop_late = 1'b1;
        7: stat.late = 1'b1;
        8: stat.input_error = 1'b1;
        9: stat.frame = 1'b1;
        10: stat.born = 1'b1;
        11: stat.acct_lost = 1'b1;
        default: stat.ended = 1'b1;
      endcase
      model_events(stat);
      @(negedge clk);
      stat = '0;
      read_check(8'h20);
    end
    read_all();

    $display("apv_regs_tb: an event in the cycle of a clearing write");
    drive_events(50);
    event_value = '0;
    event_value.batch_done = 1'b1;
    event_value.input_error = 1'b1;
    write_in_one_cycle(8'h20, 32'h1F, 1'b0, event_value);
    model[8'h20] = 32'h9;
    read_check(8'h20);
    event_value = '0;
    event_value.frame = 1'b1;
    event_value.peaks = 2'd2;
    write_in_one_cycle(8'h28, 32'h1, 1'b0, event_value, 1'b1);
    foreach (counts[a]) counts[a] = 32'h0;
    clear_links();
    model[8'h20] = 32'h9;
    read_all();
    drive_events(20);
    write_reg(8'h28, 32'h0, 4'hF);
    write_reg(8'h28, 32'h1, 4'hE);
    drive_events(20);
    read_all();

    $display("apv_regs_tb: linking figures, maximum and clear");
    for (int i = 0; i < 200; i++) begin
      @(negedge clk);
      link_perf_valid = ($urandom_range(0, 2) == 0);
      link_perf = random_link();
      if (link_perf_valid) model_link(link_perf);
      @(negedge clk);
      link_perf_valid = 1'b0;
      if (i % 8 == 0) begin
        for (int a = 8'h70; a <= 8'h84; a += 4) read_check(8'(a));
      end
      if (i % 50 == 49) write_reg(8'h28, 32'h1, 4'h1);
    end
    write_reg(8'h70, 32'hFFFF_FFFF, 4'hF);
    write_reg(8'h84, 32'hFFFF_FFFF, 4'hF);
    read_all();

    $display("apv_regs_tb: a linking figure read in the cycle it changes");
    @(negedge clk);
    arvalid = 1'b1;
    araddr = 8'h70;
    link_perf_valid = 1'b1;
    link_perf = random_link();
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    link_perf_valid = 1'b0;
    rready = 1'b1;
    while (!rvalid) @(negedge clk);
    check(rdata == links[8'h70], $sformatf(
          "LINK_CYCLES read in the update cycle returned %08h, expected %08h", rdata, links[8'h70]
          ));
    @(negedge clk);
    rready = 1'b0;
    model_link(link_perf);
    read_all();

    $display("apv_regs_tb: counter saturation");
    force u_dut.count_r = {12{32'hFFFF_FFF0}};
    @(negedge clk);
    release u_dut.count_r;
    foreach (counts[a]) counts[a] = 32'hFFFF_FFF0;
    drive_events(40);
    foreach (counts[a]) if (counts[a] < 32'hFFFF_FFF0) counts[a] = 32'hFFFF_FFFF;
    read_all();

    $display("apv_regs_tb: o_cfg_next takes a write at its edge");
    write_in_one_cycle(8'h08, {5'd0, 11'd512, 5'd0, 11'd640}, 1'b1, '0);
    model[8'h08] = correct(8'h08, {5'd0, 11'd512, 5'd0, 11'd640});
    check(cfg_next.geom.width == 11'd640, "write missing from o_cfg_next after its edge");
    @(negedge clk);
    write_reg(8'h04, 32'h1, 4'hF);
    committed = cfg_next;
    check(committed.run, "control write missing from o_cfg_next");
    read_all();

    $display("apv_regs_tb: reset in mid-transaction");
    fork
      send_aw(8'h0C, 0);
    join
    apply_reset(2);
    wvalid = 1'b1;
    wdata  = 32'h3FF;
    wstrb  = 4'hF;
    @(negedge clk);
    check(awready && wready && arready, "not ready in the second cycle after reset");
    @(negedge clk);
    wvalid = 1'b0;
    @(negedge clk);
    check(!bvalid, "a write completed with only W after reset");
    awvalid = 1'b1;
    awaddr  = 8'h0C;
    @(negedge clk);
    awvalid = 1'b0;
    model[8'h0C] = 32'h3FF;
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    @(negedge clk);
    bready = 1'b0;
    read_all();
    fork
      begin
        arvalid = 1'b1;
        araddr  = 8'h08;
        @(negedge clk);
        arvalid = 1'b0;
      end
    join
    apply_reset(1);
    check(!rvalid, "read response survived a reset");
    read_all();

    $display("apv_regs_tb: write and read taken at the first reset edge");
    @(negedge clk);
    check(awready && wready && arready, "not ready before the reset");
    awvalid = 1'b1;
    awaddr  = 8'h0C;
    wvalid  = 1'b1;
    wdata   = 32'h155;
    wstrb   = 4'hF;
    arvalid = 1'b1;
    araddr  = 8'h0C;
    bready  = 1'b1;
    rready  = 1'b1;
    rst_n   = 1'b0;
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    repeat (3) begin
      check(!bvalid && !rvalid, "a request taken at the first reset edge was answered");
      @(negedge clk);
    end
    bready = 1'b0;
    rready = 1'b0;
    read_all();

    $display("apv_regs_tb: %0d checks", checks);
    if (errors == 0) begin
      $display("PASS apv_regs_tb");
    end else begin
      $display("FAIL apv_regs_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
