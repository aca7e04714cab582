// Fitter unit testbench

module apv_fit_tb
  import apv_pkg::*;
#(
    parameter int unsigned MAX_PARTICLES = 1024
);

  localparam int unsigned OUT_PAYLOAD_W = $bits(frame_ctx_t);
  localparam int unsigned MAX_LINES = 16384;
  localparam int unsigned PACED = 0;
  localparam int unsigned BURST = 1;
  localparam int unsigned JUNK = 2;
  localparam int unsigned FILL_PAUSE = 400;
  localparam int unsigned TIMEOUT_CYCLES = 2_000_000;
  localparam int unsigned RUN_LIMIT_CYCLES = 4_000_000;
  localparam int unsigned ROOM_LIMIT = PEAK_FIFO_PEAKS + 8;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic        [1:0] entry_valid = '0;
  fifo_entry_t [1:0] entry;
  logic              out_valid;
  logic              out_ready = 1'b0;
  fit_out_t          out;
  stat_evt_t         stat;
  logic              frame_room;

  apv_fit #(
      .MAX_PARTICLES(MAX_PARTICLES)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_entry_valid(entry_valid),
      .i_entry      (entry),
      .o_out_valid  (out_valid),
      .i_out_ready  (out_ready),
      .o_out        (out),
      .o_stat       (stat),
      .o_frame_room (frame_room)
  );

  always #1 clk = !clk;

  // Stimulus and expected outputs
  int unsigned                       in_count;
  int unsigned                       in_kind             [MAX_LINES];
  logic        [ENTRY_PAYLOAD_W-1:0] in_payload          [MAX_LINES];
  int unsigned                       in_mode             [MAX_LINES];
  int unsigned                       exp_count;
  int unsigned                       exp_kind            [MAX_LINES];
  logic        [  OUT_PAYLOAD_W-1:0] exp_payload         [MAX_LINES];
  int unsigned                       exp_mode            [MAX_LINES];

  // Checker state
  int unsigned                       errors = 0;
  int unsigned                       exp_index = 0;
  int unsigned                       frame_skips = 0;
  bit                                checking = 1'b0;
  bit                                counting = 1'b0;
  int unsigned                       stat_peaks = 0;
  int unsigned                       stat_drop_fifo = 0;
  int unsigned                       stat_drop_cap = 0;
  int unsigned                       eof_fifo_drops = 0;
  int unsigned                       eof_cap_drops = 0;
  int unsigned                       pushed_peaks = 0;
  int unsigned                       burst_first = 0;
  int unsigned                       burst_last = 0;
  int unsigned                       burst_fitted = 0;
  int unsigned                       rate_first = 0;
  int unsigned                       rate_last = 0;
  int unsigned                       rate_fitted = 0;
  int unsigned                       room_low_cycles = 0;
  int unsigned                       cycle = 0;
  string                             case_dir;

  // Read the vector files
  task automatic load_vectors();
    int file;
    int code;
    int unsigned kind;
    int unsigned mode;
    logic [ENTRY_PAYLOAD_W-1:0] payload;
    if (!$value$plusargs("case_dir=%s", case_dir)) begin
      $fatal(1, "FAIL apv_fit_tb: +case_dir is missing");
    end
    file = $fopen({case_dir, "/entries.txt"}, "r");
    if (file == 0) $fatal(1, "FAIL apv_fit_tb: cannot open entries.txt");
    in_count = 0;
    while ($fscanf(
        file, "%d %h %d\n", kind, payload, mode
    ) == 3) begin
      in_kind[in_count]    = kind;
      in_payload[in_count] = payload;
      in_mode[in_count]    = mode;
      in_count++;
    end
    $fclose(file);
    file = $fopen({case_dir, "/expected.txt"}, "r");
    if (file == 0) $fatal(1, "FAIL apv_fit_tb: cannot open expected.txt");
    exp_count = 0;
    while ($fscanf(
        file, "%d %h %d\n", kind, payload, mode
    ) == 3) begin
      exp_kind[exp_count]    = kind;
      exp_payload[exp_count] = payload[OUT_PAYLOAD_W-1:0];
      exp_mode[exp_count]    = mode;
      exp_count++;
    end
    $fclose(file);
    code = (in_count > 0 && exp_count > 0) ? 1 : 0;
    if (code == 0) $fatal(1, "FAIL apv_fit_tb: empty vector files");
    $display("apv_fit_tb: %0d entries, %0d expected outputs", in_count, exp_count);
  endtask

  function automatic fifo_entry_t make_entry(int unsigned index);
    fifo_entry_t value;
    value.kind    = entry_kind_e'(in_kind[index]);
    value.payload = in_payload[index];
    return value;
  endfunction

  // Report a mismatch
  task automatic fail(string what);
    errors++;
    if (errors <= 10) begin
      $display("apv_fit_tb: ERROR cycle %0d output %0d: %s", cycle, exp_index, what);
    end
  endtask

  // Compare one output with the expected stream
  task automatic check_output(fit_out_t value);
    fit_eof_t eof;
    if (exp_index >= exp_count) begin
      fail($sformatf("extra output kind %0d payload %h", value.kind, value.payload));
      return;
    end
    if (exp_mode[exp_index] == BURST && value.kind == ENTRY_PEAK) begin
      while (exp_index < exp_count && exp_kind[exp_index] == ENTRY_PEAK
             && exp_payload[exp_index] != value.payload) begin
        exp_index++;
        frame_skips++;
      end
      if (exp_index >= exp_count || exp_kind[exp_index] != ENTRY_PEAK) begin
        fail($sformatf("burst record %h matches no remaining peak", value.payload));
        return;
      end
      if (burst_fitted == 0) burst_first = cycle;
      burst_last = cycle;
      burst_fitted++;
      exp_index++;
      return;
    end
    if (exp_mode[exp_index] == BURST && value.kind == ENTRY_EOF) begin
      while (exp_index < exp_count && exp_kind[exp_index] == ENTRY_PEAK) begin
        exp_index++;
        frame_skips++;
      end
      eof = fit_eof_t'(value.payload[$bits(fit_eof_t)-1:0]);
      if (eof.fifo_drops != DROP_W'(frame_skips) || eof.cap_drops != '0
          || {1'b0, eof.truncated} != exp_payload[exp_index][40+:2]) begin
        fail($sformatf("burst EOF %h, expected %0d FIFO drops", value.payload, frame_skips));
      end
      $display("apv_fit_tb: burst frame fitted %0d peaks and dropped %0d at the FIFO",
               burst_fitted, frame_skips);
      if (rate_fitted == 0) begin
        rate_first  = burst_first;
        rate_last   = burst_last;
        rate_fitted = burst_fitted;
      end
      burst_fitted = 0;
      frame_skips  = 0;
    end else if (value.kind != entry_kind_e'(exp_kind[exp_index])
                 || value.payload != exp_payload[exp_index]) begin
      fail($sformatf(
           "got kind %0d payload %h, expected kind %0d payload %h",
           value.kind,
           value.payload,
           exp_kind[exp_index],
           exp_payload[exp_index]
           ));
    end
    if (value.kind == ENTRY_EOF) begin
      eof = fit_eof_t'(value.payload[$bits(fit_eof_t)-1:0]);
      eof_fifo_drops += eof.fifo_drops;
      eof_cap_drops += eof.cap_drops;
    end
    exp_index++;
  endtask

  // Monitor outputs and counter events
  always @(posedge clk) begin
    cycle++;
    out_ready <= ($urandom_range(0, 99) < 75);
    if (rst_n && checking && out_valid && out_ready) begin
      check_output(out);
    end
    if (rst_n && counting) begin
      stat_peaks += stat.peaks;
      stat_drop_fifo += stat.drop_fifo;
      stat_drop_cap += 32'(stat.drop_cap);
      if (stat.frame || stat.born || stat.ended || stat.late || stat.batch_done) begin
        fail("fit raised a counter event it does not own");
      end
    end
  end

  // Check the FIFO drop rule and the room for a new frame, taking only the read timing from the
  // design
  int unsigned model_fill = 0;
  int unsigned model_drops = 0;
  always @(posedge clk) begin
    int unsigned admitted;
    int unsigned drops;
    if (!rst_n) begin
      model_fill  = 0;
      model_drops = 0;
    end else begin
      if (stat.drop_fifo != 2'(model_drops)) begin
        fail($sformatf("FIFO drops %0d in one cycle, expected %0d", stat.drop_fifo, model_drops));
      end
      if (frame_room != (model_fill <= ROOM_LIMIT)) begin
        fail($sformatf("frame room %0d with %0d entries in the FIFO", frame_room, model_fill));
      end
      room_low_cycles += int'(!frame_room);
      admitted = 0;
      drops = 0;
      for (int lane = 0; lane < 2; lane++) begin
        if (entry_valid[lane]) begin
          if (entry[lane].kind == ENTRY_PEAK && model_fill + admitted >= PEAK_FIFO_PEAKS) begin
            drops++;
          end else begin
            admitted++;
          end
        end
      end
      model_drops = drops;
      model_fill  = model_fill + admitted - 32'(u_dut.u_fifo.i_head_pop);
    end
  end

  // Drive one cycle of entries
  task automatic push(int unsigned first, int unsigned lanes, bit lane1_only);
    @(posedge clk);
    entry_valid <= '0;
    if (lanes == 2) begin
      entry[0]    <= make_entry(first);
      entry[1]    <= make_entry(first + 1);
      entry_valid <= 2'b11;
    end else if (lane1_only) begin
      entry[1]    <= make_entry(first);
      entry_valid <= 2'b10;
    end else begin
      entry[0]    <= make_entry(first);
      entry_valid <= 2'b01;
    end
    for (int unsigned i = first; i < first + lanes; i++) begin
      if (in_kind[i] == ENTRY_PEAK && in_mode[i] != JUNK) pushed_peaks++;
    end
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) begin
      @(posedge clk);
      entry_valid <= '0;
    end
  endtask

  // Stop a run that hangs anywhere
  // The stimulus waits on the FIFO fill level and on the expected count, so a fault there
  // would otherwise hang the test before the drain time-out starts.
  initial begin
    repeat (RUN_LIMIT_CYCLES) @(posedge clk);
    fail($sformatf("watchdog, the run did not end within %0d cycles", RUN_LIMIT_CYCLES));
    $display("FAIL apv_fit_tb: watchdog after %0d cycles, %0d errors", RUN_LIMIT_CYCLES, errors);
    $finish;
  end

  // Run the whole stimulus
  initial begin
    int unsigned index;
    int unsigned lanes;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_vectors();
    idle(4);
    rst_n <= 1'b1;
    checking = 1'b1;
    counting = 1'b1;

    index = 0;
    while (index < in_count) begin
      if (in_mode[index] == JUNK) begin
        // Let real traffic drain, then push junk at full rate and cut it with a reset
        $display("apv_fit_tb: cycle %0d, draining before the reset test", cycle);
        idle(1);
        wait (exp_index == exp_count - count_tail(index));
        idle(20);
        checking = 1'b0;
        counting = 1'b0;
        while (index < in_count && in_mode[index] == JUNK) begin
          lanes = (index + 1 < in_count && in_mode[index+1] == JUNK) ? 2 : 1;
          push(index, lanes, 1'b0);
          index += lanes;
        end
        @(posedge clk);
        rst_n <= 1'b0;
        entry_valid <= 2'b11;
        idle(3);
        @(posedge clk);
        rst_n <= 1'b1;
        $display("apv_fit_tb: cycle %0d, reset released, pushing in the first cycle", cycle);
        checking = 1'b1;
        counting = 1'b1;
        push(index, 1, 1'b0);
        index++;
        continue;
      end

      if (in_mode[index] == BURST) begin
        lanes = (index + 1 < in_count && in_mode[index+1] == BURST) ? 2 : 1;
        push(index, lanes, 1'b0);
        index += lanes;
        continue;
      end

      // Pause while the FIFO is deep so that paced frames never drop
      while (u_dut.u_fifo.fill_r > FILL_PAUSE) idle(1);
      idle($urandom_range(0, 40));
      lanes = (index + 1 < in_count && in_mode[index+1] == PACED && $urandom_range(0, 2) == 0) ? 2 :
          1;
      push(index, lanes, lanes == 1 && $urandom_range(0, 1) == 1);
      index += lanes;
    end
    idle(1);

    // Drain and close
    fork
      wait (exp_index >= exp_count);
      begin
        repeat (TIMEOUT_CYCLES) @(posedge clk);
        fail("time-out waiting for outputs");
      end
    join_any
    idle(200);
    counting = 1'b0;
    $display("apv_fit_tb: %0d of %0d expected outputs seen", exp_index, exp_count);
    if (stat_peaks != pushed_peaks) begin
      fail($sformatf("stat peaks %0d, pushed %0d", stat_peaks, pushed_peaks));
    end
    if (stat_drop_fifo != eof_fifo_drops) begin
      fail($sformatf("stat FIFO drops %0d, EOF FIFO drops %0d", stat_drop_fifo, eof_fifo_drops));
    end
    if (stat_drop_cap != eof_cap_drops) begin
      fail($sformatf("stat cap drops %0d, EOF cap drops %0d", stat_drop_cap, eof_cap_drops));
    end
    if (rate_fitted > 1) begin
      $display("apv_fit_tb: throughput %0d cycles per fitted peak under 75%% output ready",
               (rate_last - rate_first) / (rate_fitted - 1));
    end
    if (room_low_cycles == 0) begin
      fail("the FIFO never passed the room limit for a new frame");
    end
    $display("apv_fit_tb: no room for a new frame in %0d cycles", room_low_cycles);
    $display("apv_fit_tb: %0d peaks pushed, %0d FIFO drops, %0d cap drops", pushed_peaks,
             stat_drop_fifo, stat_drop_cap);
    if (errors == 0) begin
      $display("PASS apv_fit_tb");
    end else begin
      $display("FAIL apv_fit_tb: %0d errors", errors);
    end
    $finish;
  end

  // Count expected outputs that belong to lines from index onwards
  function automatic int unsigned count_tail(int unsigned index);
    int unsigned outputs = 0;
    for (int unsigned i = index; i < in_count; i++) begin
      if (in_mode[i] != JUNK) outputs++;
    end
    return outputs;
  endfunction

endmodule
