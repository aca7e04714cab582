// Arua-PTV top-level testbench

module apv_tb;
  import apv_tb_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam realtime HALF_PERIOD = 1.042ns;

  logic clk = 1'b0;
  logic rst_n;
  logic irq;

  always #(HALF_PERIOD) clk = ~clk;

  apv_tb_reset_if reset_if (.clk(clk));
  assign rst_n = reset_if.rst_n;

  apv_tb_pix_if pix_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  apv_tb_rec_if rec_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  apv_tb_axil_if axil_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  assign axil_if.irq = irq;

  apv_top u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_pix_tvalid  (pix_if.tvalid),
      .o_pix_tready  (pix_if.tready),
      .i_pix_tdata   (pix_if.tdata),
      .i_pix_tuser   (pix_if.tuser),
      .i_pix_tlast   (pix_if.tlast),
      .o_rec_tvalid  (rec_if.tvalid),
      .i_rec_tready  (rec_if.tready),
      .o_rec_tdata   (rec_if.tdata),
      .o_rec_tlast   (rec_if.tlast),
      .i_axil_awvalid(axil_if.awvalid),
      .o_axil_awready(axil_if.awready),
      .i_axil_awaddr (axil_if.awaddr),
      .i_axil_awprot (axil_if.awprot),
      .i_axil_wvalid (axil_if.wvalid),
      .o_axil_wready (axil_if.wready),
      .i_axil_wdata  (axil_if.wdata),
      .i_axil_wstrb  (axil_if.wstrb),
      .o_axil_bvalid (axil_if.bvalid),
      .i_axil_bready (axil_if.bready),
      .o_axil_bresp  (axil_if.bresp),
      .i_axil_arvalid(axil_if.arvalid),
      .o_axil_arready(axil_if.arready),
      .i_axil_araddr (axil_if.araddr),
      .i_axil_arprot (axil_if.arprot),
      .o_axil_rvalid (axil_if.rvalid),
      .i_axil_rready (axil_if.rready),
      .o_axil_rdata  (axil_if.rdata),
      .o_axil_rresp  (axil_if.rresp),
      .o_irq         (irq)
  );

  apv_tb_axil_master axil;
  apv_tb_host_monitor monitor;
  apv_tb_reset reset;
  apv_tb_scoreboard scoreboard;
  apv_tb_sensor sensor;
  apv_tb_sink sink;
  apv_tb_watchdog watchdog;

  // Check the outputs that reset must hold low, from the second reset edge to the end of the first
  // cycle after reset
  logic [1:0] reset_edges = 2'd0;

  always @(posedge clk) begin
    if (rst_n) begin
      reset_edges <= '0;
    end else if (reset_edges != 2'd2) begin
      reset_edges <= reset_edges + 2'd1;
    end
    if (reset_edges == 2'd2) begin
      if (pix_if.tready || rec_if.tvalid || axil_if.awready || axil_if.wready || axil_if.arready ||
          axil_if.bvalid || axil_if.rvalid) begin
        fail($sformatf(
             "port active in reset or in the first cycle after it: pix_tready %0d rec_tvalid %0d awready %0d wready %0d arready %0d bvalid %0d rvalid %0d",
             pix_if.tready,
             rec_if.tvalid,
             axil_if.awready,
             axil_if.wready,
             axil_if.arready,
             axil_if.bvalid,
             axil_if.rvalid
             ));
      end
    end
    if (rst_n && reset_edges == 2'd0 && $time > 0 && !pix_if.tready) begin
      fail("o_pix_tready low outside reset");
    end
  end

  // Note the frame of every end-of-batch record as the host takes it
  bit [63:0] record_beat0;
  bit record_second;
  bit [23:0] batch_frames[$];
  longint unsigned batch_cycles[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      record_second <= 1'b0;
    end else if (rec_if.tvalid && rec_if.tready) begin
      if (!record_second) record_beat0 <= rec_if.tdata;
      else if (record_beat0[63:60] == 4'd4) begin
        batch_frames.push_back(record_beat0[55:32]);
        batch_cycles.push_back(cycle);
      end
      record_second <= !record_second;
    end
  end

  // Read the linking figures after each end-of-batch record
  task automatic read_link_stats();
    bit [31:0] figures[5];
    bit [1:0] resp;
    bit [23:0] frame;
    longint unsigned taken;

    forever begin
      while (batch_frames.size() == 0) @(posedge clk);
      frame = batch_frames.pop_front();
      taken = batch_cycles.pop_front();
      note($sformatf("batch of frame %0d: EOB taken at cycle %0d", frame, taken));
      for (int i = 0; i < 5; i++) axil.read(8'h70 + 8'(4 * i), figures[i], resp);
      $display("LINKSTAT frame=%0d cycles=%0d search=%0d coast=%0d update=%0d tracks=%0d", frame,
               figures[0], figures[1], figures[2], figures[3], figures[4]);
    end
  endtask

  // Compare the STAT counters with the model's counts, returning 0 when STAT_CLEAR was written
  task automatic check_counters(string path, output bit comparable);
    int fd;
    string line;
    bit [7:0] addr;
    longint unsigned expected;
    string name;
    bit [31:0] actual;
    bit [1:0] resp;
    int mismatches;
    int compared;

    comparable = 1'b0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      note($sformatf("counters: no %s, STAT not compared", path));
      return;
    end
    comparable = 1'b1;
    forever begin
      if ($fgets(line, fd) == 0) break;
      if (line.len() <= 1) continue;
      if (line.substr(0, 0) == "#") begin
        note($sformatf("counters: %s", line.substr(2, line.len() - 2)));
        if (line.substr(2, 11) == "STAT_CLEAR") comparable = 1'b0;
        continue;
      end
      if ($sscanf(line, "%h %d %s", addr, expected, name) != 3) begin
        fail($sformatf("%s unparsed: %s", path, line));
      end
      axil.read(addr, actual, resp);
      compared++;
      if (64'(actual) != expected) begin
        $display("%s (0x%02h) reads %0d, expected %0d", name, addr, actual, expected);
        mismatches++;
      end
    end
    $fclose(fd);
    if (mismatches > 0) fail($sformatf("%0d of %0d STAT counters differ", mismatches, compared));
    if (compared > 0) note($sformatf("counters: %0d STAT counters match", compared));
  endtask

  // Compare the track and drop counters with the records, when the records depend on timing
  task automatic check_record_counters();
    bit [7:0] addr[6] = '{8'h4C, 8'h50, 8'h64, 8'h48, 8'h88, 8'h5C};
    string name[6] = '{
        "STAT_BORN",
        "STAT_ENDED",
        "STAT_LATE",
        "STAT_TRACKS",
        "STAT_ACCT_LOST",
        "STAT_DROP_LINK"
    };
    longint expected[6];
    bit [31:0] actual;
    bit [31:0] table_drops;
    bit [31:0] late_drops;
    bit [1:0] resp;
    int compared;
    int mismatches;

    expected = '{
        scoreboard.accounting.born,
        scoreboard.accounting.ended,
        scoreboard.accounting.ended_late,
        scoreboard.accounting.live.size(),
        scoreboard.accounting.lost_batches,
        scoreboard.accounting.link_drop_total
    };

    // Link drops of a batch with lost counts are not in its EOB, so the sum only holds without one
    compared = (scoreboard.accounting.lost_batches == 0) ? 6 : 5;
    for (int i = 0; i < compared; i++) begin
      axil.read(addr[i], actual, resp);
      if (64'(actual) != expected[i]) begin
        $display("%s (0x%02h) reads %0d, the records give %0d", name[i], addr[i], actual,
                 expected[i]);
        mismatches++;
      end
    end
    axil.read(8'h5C, actual, resp);
    axil.read(8'h60, table_drops, resp);
    axil.read(8'h6C, late_drops, resp);
    if (actual != table_drops + late_drops) begin
      $display("STAT_DROP_LINK reads %0d, but STAT_DROP_TABLE %0d plus STAT_DROP_LATE %0d", actual,
               table_drops, late_drops);
      mismatches++;
    end
    if (mismatches > 0) fail($sformatf("%0d counters differ from the records", mismatches));
    note($sformatf("counters: %0d track and drop counters match the records", compared + 1));
  endtask

  // A batch whose frame counts were lost is flagged in the EOB, in STAT_ACCT_LOST and in the interrupt
  task automatic check_accounting_lost();
    bit [31:0] lost;
    bit [31:0] status;
    bit [31:0] enable;
    bit [ 1:0] resp;

    if (scoreboard.accounting.lost_batches == 0) begin
      fail("no EOB had the counts-lost bit, so linking never fell 32 frames behind");
    end
    axil.read(8'h88, lost, resp);
    axil.read(8'h20, status, resp);
    axil.read(8'h24, enable, resp);
    if (lost != 32'(scoreboard.accounting.lost_batches)) begin
      fail($sformatf(
           "STAT_ACCT_LOST reads %0d, %0d EOB records had the counts-lost bit",
           lost,
           scoreboard.accounting.lost_batches
           ));
    end
    if (!status[4])
      fail($sformatf("IRQ_STATUS reads 0x%08h, accounting lost (bit 4) is clear", status));
    if (enable[4] && !irq) fail("accounting lost is enabled and set, but o_irq is low");
    note($sformatf(
         "accounting lost: %0d batches flagged, STAT_ACCT_LOST %0d, IRQ_STATUS 0x%08h, o_irq %0d",
         scoreboard.accounting.lost_batches,
         lost,
         status,
         irq
         ));
  endtask

  // Compare the interrupt state and the linking figures with the records, once every record has left
  task automatic check_host_state();
    bit [31:0] counter[bit [7:0]];
    bit [31:0] data;
    bit [1:0] resp;
    bit [4:0] expected;
    bit [4:0] known;
    bit [31:0] status;
    bit [31:0] enable;
    longint unsigned drops;

    // Read every counter, which the monitor also holds against the records
    for (int word = 8'h40; word <= 8'h88; word += 4) begin
      axil.read(8'(word), data, resp);
      counter[8'(word)] = data;
    end
    axil.read(8'h20, status, resp);
    axil.read(8'h24, enable, resp);
    repeat (4) @(posedge clk);

    // Each interrupt cause from its own events, for the bits never cleared by a write
    drops = 64'(counter[8'h54]) + 64'(counter[8'h58]) + 64'(counter[8'h5C]) + 64'(counter[8'h60]) +
        64'(counter[8'h6C]);
    expected[0] = monitor.batches > 0;
    expected[1] = drops > 0;
    expected[2] = monitor.late_end_records > 0;
    expected[3] = counter[8'h68] > 0;
    expected[4] = monitor.lost_batches > 0;
    known = ~monitor.irq_cleared;
    if (monitor.stat_cleared) begin
      known[1] = 1'b0;
      known[3] = 1'b0;
    end
    if (((status[4:0] ^ expected) & known) != '0) begin
      fail($sformatf(
           "IRQ_STATUS reads 0x%02h, the events give 0x%02h (%0d batches, %0d drops, %0d late END, %0d input errors, %0d batches with lost counts)",
           status,
           expected,
           monitor.batches,
           drops,
           monitor.late_end_records,
           counter[8'h68],
           monitor.lost_batches
           ));
    end
    if (!monitor.stat_cleared && 64'(counter[8'h54]) + 64'(counter[8'h58]) < monitor.detection_drops_reported) begin
      fail($sformatf(
           "STAT_DROP_FIFO %0d and STAT_DROP_CAP %0d add up to less than the %0d detection drops of the EOB records",
           counter[8'h54],
           counter[8'h58],
           monitor.detection_drops_reported
           ));
    end
    if (counter[8'h48] != 32'(monitor.live)) begin
      fail($sformatf(
           "STAT_TRACKS reads %0d, the records leave %0d tracks live", counter[8'h48], monitor.live
           ));
    end
    if (irq != ((status[4:0] & enable[4:0]) != '0)) begin
      fail($sformatf(
           "o_irq is %0d with IRQ_STATUS 0x%02h and IRQ_ENABLE 0x%02h", irq, status, enable));
    end

    // Linking figures of the last batch
    if (!monitor.stat_cleared) begin
      if (monitor.batches == 0 && (counter[8'h70] | counter[8'h74] | counter[8'h78] | counter[8'h7C] |
                                   counter[8'h80] | counter[8'h84]) != '0) begin
        fail("a LINK figure is not 0, although no linking has finished");
      end
      if (counter[8'h84] < counter[8'h70]) begin
        fail($sformatf("LINK_MAX reads %0d, below LINK_CYCLES %0d", counter[8'h84], counter[8'h70]
             ));
      end
      if (64'(counter[8'h74]) + 64'(counter[8'h78]) + 64'(counter[8'h7C]) > 64'(counter[8'h70])) begin
        fail($sformatf(
             "LINK_SEARCH %0d, LINK_COAST %0d and LINK_UPDATE %0d add up to more than LINK_CYCLES %0d",
             counter[8'h74],
             counter[8'h78],
             counter[8'h7C],
             counter[8'h70]
             ));
      end
      if (monitor.batches > 0 && counter[8'h80] != 32'(monitor.live_at_last_batch_start)) begin
        fail($sformatf(
             "LINK_TRACKS reads %0d, but %0d tracks were live when the last batch started",
             counter[8'h80],
             monitor.live_at_last_batch_start
             ));
      end
      if (monitor.batches > 0 && monitor.last_batch_first_frame &&
          (counter[8'h74] != '0 || counter[8'h78] != '0)) begin
        fail($sformatf(
             "the first frame of a run reads LINK_SEARCH %0d and LINK_COAST %0d, expected 0",
             counter[8'h74],
             counter[8'h78]
             ));
      end
    end
    note($sformatf(
         "host: IRQ_STATUS 0x%02h (causes 0x%02h compared), o_irq %0d, LINK_CYCLES %0d, LINK_TRACKS %0d, %0d register reads checked",
         status,
         known,
         irq,
         counter[8'h70],
         counter[8'h80],
         monitor.reads_checked
         ));
  endtask

  // Model totals written for a case whose frame numbers depend on timing
  task automatic read_model_counts(string path, output int frames, output int errors);
    int fd;
    string line;

    frames = -1;
    errors = -1;
    fd = $fopen(path, "r");
    if (fd == 0) return;
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "# model %d frames %d input errors", frames, errors) == 2) break;
      frames = -1;
      errors = -1;
    end
    $fclose(fd);
  endtask

  // Count the starts of frame that the block ignored and the model numbered, once STAT_FRAMES settles
  task automatic count_ignored_frames(int model_frames, output int ignored);
    bit [31:0] frames;
    bit [31:0] previous;
    bit [1:0] resp;
    int steady;

    previous = '1;
    for (int i = 0; i < 200 && steady < 5; i++) begin
      repeat (1000) @(posedge clk);
      axil.read(8'h40, frames, resp);
      steady   = (frames == previous) ? steady + 1 : 0;
      previous = frames;
    end
    if (steady < 5) fail("STAT_FRAMES did not settle within 200,000 cycles of the last beat");
    ignored = model_frames - int'(frames);
    if (ignored < 0) begin
      fail($sformatf(
           "STAT_FRAMES reads %0d, more than the %0d frames of the model", frames, model_frames));
    end
    scoreboard.expected_batches -= ignored;
    note($sformatf(
         "accounting: %0d of %0d frames numbered, so %0d starts of frame were ignored and %0d EOB records are expected",
         frames,
         model_frames,
         ignored,
         scoreboard.expected_batches
         ));
  endtask

  // Run one case
  initial begin
    string case_dir;
    string dump_path;
    int stall_pct;
    int hblank;
    int vblank;
    int bp_pct;
    int bp_burst;
    int seed;
    longint unsigned max_cycles;
    int drain;
    int reset_cycles;
    longint reset_beat;
    int reset_record;
    int poll;
    string compare;
    string pauses;
    string reason;
    int batches;
    int first_cycle;
    int host_stall_record;
    int host_stall_cycles;
    int host_hold_after_stream;
    int reason_fd;
    bit comparable;
    int check_peaks;
    int expect_acct_lost;
    int expect_late_recovery;
    int model_frames;
    int model_input_errors;
    int ignored;
    bit [31:0] input_errors;
    bit [1:0] input_resp;

    // Read the knobs
    if (!$value$plusargs("case_dir=%s", case_dir)) begin
      $display("FAIL unnamed: +case_dir=<dir> is required");
      $fatal(1, "no case");
    end
    case_name = case_dir;
    for (int i = case_dir.len() - 1; i >= 0; i--) begin
      if (case_dir[i] == "/") begin
        case_name = case_dir.substr(i + 1, case_dir.len() - 1);
        break;
      end
    end
    void'($value$plusargs("case=%s", case_name));
    if (!$value$plusargs("stall_pct=%d", stall_pct)) stall_pct = 0;
    if (!$value$plusargs("hblank=%d", hblank)) hblank = 0;
    if (!$value$plusargs("vblank=%d", vblank)) vblank = 0;
    if (!$value$plusargs("bp_pct=%d", bp_pct)) bp_pct = 0;
    if (!$value$plusargs("bp_burst=%d", bp_burst)) bp_burst = 1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 10_000_000;
    if (!$value$plusargs("drain=%d", drain)) drain = 0;
    if (!$value$plusargs("reset_beat=%d", reset_beat)) reset_beat = -1;
    if (!$value$plusargs("poll=%d", poll)) poll = 500;
    if (!$value$plusargs("reset_record=%d", reset_record)) reset_record = -1;
    if (!$value$plusargs("compare=%s", compare)) compare = "exact";
    if (!$value$plusargs("batches=%d", batches)) batches = -1;
    if (!$value$plusargs("first_cycle=%d", first_cycle)) first_cycle = 0;
    if (!$value$plusargs("host_stall_record=%d", host_stall_record)) host_stall_record = 0;
    if (!$value$plusargs("host_stall_cycles=%d", host_stall_cycles)) host_stall_cycles = 0;
    if (!$value$plusargs("host_hold_after_stream=%d", host_hold_after_stream))
      host_hold_after_stream = 0;
    if (!$value$plusargs("check_peaks=%d", check_peaks)) check_peaks = 1;
    if (!$value$plusargs("expect_acct_lost=%d", expect_acct_lost)) expect_acct_lost = 0;
    if (!$value$plusargs("expect_late_recovery=%d", expect_late_recovery)) expect_late_recovery = 0;
    if (!$value$plusargs("dump_records=%s", dump_path)) dump_path = "";
    if ($test$plusargs("trace")) begin
      $dumpfile("apv_tb.fst");
      $dumpvars();
    end
    void'($urandom(seed));
    reset_cycles = $urandom_range(4, 40);
    $display(
        "case %s: stall_pct=%0d hblank=%0d vblank=%0d bp_pct=%0d bp_burst=%0d seed=%0d max_cycles=%0d reset_cycles=%0d reset_beat=%0d poll=%0d",
        case_name, stall_pct, hblank, vblank, bp_pct, bp_burst, seed, max_cycles, reset_cycles,
        reset_beat, poll);

    // Build the environment
    reset_if.rst_n = 1'b0;
    axil = new(axil_if);
    axil.stress_state = 32'(seed) ^ 32'h9E37_79B9;
    if (axil.stress_state == 0) axil.stress_state = 1;
    monitor = new(axil_if, rec_if);
    reset = new(reset_if, axil);
    reset.monitor = monitor;
    reset.pix = pix_if;
    scoreboard = new({case_dir, "/expected.txt"}, dump_path);
    if (check_peaks != 0) scoreboard.accounting.load_peaks({case_dir, "/peaks.txt"});
    else
      note("accounting: frame numbers depend on timing, so peaks are not compared with the model");
    if (compare == "accounting") begin
      reason = "the case sets compare=accounting";
      reason_fd = $fopen({case_dir, "/compare_reason.txt"}, "r");
      if (reason_fd != 0) begin
        void'($fgets(reason, reason_fd));
        reason = reason.substr(0, reason.len() - 2);
        $fclose(reason_fd);
      end
      scoreboard.compare_accounting(reason, batches);
    end else if (compare != "exact") begin
      fail($sformatf("+compare=%s, expected exact or accounting", compare));
    end
    sensor = new(pix_if, axil, reset, scoreboard, case_dir);
    sensor.monitor = monitor;
    sensor.reset_beat = reset_beat;
    sensor.reset_record = reset_record;
    sensor.first_cycle = first_cycle != 0;
    sensor.stall_pct = stall_pct;
    sensor.hblank = hblank;
    sensor.vblank = vblank;
    if ($value$plusargs("pauses=%s", pauses)) sensor.load_pauses(pauses);
    sink = new(rec_if, scoreboard);
    sink.bp_pct = bp_pct;
    sink.bp_burst = bp_burst;
    sink.stall_record = host_stall_record;
    sink.stall_cycles = host_stall_cycles;
    sink.sensor = sensor;
    sink.hold_after_stream = host_hold_after_stream;
    if (host_hold_after_stream > 0)
      note($sformatf(
           "sink: host ready held low until %0d cycles after the last sensor beat",
           host_hold_after_stream
           ));
    watchdog = new(pix_if, sensor, scoreboard, max_cycles);
    axil.idle();
    sensor.idle();
    sink.idle();
    note($sformatf(
         "%0d records expected, %0d register writes",
         scoreboard.expected_count(),
         sensor.reg_beat.size()
         ));

    // Reset the block and start the host side
    fork
      monitor.run();
      sink.run();
      watchdog.run();
    join_none
    reset.apply(reset_cycles, first_cycle != 0);

    // Read the LINK registers after every batch when asked
    if ($test$plusargs("read_link_stats")) begin
      fork
        read_link_stats();
      join_none
    end

    // Poll registers during traffic, except across a reset that would cut a read short
    if (poll > 0 && reset_beat < 0) begin
      fork
        axil.poll(poll);
      join_none
    end

    // Stream the case
    sensor.run();
    read_model_counts({case_dir, "/stat_expected.txt"}, model_frames, model_input_errors);
    ignored = -1;
    if (!scoreboard.exact && check_peaks == 0 && batches < 0 && model_frames >= 0)
      count_ignored_frames(model_frames, ignored);
    while (!scoreboard.complete()) @(posedge clk);

    // Wait two frame times, at least 20,000 cycles, for a record that should not come
    if (drain == 0)
      drain = int'((sensor.longest_frame * 2 > 20_000) ? sensor.longest_frame * 2 : 20_000);
    note($sformatf("all %0d records received, draining %0d cycles", scoreboard.received, drain));
    repeat (drain) @(posedge clk);
    check_counters({case_dir, "/stat_expected.txt"}, comparable);
    if (!scoreboard.exact && comparable) check_record_counters();
    if (expect_acct_lost != 0) check_accounting_lost();
    if (expect_late_recovery > 0) scoreboard.accounting.check_recovery(expect_late_recovery);
    check_host_state();

    // Every ignored start of frame is one input error, and the errors inside an ignored frame are not counted
    if (ignored >= 0) begin
      axil.read(8'h68, input_errors, input_resp);
      if (input_errors < 32'(ignored) || input_errors > 32'(model_input_errors + ignored)) begin
        fail($sformatf(
             "STAT_INPUT_ERR reads %0d, outside %0d (the ignored starts of frame) to %0d (those plus the model's errors)",
             input_errors,
             ignored,
             model_input_errors + ignored
             ));
      end
      note($sformatf(
           "counters: STAT_INPUT_ERR %0d, between the %0d ignored starts of frame and those plus the model's %0d",
           input_errors,
           ignored,
           model_input_errors
           ));
    end

    scoreboard.close();
    $display("PASS %s: %0d records, %0d beats, %0d register reads, %0d resets, %0d cycles",
             case_name, scoreboard.received_before_reset + scoreboard.received, sensor.beats_sent,
             axil.reads, reset.resets, cycle);
    $finish;
  end

endmodule
