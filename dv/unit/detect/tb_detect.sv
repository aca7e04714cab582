// Detection unit testbench

`timescale 1ns / 1ps

module tb_detect;

  import apv_pkg::*;

  localparam int unsigned MAX_WIDTH = 1280;
  localparam int unsigned MAX_HEIGHT = 1024;
  localparam int unsigned ENTRY_W = $bits(fifo_entry_t);
  localparam int unsigned DRAIN_CYCLES = 400;

  logic                          clk;
  logic                          rst_n;
  logic                          pix_tvalid;
  logic                          pix_tready;
  logic        [LANES*PIX_W-1:0] pix_tdata;
  logic                          pix_tuser;
  logic                          pix_tlast;
  cfg_t                          cfg_next;
  logic                          frame_room;
  logic                          stop;
  logic                          cells_valid;
  cells_t                        cells;
  eval_ctx_t   [            1:0] eval_ctx;
  stat_evt_t                     stat;
  logic        [            1:0] entry_valid;
  fifo_entry_t [            1:0] entry;

  logic        [    ENTRY_W-1:0] expected        [$];
  bit                            segment_end     [$];
  bit                            was_reset;
  int                            expect_frames;
  int                            expect_errors;
  int                            seen_frames;
  int                            seen_errors;
  int                            matched;
  int                            mismatches;
  int                            peaks;
  int                            stops;
  int                            cells_seen;
  longint                        cycle;
  longint                        last_cells_cycle[$];
  longint                        eof_latency_max;
  int                            queue_max;
  int                            hold_max;
  int                            stop_max;

  apv_ingest #(
      .MAX_WIDTH (MAX_WIDTH),
      .MAX_HEIGHT(MAX_HEIGHT)
  ) u_ingest (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_pix_tvalid (pix_tvalid),
      .o_pix_tready (pix_tready),
      .i_pix_tdata  (pix_tdata),
      .i_pix_tuser  (pix_tuser),
      .i_pix_tlast  (pix_tlast),
      .i_cfg_next   (cfg_next),
      .i_frame_room (frame_room),
      .o_stop       (stop),
      .o_cells_valid(cells_valid),
      .o_cells      (cells),
      .o_eval_ctx   (eval_ctx),
      .o_stat       (stat)
  );

  apv_detect #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_detect (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cells_valid(cells_valid),
      .i_cells      (cells),
      .i_eval_ctx   (eval_ctx),
      .i_stop       (stop),
      .o_entry_valid(entry_valid),
      .o_entry      (entry)
  );

  // Run the clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Load the expected entries
  task automatic load_expected(input string path);
    int    fd;
    string line;
    logic [ENTRY_W-1:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_detect: cannot open %s", path);
    end
    for (int got = $fgets(line, fd); got > 0; got = $fgets(line, fd)) begin
      if (line.substr(0, 0) == "S") begin
        void'($sscanf(line, "S %d %d", expect_frames, expect_errors));
      end else if (line.substr(0, 0) == "E") begin
        void'($sscanf(line, "E %h", value));
        expected.push_back(value);
        segment_end.push_back(1'b0);
      end else if (line.substr(0, 0) == "R") begin
        expected.push_back('x);
        segment_end.push_back(1'b1);
      end else begin
        $fatal(1, "tb_detect: unparsed expected line: %s", line);
      end
    end
    $fclose(fd);
  endtask

  // Drive the sensor stream from the stimulus file, changing inputs on the falling edge
  task automatic drive(input string path);
    int                       fd;
    int                       count;
    int                       user;
    int                       last;
    string                    line;
    logic  [ LANES*PIX_W-1:0] data;
    logic  [$bits(cfg_t)-1:0] cfg_value;
    cfg_t                     cfg_pending;
    logic                     room_pending;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_detect: cannot open %s", path);
    end
    cfg_pending  = cfg_next;
    room_pending = frame_room;
    for (int got = $fgets(line, fd); got > 0; got = $fgets(line, fd)) begin
      if (line.substr(0, 0) == "C") begin
        void'($sscanf(line, "C %h", cfg_value));
        cfg_pending = cfg_t'(cfg_value);
      end else if (line.substr(0, 0) == "F") begin
        void'($sscanf(line, "F %d", count));
        room_pending = count[0];
      end else if (line.substr(0, 0) == "R") begin
        // The next line releases reset, so a beat that follows is offered in the first cycle after
        // it and taken in the second
        void'($sscanf(line, "R %d", count));
        @(negedge clk);
        rst_n      = 1'b0;
        pix_tvalid = 1'b0;
        repeat (count - 1) @(negedge clk);
      end else if (line.substr(0, 0) == "B") begin
        void'($sscanf(line, "B %d %d %h", user, last, data));
        @(negedge clk);
        rst_n      = 1'b1;
        cfg_next   = cfg_pending;
        frame_room = room_pending;
        pix_tvalid = 1'b1;
        pix_tuser  = user[0];
        pix_tlast  = last[0];
        pix_tdata  = data;
        while (!pix_tready) @(negedge clk);
      end else if (line.substr(0, 0) == "I") begin
        void'($sscanf(line, "I %d", count));
        repeat (count) begin
          @(negedge clk);
          rst_n      = 1'b1;
          pix_tvalid = 1'b0;
          pix_tuser  = 1'b0;
          pix_tlast  = 1'b0;
          pix_tdata  = 'x;
        end
      end else begin
        $fatal(1, "tb_detect: unparsed stimulus line: %s", line);
      end
    end
    @(negedge clk);
    rst_n      = 1'b1;
    pix_tvalid = 1'b0;
    $fclose(fd);
  endtask

  // Drop what a reset cut off from its segment
  always @(posedge clk) begin
    if (!rst_n && !was_reset && cycle != 0) begin
      while (expected.size() != 0 && !segment_end[0]) begin
        void'(expected.pop_front());
        void'(segment_end.pop_front());
      end
      if (expected.size() == 0) begin
        $display("tb_detect: ERROR reset without a segment end");
        mismatches++;
      end else begin
        void'(expected.pop_front());
        void'(segment_end.pop_front());
        $display("tb_detect: reset, %0d entries matched so far", matched);
        last_cells_cycle.delete();
      end
    end
    was_reset <= !rst_n;
  end

  // Compare entries in order, lane 0 first
  always @(posedge clk) begin
    if (rst_n) begin
      if (entry_valid[1] && !entry_valid[0]) begin
        $display("tb_detect: ERROR lane 1 valid without lane 0");
        mismatches++;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (entry_valid[lane]) begin
          if (expected.size() == 0 || segment_end[0]) begin
            $display("tb_detect: ERROR unexpected entry %h", entry[lane]);
            mismatches++;
          end else begin
            if (entry[lane] !== expected[0]) begin
              $display("tb_detect: ERROR entry %0d got %h expected %h", matched + mismatches,
                       entry[lane], expected[0]);
              mismatches++;
            end else begin
              matched++;
            end
            void'(expected.pop_front());
            void'(segment_end.pop_front());
          end
          if (entry[lane].kind == ENTRY_PEAK) begin
            peaks++;
          end else if (entry[lane].kind == ENTRY_STOP) begin
            stops++;
            $display("tb_detect: run end after %0d entries", matched);
          end else if (entry[lane].kind == ENTRY_EOF) begin
            if (last_cells_cycle.size() != 0) begin
              eof_latency_max = (cycle - last_cells_cycle[0] > eof_latency_max)
                  ? cycle - last_cells_cycle[0] : eof_latency_max;
              void'(last_cells_cycle.pop_front());
            end
            $display("tb_detect: end of frame after %0d entries, %0d peaks so far", matched, peaks);
          end
        end
      end
      cycle++;
      queue_max = (int'(u_detect.u_queue.count_r) > queue_max) ? int'(u_detect.u_queue.count_r)
                                                               : queue_max;
      hold_max = (int'(u_detect.hold_count) > hold_max) ? int'(u_detect.hold_count) : hold_max;
      stop_max = (int'(u_detect.stop_count) > stop_max) ? int'(u_detect.stop_count) : stop_max;
      cells_seen += int'(cells_valid);
      if (cells_valid && cells.row_last && cells.frame_last_row) begin
        last_cells_cycle.push_back(cycle);
      end
      if ($test$plusargs("debug") && pix_tvalid) begin
        $display("%t beat user %b last %b ready %b state %0d line %0d col %0d run %b width %0d",
                 $time, pix_tuser, pix_tlast, pix_tready, u_ingest.state_r, u_ingest.line_r,
                 u_ingest.col_r, cfg_next.run, cfg_next.geom.width);
      end
      seen_frames += int'(stat.frame);
      seen_errors += int'(stat.input_error);
    end
  end

  initial begin
    string stim_path;
    string expect_path;
    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("expect=%s", expect_path)) begin
      $fatal(1, "tb_detect: +stim= and +expect= are required");
    end
    load_expected(expect_path);
    $display("tb_detect: %s, %0d expected entries", stim_path, expected.size());
    rst_n      = 1'b0;
    pix_tvalid = 1'b0;
    pix_tuser  = 1'b0;
    pix_tlast  = 1'b0;
    pix_tdata  = '0;
    cfg_next   = '0;
    frame_room = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    drive(stim_path);
    repeat (DRAIN_CYCLES) @(posedge clk);

    // Report the outcome
    if (expected.size() != 0) begin
      $display("tb_detect: ERROR %0d expected entries never came", expected.size());
      mismatches++;
    end
    if (seen_frames != expect_frames) begin
      $display("tb_detect: ERROR %0d frames numbered, expected %0d", seen_frames, expect_frames);
      mismatches++;
    end
    if (seen_errors != expect_errors) begin
      $display("tb_detect: ERROR %0d input errors, expected %0d", seen_errors, expect_errors);
      mismatches++;
    end
    if (mismatches == 0) begin
      $display("tb_detect: PASS %0d entries, %0d peaks, %0d frames, %0d input errors, %0d run ends",
               matched, peaks, seen_frames, seen_errors, stops);
      $display("tb_detect: last cells beat to end-of-frame entry at most %0d cycles",
               eof_latency_max);
      $display("tb_detect: hold queue peak %0d beats, entry queue peak %0d entries", hold_max,
               queue_max);
      $display("tb_detect: at most %0d run ends waited at once", stop_max);
    end else begin
      $display("tb_detect: FAIL %0d mismatches, %0d entries matched, %0d cells beats", mismatches,
               matched, cells_seen);
    end
    $finish;
  end

endmodule
