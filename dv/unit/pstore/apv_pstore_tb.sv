// Particle store testbench

`timescale 1ns / 1ps

module apv_pstore_tb;
  import apv_pkg::*;

  parameter int unsigned MAX_WIDTH = 128;
  parameter int unsigned MAX_HEIGHT = 128;
  parameter int unsigned MAX_PARTICLES = 256;
  parameter int unsigned FRAMES = 24;

  localparam int unsigned PORTS = 3;
  localparam int unsigned MAX_BINS_X = MAX_WIDTH / 16;
  localparam int unsigned MAX_BINS_Y = MAX_HEIGHT / 16;
  localparam int unsigned FIT_REC_W = $bits(fit_rec_t);
  localparam int unsigned FIT_EOF_W = $bits(fit_eof_t);

  // Frame styles
  localparam int unsigned STYLE_RANDOM = 0;
  localparam int unsigned STYLE_SMALL = 1;
  localparam int unsigned STYLE_SHORT = 2;
  localparam int unsigned STYLE_OVER_CAP = 3;
  localparam int unsigned STYLE_FULL = 4;
  localparam int unsigned STYLE_EMPTY = 5;
  localparam int unsigned STYLE_EDGES = 6;
  localparam int unsigned STYLES = 7;

  logic                      clk;
  logic                      rst_n;
  logic                      in_valid;
  logic                      in_ready;
  fit_out_t                  in_entry;
  slot_desc_t  [  SLOTS-1:0] desc;
  logic                      close_valid;
  logic        [ SLOT_W-1:0] close_slot;
  logic                      stop_valid;
  logic        [FRAME_W-1:0] stop_frame;
  logic                      stop_empty;
  logic        [  PORTS-1:0] req_valid;
  logic        [  PORTS-1:0] req_ready;
  ps_req_t     [  PORTS-1:0] req;
  logic        [  PORTS-1:0] rsp_valid;
  ps_rsp_t     [  PORTS-1:0] rsp;

  logic                      port_valid       [PORTS];
  ps_req_t                   port_req         [PORTS];

  int unsigned               cycle;
  int unsigned               errors;
  int unsigned               checks;
  int unsigned               max_wait         [PORTS];
  int unsigned               dropped_sets;
  int unsigned               total_walked;

  // Expected contents per slot
  int unsigned               exp_frame        [SLOTS];
  int unsigned               exp_width        [SLOTS];
  int unsigned               exp_height       [SLOTS];
  int unsigned               exp_count        [SLOTS];
  link_t                     exp_link         [SLOTS];
  fit_eof_t                  exp_eof          [SLOTS];
  int unsigned               exp_x            [SLOTS] [MAX_PARTICLES];
  int unsigned               exp_y            [SLOTS] [MAX_PARTICLES];
  int unsigned               exp_amp          [SLOTS] [MAX_PARTICLES];
  bit                        exp_sat          [SLOTS] [MAX_PARTICLES];
  bit                        exp_fallback     [SLOTS] [MAX_PARTICLES];
  bit                        exp_set          [SLOTS] [MAX_PARTICLES];

  // Frame progress
  fit_out_t                  entries          [    $];
  int unsigned               sent_frames;
  int unsigned               closed_frames;
  int unsigned               walked_frames;
  int unsigned               close_queue      [    $];
  bit                        stop_traffic;

  // Expected run ends, frame closed last or -1 for a run that closed none
  int                        exp_stops        [    $];
  int unsigned               stops_seen;
  int unsigned               empty_stops_seen;
  int unsigned               closes_at_stop;
  int unsigned               set_reads;

  apv_pstore #(
      .MAX_WIDTH    (MAX_WIDTH),
      .MAX_HEIGHT   (MAX_HEIGHT),
      .MAX_PARTICLES(MAX_PARTICLES),
      .PORTS        (PORTS)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_in_valid   (in_valid),
      .o_in_ready   (in_ready),
      .i_in         (in_entry),
      .o_desc       (desc),
      .o_close_valid(close_valid),
      .o_close_slot (close_slot),
      .o_stop_valid (stop_valid),
      .o_stop_frame (stop_frame),
      .o_stop_empty (stop_empty),
      .i_req_valid  (req_valid),
      .o_req_ready  (req_ready),
      .i_req        (req),
      .o_rsp_valid  (rsp_valid),
      .o_rsp        (rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      req_valid[port] = port_valid[port];
      req[port] = port_req[port];
    end
  end

  function automatic void fail(input string message);
    errors++;
    if (errors <= 30) $display("ERROR  cycle %0d: %s", cycle, message);
  endfunction

  function automatic int unsigned clamp_position(input int value, input int unsigned limit);
    if (value < 0) return 0;
    if (value > int'(limit)) return limit;
    return value;
  endfunction

  // Build the entries of one frame and remember what the slot must hold
  task automatic make_frame(input int unsigned frame, input int unsigned style);
    int unsigned slot = frame % SLOTS;
    int unsigned width;
    int unsigned height;
    int unsigned last_row;
    int unsigned per_mille;
    int unsigned stored;
    int unsigned peaks;
    frame_ctx_t  ctx;
    fit_eof_t    eof;
    fit_out_t    entry;

    case (style)
      STYLE_SMALL: begin
        width  = 64;
        height = 16 * $urandom_range(2, 1) - $urandom_range(1) * 4;
      end
      STYLE_FULL, STYLE_OVER_CAP: begin
        width  = MAX_WIDTH;
        height = MAX_HEIGHT;
      end
      default: begin
        width  = 4 * $urandom_range(MAX_WIDTH / 4, 16);
        height = $urandom_range(MAX_HEIGHT, 16);
      end
    endcase

    // Peaks per thousand pixels, sized so the full styles reach the cap
    case (style)
      STYLE_EMPTY: per_mille = 0;
      STYLE_OVER_CAP: per_mille = (1200 * MAX_PARTICLES) / (width * height) + 1;
      STYLE_FULL: per_mille = (900 * MAX_PARTICLES) / (width * height) + 1;
      default: per_mille = $urandom_range((800 * MAX_PARTICLES) / (width * height) + 1, 1);
    endcase
    last_row = (style == STYLE_SHORT) ? $urandom_range(height / 3) : height - 1;

    ctx = '0;
    ctx.frame = FRAME_W'(frame);
    ctx.width = DIM_W'(width);
    ctx.height = DIM_W'(height);
    ctx.link = link_t'($urandom);
    entries.delete();
    entries.push_back('{kind: ENTRY_SOF, payload: ctx});

    exp_frame[slot] = frame;
    exp_width[slot] = width;
    exp_height[slot] = height;
    exp_link[slot] = ctx.link;

    stored = 0;
    peaks = 0;
    for (int y = 0; y <= int'(last_row); y++) begin
      for (int x = 0; x < int'(width); x++) begin
        bit       corner;
        int       dx;
        int       dy;
        fit_rec_t rec;
        corner = (x == 0 || x == int'(width) - 1) && (y == 0 || y == int'(height) - 1);
        if (!(corner && style == STYLE_EDGES) && ($urandom_range(999) >= per_mille)) continue;

        // Push some fits to the far side of a bin edge
        if (style == STYLE_EDGES || $urandom_range(3) == 0) begin
          dx = $urandom_range(1) ? 16 : -16;
          dy = $urandom_range(1) ? 16 : -16;
        end else begin
          dx = int'($urandom_range(32)) - 16;
          dy = int'($urandom_range(32)) - 16;
        end
        rec = '0;
        rec.x = POS_W'(clamp_position(32 * x + dx, 32 * (width - 1)));
        rec.y = POS_W'(clamp_position(32 * y + dy, 32 * (height - 1)));
        rec.amp = AMP_W'($urandom);
        rec.sat = 1'($urandom);
        rec.fallback = 1'($urandom);
        entry = '0;
        entry.kind = ENTRY_PEAK;
        entry.payload[FIT_REC_W-1:0] = rec;
        entries.push_back(entry);
        peaks++;
        if (stored < MAX_PARTICLES) begin
          exp_x[slot][stored] = int'(rec.x);
          exp_y[slot][stored] = int'(rec.y);
          exp_amp[slot][stored] = int'(rec.amp);
          exp_sat[slot][stored] = rec.sat;
          exp_fallback[slot][stored] = rec.fallback;
          exp_set[slot][stored] = 1'b0;
          stored++;
        end
      end
    end
    exp_count[slot] = stored;

    eof = '0;
    eof.truncated = (peaks > MAX_PARTICLES);
    eof.fifo_drops = DROP_W'($urandom_range(3));
    eof.cap_drops = (peaks > MAX_PARTICLES) ? DROP_W'(peaks - MAX_PARTICLES) : '0;
    exp_eof[slot] = eof;
    entry = '0;
    entry.kind = ENTRY_EOF;
    entry.payload[FIT_EOF_W-1:0] = eof;
    entries.push_back(entry);

    // End the run after some frames, now and then twice so that the second run is empty
    if ($urandom_range(3) == 0) begin
      entries.push_back('{kind: ENTRY_STOP, payload: '0});
      exp_stops.push_back(int'(frame));
      if ($urandom_range(3) == 0) begin
        entries.push_back('{kind: ENTRY_STOP, payload: '0});
        exp_stops.push_back(-1);
      end
    end
  endtask

  // Offer entries with random gaps, holding each until it is taken
  task automatic send_entries(input int unsigned gap_percent);
    foreach (entries[index]) begin
      if (stop_traffic) break;
      while ($urandom_range(99) < gap_percent) @(negedge clk);
      in_valid = 1'b1;
      in_entry = entries[index];
      #1;
      while (!in_ready && !stop_traffic) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      in_valid = 1'b0;
    end
  endtask

  // One access, response checked two cycles after acceptance
  task automatic access (input int unsigned port, input ps_op_e op, input int unsigned slot,
                         input int unsigned addr, output ps_rsp_t result);
    bit filling;
    access_filling(port, op, slot, addr, result, filling);
  endtask

  // One access, also telling whether its slot was filling when it was accepted
  task automatic access_filling(input int unsigned port, input ps_op_e op, input int unsigned slot,
                                input int unsigned addr, output ps_rsp_t result,
                                output bit filling);
    int unsigned waited = 0;
    int unsigned accepted;
    port_valid[port] = 1'b1;
    port_req[port]   = '{op: op, slot: SLOT_W'(slot), addr: PART_W'(addr)};
    #1;
    while (!req_ready[port]) begin
      @(negedge clk);
      #1;
      waited++;
    end
    if (waited > max_wait[port]) max_wait[port] = waited;
    accepted = cycle;
    filling  = (desc[slot].state == SLOT_FILLING);
    @(negedge clk);
    port_valid[port] = 1'b0;
    result = '0;
    if (op == PS_SET) begin
      if (rsp_valid[port]) fail($sformatf("port %0d response to a set", port));
      return;
    end
    if (rsp_valid[port]) fail($sformatf("port %0d response one cycle after acceptance", port));
    @(negedge clk);
    if (!rsp_valid[port] || cycle != accepted + PS_READ_LATENCY) begin
      fail($sformatf("port %0d response missing %0d cycles after acceptance", port, PS_READ_LATENCY
           ));
    end
    result = rsp[port];
  endtask

  function automatic int unsigned bins_of(input int unsigned pixels);
    return (pixels + 15) / 16;
  endfunction

  // Walk every bin row of the given parity and follow each list to its end
  task automatic walk_rows(input int unsigned port, input int unsigned slot,
                           input int unsigned parity, ref int unsigned seen[]);
    ps_rsp_t result;
    for (int by = int'(parity); by < int'(bins_of(exp_height[slot])); by += 2) begin
      for (int bx = 0; bx < int'(bins_of(exp_width[slot])); bx++) begin
        int unsigned index;
        int unsigned previous;
        int unsigned steps;
        access (port, PS_HEAD, slot, (by << BINX_W) | bx, result);
        checks++;
        if (!result.head.nonempty) continue;
        index = int'(result.head.index);
        previous = MAX_PARTICLES;
        steps = 0;
        forever begin
          if (index >= exp_count[slot] || index >= previous || steps > exp_count[slot]) begin
            fail($sformatf(
                 "slot %0d bin (%0d,%0d) list reaches index %0d after %0d",
                 slot,
                 bx,
                 by,
                 index,
                 previous
                 ));
            break;
          end
          access (port, PS_REC, slot, index, result);
          checks++;
          seen[index]++;
          if (((exp_x[slot][index] >> 9) != bx) || ((exp_y[slot][index] >> 9) != by)
              || (int'(result.rec.xoff) != (exp_x[slot][index] & 511))
              || (int'(result.rec.yoff) != (exp_y[slot][index] & 511))
              || (int'(result.rec.amp) != exp_amp[slot][index])
              || (result.rec.sat != exp_sat[slot][index])
              || (result.rec.fallback != exp_fallback[slot][index])) begin
            fail($sformatf(
                 "slot %0d record %0d found in bin (%0d,%0d) as %0d/%0d/%0d",
                 slot,
                 index,
                 bx,
                 by,
                 result.rec.xoff,
                 result.rec.yoff,
                 result.rec.amp
                 ));
          end
          previous = index;
          steps++;
          if (int'(result.rec.next) >= int'(index)) break;
          index = int'(result.rec.next);
        end
      end
    end

    // Bins past the geometry read as empty, first those just past the right and bottom edges
    for (int probe = 0; probe < 6; probe++) begin
      int unsigned bx = $urandom_range((1 << BINX_W) - 1, bins_of(exp_width[slot]));
      int unsigned by = $urandom_range((1 << BINY_W) - 1);
      if (probe == 0) begin
        bx = bins_of(exp_width[slot]);
        by = $urandom_range(bins_of(exp_height[slot]) - 1);
      end else if (probe == 1 && bins_of(exp_height[slot]) < (1 << BINY_W)) begin
        bx = $urandom_range(bins_of(exp_width[slot]) - 1);
        by = bins_of(exp_height[slot]);
      end
      access (port, PS_HEAD, slot, (by << BINX_W) | bx, result);
      checks++;
      if (result.head.nonempty)
        fail($sformatf("slot %0d bin (%0d,%0d) outside the frame", slot, bx, by));
    end
  endtask

  // Linked bits start clear, sets stick, and sets on the filling slot are dropped
  task automatic check_linked(input int unsigned slot);
    ps_rsp_t result;
    int      filling;
    for (int index = 0; index < int'(exp_count[slot]); index++) begin
      access (2, PS_LINKED, slot, index, result);
      checks++;
      if (result.linked != exp_set[slot][index]) begin
        fail($sformatf("slot %0d record %0d linked %0b when first read", slot, index, result.linked
             ));
      end
      if ($urandom_range(1)) begin
        access (2, PS_SET, slot, index, result);
        exp_set[slot][index] = 1'b1;
      end
    end
    for (int index = 0; index < int'(exp_count[slot]); index++) begin
      access (2, PS_LINKED, slot, index, result);
      checks++;
      if (result.linked != exp_set[slot][index]) begin
        fail($sformatf("slot %0d record %0d linked %0b after sets", slot, index, result.linked));
      end
    end

    // Reads and sets aimed at the filling slot
    filling = -1;
    for (int other = 0; other < SLOTS; other++) begin
      if (desc[other].state == SLOT_FILLING) filling = other;
    end
    if (filling >= 0) begin
      repeat (8) begin
        int unsigned index = $urandom_range(MAX_PARTICLES - 1);
        bit          dropped;

        // A set that meets the slot after its close is a real set
        access_filling(2, PS_SET, filling, index, result, dropped);
        if (dropped) dropped_sets++;
        else if (index < exp_count[filling]) exp_set[filling][index] = 1'b1;
        access (2, ps_op_e'($urandom_range(2)), filling, $urandom_range(MAX_PARTICLES - 1), result);
      end
    end
  endtask

  // Check the descriptor of a closed slot
  task automatic check_desc(input int unsigned slot);
    slot_desc_t entry = desc[slot];
    checks++;
    if (entry.state != SLOT_CLOSED || int'(entry.frame) != int'(exp_frame[slot] % (1 << FRAME_W))
        || int'(entry.width) != exp_width[slot] || int'(entry.height) != exp_height[slot]
        || int'(entry.count) != exp_count[slot] || entry.link != exp_link[slot]
        || entry.truncated != exp_eof[slot].truncated
        || entry.fifo_drops != exp_eof[slot].fifo_drops
        || entry.cap_drops != exp_eof[slot].cap_drops) begin
      fail($sformatf(
           "slot %0d descriptor state %0d frame %0d count %0d, expected frame %0d count %0d",
           slot,
           entry.state,
           entry.frame,
           entry.count,
           exp_frame[slot],
           exp_count[slot]
           ));
    end
  endtask

  // Read records on one slot from every port back to back, so all ports meet on one RAM
  task automatic burst(input int unsigned port, input int unsigned slot);
    int unsigned accepted_at[$];
    int unsigned wanted[$];
    int unsigned received = 0;
    fork
      begin
        for (int request = 0; request < 24; request++) begin
          int unsigned index = $urandom_range(exp_count[slot] - 1);
          int unsigned waited = 0;
          port_valid[port] = 1'b1;
          port_req[port]   = '{op: PS_REC, slot: SLOT_W'(slot), addr: PART_W'(index)};
          #1;
          while (!req_ready[port]) begin
            @(negedge clk);
            #1;
            waited++;
          end
          if (waited > max_wait[port]) max_wait[port] = waited;
          accepted_at.push_back(cycle);
          wanted.push_back(index);
          @(negedge clk);
        end
        port_valid[port] = 1'b0;
      end
      begin
        while (received < 24) begin
          @(negedge clk);
          if (rsp_valid[port]) begin
            int unsigned index;
            if (wanted.size() == 0) begin
              fail($sformatf("port %0d response without a request", port));
              break;
            end
            index = wanted.pop_front();
            if (cycle != accepted_at.pop_front() + PS_READ_LATENCY) begin
              fail($sformatf("port %0d burst response late", port));
            end
            if ((int'(rsp[port].rec.xoff) != (exp_x[slot][index] & 511))
                || (int'(rsp[port].rec.yoff) != (exp_y[slot][index] & 511))
                || (int'(rsp[port].rec.amp) != exp_amp[slot][index])) begin
              fail($sformatf("port %0d burst read of record %0d", port, index));
            end
            received++;
            checks++;
          end
        end
      end
    join
  endtask

  // One access that also gives the cycle it was accepted in
  task automatic access_timed(input int unsigned port, input ps_op_e op, input int unsigned slot,
                              input int unsigned addr, output ps_rsp_t result,
                              output int unsigned accepted);
    port_valid[port] = 1'b1;
    port_req[port]   = '{op: op, slot: SLOT_W'(slot), addr: PART_W'(addr)};
    #1;
    while (!req_ready[port]) begin
      @(negedge clk);
      #1;
    end
    accepted = cycle;
    @(negedge clk);
    port_valid[port] = 1'b0;
    result = '0;
    if (op == PS_SET) return;
    @(negedge clk);
    result = rsp[port];
  endtask

  // A set must be seen by a linked read accepted in any later cycle
  task automatic set_then_read(input int unsigned slot);
    for (int trial = 0; trial < 8; trial++) begin
      int unsigned index = $urandom_range(exp_count[slot] - 1);
      int unsigned set_port = $urandom_range(PORTS - 1);
      int unsigned read_port = (set_port + 1 + $urandom_range(PORTS - 2)) % PORTS;
      int unsigned set_cycle;
      int unsigned read_cycle;
      ps_rsp_t     result;
      ps_rsp_t     ignored;
      fork
        access_timed(set_port, PS_SET, slot, index, ignored, set_cycle);
        begin
          // Offer the read in the same cycle or in the one after
          if (trial % 2 == 1) @(negedge clk);
          access_timed(read_port, PS_LINKED, slot, index, result, read_cycle);
        end
      join
      checks++;
      if (read_cycle > set_cycle) begin
        set_reads++;
        if (!result.linked) begin
          fail($sformatf(
               "slot %0d record %0d set in cycle %0d, read clear in cycle %0d",
               slot,
               index,
               set_cycle,
               read_cycle
               ));
        end
      end else if (result.linked != exp_set[slot][index]) begin
        fail($sformatf(
             "slot %0d record %0d read before its set gave %0b", slot, index, result.linked));
      end
      exp_set[slot][index] = 1'b1;
    end
  endtask

  // Walk one closed frame with all three ports
  task automatic walk_frame(input int unsigned frame);
    int unsigned slot = frame % SLOTS;
    int unsigned seen[];
    seen = new[MAX_PARTICLES];
    check_desc(slot);
    fork
      walk_rows(0, slot, 0, seen);
      walk_rows(1, slot, 1, seen);
      check_linked(slot);
    join
    for (int index = 0; index < int'(exp_count[slot]); index++) begin
      if (seen[index] != 1) begin
        fail($sformatf("frame %0d record %0d found %0d times", frame, index, seen[index]));
      end
    end
    if (exp_count[slot] > 0) begin
      set_then_read(slot);
      fork
        burst(0, slot);
        burst(1, slot);
        burst(2, slot);
      join
    end
    total_walked++;
  endtask

  // Follow close pulses
  always @(negedge clk) begin
    if (rst_n && close_valid) begin
      if (int'(close_slot) != int'(closed_frames % SLOTS)) begin
        fail($sformatf("close of slot %0d, expected frame %0d", close_slot, closed_frames));
      end
      close_queue.push_back(closed_frames);
      closed_frames++;
    end
  end

  // Follow run ends: each comes after the close of its last frame and before the next close
  always @(negedge clk) begin
    if (rst_n && stop_valid) begin
      int expected;
      stops_seen++;
      if (exp_stops.size() == 0) begin
        fail("run end that was never sent");
      end else begin
        expected = exp_stops.pop_front();
        if (expected < 0) begin
          empty_stops_seen++;
          if (!stop_empty || closed_frames != closes_at_stop) begin
            fail($sformatf(
                 "empty run ended with empty %0b after %0d closes",
                 stop_empty,
                 closed_frames - closes_at_stop
                 ));
          end
        end else if (stop_empty || int'(stop_frame) != expected
                     || int'(closed_frames) != expected + 1) begin
          fail($sformatf(
               "run end frame %0d empty %0b after %0d closes, expected frame %0d",
               stop_frame,
               stop_empty,
               closed_frames,
               expected
               ));
        end else if (desc[(expected+1)%SLOTS].state == SLOT_FILLING
                     && int'(desc[(expected+1)%SLOTS].frame) == expected + 1) begin
          fail($sformatf("run end after frame %0d came after the next start of frame", expected));
        end
      end
      closes_at_stop = closed_frames;
      $display("run end: frame %0d, empty %0b", stop_frame, stop_empty);
    end
  end

  task automatic run_frames(input int unsigned count, input int unsigned first_style);
    int unsigned total = sent_frames + count;
    fork
      begin
        while (sent_frames < total) begin
          int unsigned style = (first_style + sent_frames) % STYLES;
          while (walked_frames + SLOTS <= sent_frames) @(negedge clk);
          make_frame(sent_frames, style);
          $display("frame %0d: style %0d, %0dx%0d, %0d records", sent_frames, style,
                   exp_width[sent_frames%SLOTS], exp_height[sent_frames%SLOTS],
                   exp_count[sent_frames%SLOTS]);
          send_entries((sent_frames % 3 == 0) ? 40 : 0);
          sent_frames++;
        end
      end
      begin
        while (walked_frames < total) begin
          int unsigned timeout = 0;
          while (close_queue.size() == 0) begin
            @(negedge clk);
            timeout++;
            if (timeout > 400000) begin
              fail("no close pulse");
              $finish;
            end
          end
          walk_frame(close_queue.pop_front());
          walked_frames++;
        end
      end
    join
  endtask

  // Reset in the middle of a frame, then send and read in the first cycle after it
  task automatic reset_mid_frame();
    ps_rsp_t result;
    make_frame(sent_frames, STYLE_RANDOM);
    stop_traffic = 1'b0;
    fork
      send_entries(0);
      begin
        repeat ($urandom_range(entries.size() / 2 + 2, 2)) @(negedge clk);
        rst_n = 1'b0;
        stop_traffic = 1'b1;
      end
    join
    in_valid = 1'b0;
    repeat (3) begin
      #1;
      if (in_ready || req_ready != '0) fail("ready during reset");
      @(negedge clk);
    end
    rst_n = 1'b1;
    stop_traffic = 1'b0;
    exp_stops.delete();
    closes_at_stop = 0;
    sent_frames = 0;
    closed_frames = 0;
    walked_frames = 0;
    close_queue.delete();
    #1;
    if (!in_ready || req_ready != '1 || rsp_valid != '0) fail("ports not ready after reset");
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (desc[slot] != '0) fail($sformatf("slot %0d descriptor not cleared by reset", slot));
    end

    // An empty slot has no bins
    fork
      access (0, PS_HEAD, 1, 0, result);
      begin
        // A run end before any frame closed is empty
        exp_stops.push_back(-1);
        make_frame(0, STYLE_SMALL);
        entries.push_front('{kind: ENTRY_STOP, payload: '0});
        send_entries(0);
        sent_frames = 1;
      end
    join
    if (result.head.nonempty) fail("empty slot returned a head");
    while (close_queue.size() == 0) @(negedge clk);
    walk_frame(close_queue.pop_front());
    walked_frames = 1;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    cycle = 0;
    sent_frames = 0;
    closed_frames = 0;
    walked_frames = 0;
    stop_traffic = 1'b0;
    dropped_sets = 0;
    total_walked = 0;
    stops_seen = 0;
    empty_stops_seen = 0;
    closes_at_stop = 0;
    set_reads = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_entry = '0;
    for (int port = 0; port < PORTS; port++) begin
      port_valid[port] = 1'b0;
      port_req[port]   = '0;
      max_wait[port]   = 0;
    end
    $display("apv_pstore_tb: %0dx%0d, %0d particles, seed %0d", MAX_WIDTH, MAX_HEIGHT,
             MAX_PARTICLES, seed);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    run_frames(FRAMES, seed % STYLES);
    $display("reset in mid-frame");
    reset_mid_frame();
    run_frames(SLOTS + 1, 0);

    for (int port = 0; port < PORTS; port++) begin
      $display("port %0d waited at most %0d cycles for a grant", port, max_wait[port]);
      if (max_wait[port] > PORTS - 1) fail($sformatf("port %0d starved", port));
    end
    $display("%0d sets met a filling slot and were dropped", dropped_sets);
    if (dropped_sets == 0) fail("no set met a filling slot");
    $display("%0d run ends, %0d of them empty, %0d reads after a set", stops_seen,
             empty_stops_seen, set_reads);
    if (exp_stops.size() != 0) fail($sformatf("%0d run ends never came", exp_stops.size()));
    if (empty_stops_seen == 0 || stops_seen == empty_stops_seen) fail("run ends not covered");
    if (set_reads == 0) fail("no read followed a set");
    $display("apv_pstore_tb: %0d frames walked, %0d checks, %0d errors", total_walked, checks,
             errors);
    if (errors == 0) $display("PASS apv_pstore_tb");
    else $display("FAIL apv_pstore_tb");
    $finish;
  end

endmodule
