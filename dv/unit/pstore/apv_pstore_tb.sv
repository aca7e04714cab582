// Particle store testbench

`timescale 1ns / 1ps

module apv_pstore_tb;
  import apv_pkg::*;

  parameter int unsigned MAX_WIDTH = 128;
  parameter int unsigned MAX_HEIGHT = 128;
  parameter int unsigned MAX_PARTICLES = 256;
  parameter int unsigned FRAMES = 24;

  localparam int unsigned PORTS = 5;
  localparam int unsigned SIDE_PORT = PORTS - 1;
  localparam int unsigned BANKS = 4;
  localparam int unsigned FIT_REC_W = $bits(fit_rec_t);
  localparam int unsigned FIT_EOF_W = $bits(fit_eof_t);
  localparam int unsigned RAMS = SLOTS * (BANKS + 1);
  localparam int unsigned HISTORY = 64;
  localparam int unsigned MEETINGS = 16;

  // Frame styles
  localparam int unsigned STYLE_RANDOM = 0;
  localparam int unsigned STYLE_SMALL = 1;
  localparam int unsigned STYLE_SHORT = 2;
  localparam int unsigned STYLE_OVER_CAP = 3;
  localparam int unsigned STYLE_FULL = 4;
  localparam int unsigned STYLE_EMPTY = 5;
  localparam int unsigned STYLE_EDGES = 6;
  localparam int unsigned STYLES = 7;

  typedef struct {
    ps_op_e      op;
    int unsigned addr;
  } read_t;

  // Read seen at the ports, with the cycle its RAM was granted once it is answered
  typedef struct {
    int unsigned port;
    int unsigned ram;
    int unsigned accepted;
    int unsigned granted;
  } visit_t;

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
  head_t       [  PORTS-1:0] rsp_pair;

  logic                      port_valid        [PORTS];
  ps_req_t                   port_req          [PORTS];

  int unsigned               cycle;
  int unsigned               errors;
  int unsigned               checks;
  int unsigned               max_wait          [PORTS];
  int unsigned               total_walked;
  int unsigned               blank_reads;
  int unsigned               close_reads;

  // Port timing, from acceptances and answers alone
  visit_t                    pending           [PORTS]        [            $];
  int                        last_grant        [PORTS];
  int unsigned               in_flight_max     [PORTS];
  int unsigned               grant_cycle       [ RAMS]        [      HISTORY];
  int unsigned               grant_port        [ RAMS]        [      HISTORY];
  bit                        grant_seen        [ RAMS]        [      HISTORY];
  visit_t                    recent            [ RAMS]        [     MEETINGS];
  int unsigned               recent_count      [ RAMS];
  int unsigned               timed_reads;
  int unsigned               free_reads;
  int unsigned               ram_waits;
  int unsigned               port_waits;
  int unsigned               together_meetings;
  int unsigned               waiting_meetings;

  // Pair checks by case
  int unsigned               pairs_checked;
  int unsigned               pairs_word_end;
  int unsigned               pairs_row_end;
  int unsigned               pairs_next_empty;
  int unsigned               pairs_next_full;

  // Expected contents per slot, heads keyed by bin address
  int unsigned               exp_frame         [SLOTS];
  int unsigned               exp_width         [SLOTS];
  int unsigned               exp_height        [SLOTS];
  int unsigned               exp_count         [SLOTS];
  link_t                     exp_link          [SLOTS];
  fit_eof_t                  exp_eof           [SLOTS];
  prec_t                     exp_rec           [SLOTS]        [MAX_PARTICLES];
  int unsigned               exp_bin           [SLOTS]        [MAX_PARTICLES];
  int unsigned               exp_head          [SLOTS]        [int unsigned];

  // Frame being built
  int unsigned               build_slot;
  int unsigned               build_peaks;
  int unsigned               build_last        [int unsigned];

  // Frame progress
  fit_out_t                  entries           [    $];
  int unsigned               sent_frames;
  int unsigned               closed_frames;
  int unsigned               walked_frames;
  int unsigned               close_queue       [    $];
  bit                        stop_traffic;
  int unsigned               send_gap;

  // Expected run ends, frame closed last or -1 for a run that closed none
  int                        exp_stops         [    $];
  int unsigned               stops_seen;
  int unsigned               empty_stops_seen;
  int unsigned               closes_at_stop;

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
      .o_rsp        (rsp),
      .o_rsp_pair   (rsp_pair)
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

  function automatic bit gap(input int unsigned percent);
    return percent > 0 && $urandom_range(99) < percent;
  endfunction

  function automatic int unsigned bins_of(input int unsigned pixels);
    return (pixels + 15) / 16;
  endfunction

  function automatic int unsigned bin_key(input int unsigned bx, input int unsigned by);
    return (by << BINX_W) | bx;
  endfunction

  // Name the RAM of a read, the head array or one record bank of its slot
  function automatic int unsigned ram_of(input ps_req_t request);
    int unsigned part = (request.op == PS_HEAD) ? BANKS : int'(request.addr) % BANKS;
    return int'(request.slot) * (BANKS + 1) + part;
  endfunction

  // Time one answered read. Its grant is PS_READ_LATENCY cycles before its answer. From its
  // acceptance, or from the cycle after the grant of the read before it on its port, every cycle
  // without its grant must see its RAM granted to another port, and no other port may take the
  // RAM twice while it waits.
  function automatic void time_answer(input visit_t visit);
    int unsigned front = visit.accepted;
    int unsigned turns[PORTS];
    int unsigned place;
    int unsigned known;
    timed_reads++;
    if (last_grant[visit.port] >= int'(front)) front = last_grant[visit.port] + 1;
    last_grant[visit.port] = visit.granted;
    if (visit.granted < front) begin
      fail($sformatf(
           "port %0d read accepted in cycle %0d answered %0d cycles later, PS_READ_LATENCY is %0d",
           visit.port,
           visit.accepted,
           visit.granted + PS_READ_LATENCY - visit.accepted,
           PS_READ_LATENCY
           ));
      return;
    end

    // Record the grant, one per RAM and cycle
    place = visit.granted % HISTORY;
    if (grant_seen[visit.ram][place] && grant_cycle[visit.ram][place] == visit.granted) begin
      fail($sformatf(
           "ports %0d and %0d granted RAM %0d in cycle %0d",
           grant_port[visit.ram][place],
           visit.port,
           visit.ram,
           visit.granted
           ));
    end
    grant_seen[visit.ram][place] = 1'b1;
    grant_cycle[visit.ram][place] = visit.granted;
    grant_port[visit.ram][place] = visit.port;

    // Check each cycle of waiting at the front of the port
    turns = '{default: 0};
    if (visit.granted - front >= HISTORY / 2) begin
      fail($sformatf(
           "port %0d read accepted in cycle %0d waited %0d cycles for RAM %0d",
           visit.port,
           visit.accepted,
           visit.granted - front,
           visit.ram
           ));
    end else begin
      for (int unsigned waiting = front; waiting < visit.granted; waiting++) begin
        int unsigned other;
        place = waiting % HISTORY;
        if (!grant_seen[visit.ram][place] || grant_cycle[visit.ram][place] != waiting) begin
          fail($sformatf(
               "port %0d read of cycle %0d answered after %0d cycles, RAM %0d free in cycle %0d",
               visit.port,
               visit.accepted,
               visit.granted + PS_READ_LATENCY - visit.accepted,
               visit.ram,
               waiting
               ));
          break;
        end
        other = grant_port[visit.ram][place];
        turns[other]++;
        if (turns[other] > 1) begin
          fail($sformatf(
               "port %0d took RAM %0d twice while port %0d waited from cycle %0d",
               other,
               visit.ram,
               visit.port,
               front
               ));
        end
      end
    end
    if (visit.granted - front > max_wait[visit.port]) max_wait[visit.port] = visit.granted - front;
    if (visit.granted == visit.accepted) free_reads++;
    if (front > visit.accepted) port_waits++;
    if (visit.granted > front) ram_waits++;

    // Count reads of other ports that met this one on its RAM
    known = (recent_count[visit.ram] < MEETINGS) ? recent_count[visit.ram] : MEETINGS;
    for (int index = 0; index < int'(known); index++) begin
      visit_t other;
      other = recent[visit.ram][index];
      if (other.port == visit.port) continue;
      if (other.accepted == visit.accepted) begin
        together_meetings++;
      end else if ((other.accepted < visit.accepted && other.granted >= visit.accepted)
                   || (visit.accepted < other.accepted && visit.granted >= other.accepted)) begin
        waiting_meetings++;
      end
    end
    recent[visit.ram][recent_count[visit.ram]%MEETINGS] = visit;
    recent_count[visit.ram]++;
  endfunction

  // Follow every port: reads in flight, answers in order of acceptance, each timed. A read counts
  // as unanswered up to and including the cycle of its answer.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        pending[port].delete();
        last_grant[port] = -1;
      end
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        bit          accept;
        int unsigned in_flight;
        visit_t      visit;
        accept = req_valid[port] && req_ready[port];
        in_flight = pending[port].size() + int'(accept);
        if (in_flight > in_flight_max[port]) in_flight_max[port] = in_flight;
        if (in_flight > PS_READS_IN_FLIGHT) begin
          fail($sformatf(
               "port %0d has %0d reads unanswered, PS_READS_IN_FLIGHT is %0d",
               port,
               in_flight,
               PS_READS_IN_FLIGHT
               ));
        end
        if (rsp_valid[port]) begin
          if (pending[port].size() == 0) begin
            fail($sformatf("port %0d answer without a read", port));
          end else begin
            visit = pending[port].pop_front();
            visit.granted = cycle - PS_READ_LATENCY;
            time_answer(visit);
          end
        end
        if (pending[port].size() > 0
            && cycle == pending[port][0].accepted + PS_READ_LATENCY + 4 * PORTS) begin
          fail($sformatf(
               "port %0d read accepted in cycle %0d not answered", port, pending[port][0].accepted
               ));
        end
        if (accept) begin
          pending[port].push_back('{port: port, ram: ram_of(req[port]), accepted: cycle,
                                  granted: 0});
        end
      end
    end
  end

  // Start the entries of a frame
  task automatic begin_frame(input int unsigned frame, input int unsigned width,
                             input int unsigned height);
    frame_ctx_t ctx;
    build_slot  = frame % SLOTS;
    build_peaks = 0;
    build_last.delete();
    ctx = '0;
    ctx.frame = FRAME_W'(frame);
    ctx.width = DIM_W'(width);
    ctx.height = DIM_W'(height);
    ctx.link = link_t'($urandom);
    entries.delete();
    entries.push_back('{kind: ENTRY_SOF, payload: ctx});
    exp_frame[build_slot]  = frame;
    exp_width[build_slot]  = width;
    exp_height[build_slot] = height;
    exp_link[build_slot]   = ctx.link;
    exp_count[build_slot]  = 0;
    exp_head[build_slot].delete();
  endtask

  // Add one peak at pixel (x, y) with a fit offset in 1/32 pixel
  task automatic add_peak(input int unsigned x, input int unsigned y, input int dx, input int dy);
    int unsigned slot = build_slot;
    int unsigned width = exp_width[slot];
    int unsigned height = exp_height[slot];
    fit_rec_t    rec;
    fit_out_t    entry;
    rec = '0;
    rec.x = POS_W'(clamp_position(32 * int'(x) + dx, 32 * (width - 1)));
    rec.y = POS_W'(clamp_position(32 * int'(y) + dy, 32 * (height - 1)));
    rec.amp = AMP_W'($urandom);
    rec.sat = 1'($urandom);
    rec.fallback = 1'($urandom);
    entry = '0;
    entry.kind = ENTRY_PEAK;
    entry.payload[FIT_REC_W-1:0] = rec;
    entries.push_back(entry);
    build_peaks++;
    if (exp_count[slot] < MAX_PARTICLES) begin
      int unsigned index = exp_count[slot];
      int unsigned key = bin_key(int'(rec.x) >> 9, int'(rec.y) >> 9);
      exp_rec[slot][index].xoff = rec.x[OFF_W-1:0];
      exp_rec[slot][index].yoff = rec.y[OFF_W-1:0];
      exp_rec[slot][index].amp = rec.amp;
      exp_rec[slot][index].sat = rec.sat;
      exp_rec[slot][index].fallback = rec.fallback;
      exp_rec[slot][index].next = PART_W'(build_last.exists(key) ? build_last[key] : index);
      exp_bin[slot][index] = key;
      build_last[key] = index;
      exp_head[slot][key] = index;
      exp_count[slot]++;
    end
  endtask

  // Close the entries of a frame, now and then with a run end or two after it
  task automatic end_frame(input bit may_stop);
    fit_eof_t eof;
    fit_out_t entry;
    eof = '0;
    eof.truncated = (build_peaks > MAX_PARTICLES);
    eof.fifo_drops = DROP_W'($urandom_range(3));
    eof.cap_drops = (build_peaks > MAX_PARTICLES) ? DROP_W'(build_peaks - MAX_PARTICLES) : '0;
    exp_eof[build_slot] = eof;
    entry = '0;
    entry.kind = ENTRY_EOF;
    entry.payload[FIT_EOF_W-1:0] = eof;
    entries.push_back(entry);
    if (may_stop && $urandom_range(3) == 0) begin
      entries.push_back('{kind: ENTRY_STOP, payload: '0});
      exp_stops.push_back(int'(exp_frame[build_slot]));
      if ($urandom_range(3) == 0) begin
        entries.push_back('{kind: ENTRY_STOP, payload: '0});
        exp_stops.push_back(-1);
      end
    end
  endtask

  // Build a random frame of one style
  task automatic make_frame(input int unsigned frame, input int unsigned style);
    int unsigned width;
    int unsigned height;
    int unsigned last_row;
    int unsigned per_mille;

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

    begin_frame(frame, width, height);
    for (int y = 0; y <= int'(last_row); y++) begin
      for (int x = 0; x < int'(width); x++) begin
        bit corner;
        corner = (x == 0 || x == int'(width) - 1) && (y == 0 || y == int'(height) - 1);
        if (!(corner && style == STYLE_EDGES) && ($urandom_range(999) >= per_mille)) continue;

        // Push some fits to the far side of a bin edge
        if (style == STYLE_EDGES || $urandom_range(3) == 0) begin
          add_peak(x, y, $urandom_range(1) ? 16 : -16, $urandom_range(1) ? 16 : -16);
        end else begin
          add_peak(x, y, int'($urandom_range(32)) - 16, int'($urandom_range(32)) - 16);
        end
      end
    end
    end_frame(1'b1);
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

  // Expected answer to a read of a closed slot
  function automatic ps_rsp_t expected(input int unsigned port, input int unsigned slot,
                                       input read_t read);
    ps_rsp_t result = '0;
    if (read.op == PS_HEAD) begin
      int unsigned bx = read.addr & ((1 << BINX_W) - 1);
      int unsigned by = read.addr >> BINX_W;
      if (bx < bins_of(
              exp_width[slot]
          ) && by < bins_of(
              exp_height[slot]
          ) && exp_head[slot].exists(
              read.addr
          )) begin
        result.head.nonempty = 1'b1;
        result.head.index = PART_W'(exp_head[slot][read.addr]);
      end
    end else begin
      // Only the side port gets the low amplitude bits and the fit flags
      result.rec = exp_rec[slot][read.addr];
      if (port != SIDE_PORT) begin
        result.rec.amp[1:0] = 2'b00;
        result.rec.sat = 1'b0;
        result.rec.fallback = 1'b0;
      end
    end
    return result;
  endfunction

  // Check the pair of an answer, the head of the next bin of the same head word for a head read
  // inside the geometry of a closed slot and zero otherwise, and count the cases it covers
  function automatic void check_pair(input int unsigned port, input int unsigned slot,
                                     input read_t read, input bit blank, input head_t pair);
    head_t       want = '0;
    int unsigned bx = read.addr & ((1 << BINX_W) - 1);
    int unsigned by = read.addr >> BINX_W;
    int unsigned across = bins_of(exp_width[slot]);
    if (read.op == PS_HEAD && !blank && bx < across && by < bins_of(exp_height[slot])) begin
      if (bx % PS_HEADS_PER_WORD == PS_HEADS_PER_WORD - 1) begin
        pairs_word_end++;
      end else if (bx + 1 == across) begin
        pairs_row_end++;
      end else if (exp_head[slot].exists(bin_key(bx + 1, by))) begin
        want.nonempty = 1'b1;
        want.index = PART_W'(exp_head[slot][bin_key(bx+1, by)]);
        pairs_next_full++;
      end else begin
        pairs_next_empty++;
      end
    end
    pairs_checked++;
    if (pair != want) begin
      fail($sformatf(
           "port %0d slot %0d %s %0d pair %h, expected %h",
           port,
           slot,
           read.op.name(),
           read.addr,
           pair,
           want
           ));
    end
  endfunction

  // One read at a time. The port monitor times the answer exactly, and this only waits for it.
  task automatic access (input int unsigned port, input int unsigned slot, input read_t read,
                         output ps_rsp_t result, output head_t pair);
    int unsigned accepted;
    int unsigned offered = cycle;
    port_valid[port] = 1'b1;
    port_req[port]   = '{op: read.op, slot: SLOT_W'(slot), addr: PART_W'(read.addr)};
    #1;
    while (!req_ready[port]) begin
      @(negedge clk);
      #1;
      if (cycle > offered + 4 * PORTS) begin
        fail($sformatf("port %0d not ready for %0d cycles", port, cycle - offered));
        port_valid[port] = 1'b0;
        result = '0;
        pair = '0;
        return;
      end
    end
    accepted = cycle;
    @(negedge clk);
    port_valid[port] = 1'b0;
    while (!rsp_valid[port] && cycle < accepted + PS_READ_LATENCY + 4 * PORTS) @(negedge clk);
    if (!rsp_valid[port]) begin
      fail($sformatf("port %0d read accepted in cycle %0d never answered", port, accepted));
    end else if (cycle < accepted + PS_READ_LATENCY) begin
      fail($sformatf("port %0d answered %0d cycles after acceptance", port, cycle - accepted));
    end
    result = rsp[port];
    pair   = rsp_pair[port];
  endtask

  // Reads back to back on one port, each checked against the expected answer. Reads of a slot
  // that is filling when they are accepted must come back blank. A read waits for its RAM from
  // the later of its earliest answer cycle and the cycle after the answer before it.
  task automatic stream(input int unsigned port, input int unsigned slot, input read_t reads[$],
                        output int unsigned waits, input int unsigned delay = 0,
                        input int unsigned gap_percent = 0);
    int unsigned accepted_at          [$];
    read_t       wanted               [$];
    bit          blank                [$];
    int unsigned received = 0;
    int unsigned total = reads.size();
    int unsigned last_answer = 0;
    bit          stuck = 1'b0;
    waits = 0;
    fork
      begin
        repeat (delay) @(negedge clk);
        foreach (reads[index]) begin
          int unsigned offered;
          bit          idle;
          idle = gap(gap_percent);
          while (idle) begin
            port_valid[port] = 1'b0;
            @(negedge clk);
            idle = gap(gap_percent);
          end
          if (stuck) break;
          port_valid[port] = 1'b1;
          port_req[port] = '{
              op: reads[index].op,
              slot: SLOT_W'(slot),
              addr: PART_W'(reads[index].addr)
          };
          offered = cycle;
          #1;
          while (!req_ready[port] && !stuck) begin
            @(negedge clk);
            #1;
            if (cycle > offered + 4 * PORTS) begin
              fail($sformatf("port %0d not ready for %0d cycles", port, cycle - offered));
              stuck = 1'b1;
            end
          end
          if (stuck) break;
          accepted_at.push_back(cycle);
          wanted.push_back(reads[index]);
          blank.push_back(desc[slot].state == SLOT_FILLING);
          @(negedge clk);
        end
        port_valid[port] = 1'b0;
      end
      begin
        while (received < total && !stuck) begin
          @(negedge clk);
          if (!rsp_valid[port] && accepted_at.size() > 0
              && cycle > accepted_at[0] + PS_READ_LATENCY + 4 * PORTS) begin
            fail($sformatf(
                 "port %0d read accepted in cycle %0d never answered", port, accepted_at[0]));
            stuck = 1'b1;
          end
          if (rsp_valid[port]) begin
            read_t       read;
            ps_rsp_t     want;
            bit          filling;
            int unsigned earliest;
            int unsigned waited;
            if (wanted.size() == 0) begin
              fail($sformatf("port %0d response without a request", port));
              break;
            end
            read = wanted.pop_front();
            filling = blank.pop_front();
            earliest = accepted_at.pop_front() + PS_READ_LATENCY;
            if (received > 0 && last_answer + 1 > earliest) earliest = last_answer + 1;
            if (cycle < earliest) begin
              fail($sformatf("port %0d response before its latency", port));
              waited = 0;
            end else begin
              waited = cycle - earliest;
            end
            waits += waited;
            last_answer = cycle;
            want = filling ? '0 : expected(port, slot, read);

            // A record past the count of a closed slot holds no defined value
            if (!filling && read.op == PS_REC && read.addr >= exp_count[slot]) want = rsp[port];
            if (rsp[port] != want) begin
              fail($sformatf(
                   "port %0d slot %0d %s %0d read %h, expected %h",
                   port,
                   slot,
                   read.op.name(),
                   read.addr,
                   rsp[port],
                   want
                   ));
            end
            check_pair(port, slot, read, filling, rsp_pair[port]);
            if (filling) blank_reads++;
            received++;
            checks++;
          end
        end
      end
    join
  endtask

  // Walk every fourth bin row from the given one and follow each list to its end
  task automatic walk_rows(input int unsigned port, input int unsigned slot,
                           input int unsigned phase, ref int unsigned seen[]);
    ps_rsp_t result;
    head_t   pair;
    for (int by = int'(phase); by < int'(bins_of(exp_height[slot])); by += 4) begin
      for (int bx = 0; bx < int'(bins_of(exp_width[slot])); bx++) begin
        int unsigned index;
        int unsigned previous;
        int unsigned steps;
        int unsigned key;
        read_t       read;
        read = '{op: PS_HEAD, addr: bin_key(bx, by)};
        access (port, slot, read, result, pair);
        checks++;
        if (result != expected(port, slot, read)) begin
          fail($sformatf("slot %0d bin (%0d,%0d) head %h", slot, bx, by, result.head));
        end
        check_pair(port, slot, read, 1'b0, pair);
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
          read = '{op: PS_REC, addr: index};
          access (port, slot, read, result, pair);
          checks++;
          check_pair(port, slot, read, 1'b0, pair);
          seen[index]++;
          key = bin_key(bx, by);
          if ((result != expected(port, slot, read)) || (key != exp_bin[slot][index])) begin
            fail($sformatf(
                 "slot %0d record %0d found in bin (%0d,%0d) as %h", slot, index, bx, by, result.rec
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
      access (port, slot, '{op: PS_HEAD, addr: bin_key(bx, by)}, result, pair);
      checks++;
      if (result.head.nonempty)
        fail($sformatf("slot %0d bin (%0d,%0d) outside the frame", slot, bx, by));
      check_pair(port, slot, '{op: PS_HEAD, addr: bin_key(bx, by)}, 1'b0, pair);
    end
  endtask

  // Every record by index, back to back
  function automatic void all_records(input int unsigned slot, output read_t reads[$]);
    reads.delete();
    for (int index = 0; index < int'(exp_count[slot]); index++) begin
      reads.push_back('{op: PS_REC, addr: index});
    end
  endfunction

  // Random reads of heads inside the geometry and of stored records
  function automatic void random_reads(input int unsigned slot, input int unsigned count,
                                       input int kind, output read_t reads[$]);
    reads.delete();
    repeat (count) begin
      bit head = (kind < 0) ? 1'($urandom) : (kind == int'(PS_HEAD));
      if (exp_count[slot] == 0) head = 1'b1;
      if (head) begin
        reads.push_back('{op: PS_HEAD,
                        addr:
                        bin_key
                        (
                            $urandom_range(
                                bins_of(exp_width[slot]) - 1
                            ),
                            $urandom_range(
                                bins_of(exp_height[slot]) - 1)
                        )
                        });
      end else begin
        reads.push_back('{op: PS_REC, addr: $urandom_range(exp_count[slot] - 1)});
      end
    end
  endfunction

  // Random record reads of one bank
  function automatic void bank_reads(input int unsigned slot, input int unsigned count,
                                     input int unsigned bank, output read_t reads[$]);
    reads.delete();
    repeat (count) begin
      int unsigned index = BANKS * $urandom_range((exp_count[slot] - 1 - bank) / BANKS) + bank;
      reads.push_back('{op: PS_REC, addr: index});
    end
  endfunction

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

  // Reads back to back on every port at once
  task automatic stream_all(input int unsigned slots[PORTS], input read_t reads[PORTS][$],
                            output int unsigned waits[PORTS]);
    int unsigned delays[PORTS] = '{default: 0};
    stream_staggered(slots, reads, delays, 0, waits);
  endtask

  // Reads on every port, each port starting after its own delay
  task automatic stream_staggered(input int unsigned slots[PORTS], input read_t reads[PORTS][$],
                                  input int unsigned delays[PORTS], input int unsigned gap_percent,
                                  output int unsigned waits[PORTS]);
    fork
      stream(0, slots[0], reads[0], waits[0], delays[0], gap_percent);
      stream(1, slots[1], reads[1], waits[1], delays[1], gap_percent);
      stream(2, slots[2], reads[2], waits[2], delays[2], gap_percent);
      stream(3, slots[3], reads[3], waits[3], delays[3], gap_percent);
      stream(4, slots[4], reads[4], waits[4], delays[4], gap_percent);
    join
  endtask

  // Walk one closed frame on the four search ports, scan it by index on the side port, then read
  // it from every port at once
  task automatic walk_frame(input int unsigned frame);
    int unsigned slot = frame % SLOTS;
    int unsigned seen                 [];
    read_t       scan                 [$    ];
    read_t       mixed                [PORTS] [$];
    int unsigned slots                [PORTS];
    int unsigned waits                [PORTS];
    seen = new[MAX_PARTICLES];
    check_desc(slot);
    all_records(slot, scan);
    fork
      walk_rows(0, slot, 0, seen);
      walk_rows(1, slot, 1, seen);
      walk_rows(2, slot, 2, seen);
      walk_rows(3, slot, 3, seen);
      stream(SIDE_PORT, slot, scan, waits[SIDE_PORT]);
    join
    for (int index = 0; index < int'(exp_count[slot]); index++) begin
      if (seen[index] != 1) begin
        fail($sformatf("frame %0d record %0d found %0d times", frame, index, seen[index]));
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      slots[port] = slot;
      random_reads(slot, 24, -1, mixed[port]);
    end
    stream_all(slots, mixed, waits);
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
      int expected_stop;
      stops_seen++;
      if (exp_stops.size() == 0) begin
        fail("run end that was never sent");
      end else begin
        expected_stop = exp_stops.pop_front();
        if (expected_stop < 0) begin
          empty_stops_seen++;
          if (!stop_empty || closed_frames != closes_at_stop) begin
            fail($sformatf(
                 "empty run ended with empty %0b after %0d closes",
                 stop_empty,
                 closed_frames - closes_at_stop
                 ));
          end
        end else if (stop_empty || int'(stop_frame) != expected_stop
                     || int'(closed_frames) != expected_stop + 1) begin
          fail($sformatf(
               "run end frame %0d empty %0b after %0d closes, expected frame %0d",
               stop_frame,
               stop_empty,
               closed_frames,
               expected_stop
               ));
        end else if (desc[(expected_stop+1)%SLOTS].state == SLOT_FILLING
                     && int'(desc[(expected_stop+1)%SLOTS].frame) == expected_stop + 1) begin
          fail($sformatf("run end after frame %0d came after the next start of frame", expected_stop
               ));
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

  // Wait for the close of the frame just sent
  task automatic wait_close();
    int unsigned timeout = 0;
    while (close_queue.size() == 0) begin
      @(negedge clk);
      timeout++;
      if (timeout > 400000) begin
        fail("no close pulse");
        $finish;
      end
    end
    void'(close_queue.pop_front());
  endtask

  // Check that no port of a parallel case waited
  function automatic void check_no_wait(input int unsigned waits[PORTS], input string what);
    for (int port = 0; port < PORTS; port++) begin
      if (waits[port] != 0)
        fail($sformatf("port %0d waited %0d cycles %s", port, waits[port], what));
    end
  endfunction

  // Reads on different slots, arrays and banks proceed together, and one bank is shared
  task automatic parallel_slots();
    read_t       reads                       [PORTS] [$];
    int unsigned slots                       [PORTS];
    int unsigned waits                       [PORTS];
    int unsigned first = sent_frames % SLOTS;
    int unsigned other = (first + 1) % SLOTS;
    int unsigned third = (first + 2) % SLOTS;
    $display("parallel reads of different slots, arrays and banks");

    // One search port on each slot
    for (int port = 0; port < PORTS; port++) begin
      slots[port] = (first + port) % SLOTS;
      if (port == SIDE_PORT) reads[port].delete();
      else random_reads(slots[port], 64, -1, reads[port]);
    end
    stream_all(slots, reads, waits);
    check_no_wait(waits, "on its own slot");

    // Heads and records of two slots, records of a third on the side port
    if (exp_count[first] < BANKS || exp_count[other] == 0 || exp_count[third] == 0) begin
      $display("parallel reads: a slot with few records leaves out the array and bank cases");
      return;
    end
    slots = '{first, first, other, other, third};
    random_reads(first, 64, int'(PS_HEAD), reads[0]);
    random_reads(first, 64, int'(PS_REC), reads[1]);
    random_reads(other, 64, int'(PS_HEAD), reads[2]);
    random_reads(other, 64, int'(PS_REC), reads[3]);
    random_reads(third, 64, int'(PS_REC), reads[4]);
    stream_all(slots, reads, waits);
    check_no_wait(waits, "beside another array");

    // Four ports on the four record banks of one slot, heads of it on the side port
    slots = '{first, first, first, first, first};
    for (int port = 0; port < BANKS; port++) bank_reads(first, 64, (port + 1) % BANKS, reads[port]);
    random_reads(first, 64, int'(PS_HEAD), reads[SIDE_PORT]);
    stream_all(slots, reads, waits);
    check_no_wait(waits, "on its own bank");

    // Two ports on one bank share it cycle by cycle
    bank_reads(first, 64, 3, reads[0]);
    bank_reads(first, 64, 3, reads[1]);
    fork
      stream(0, first, reads[0], waits[0]);
      stream(1, first, reads[1], waits[1]);
    join
    $display("two ports on one record bank waited %0d and %0d cycles", waits[0], waits[1]);
    if (waits[0] + waits[1] < 120 || waits[0] + waits[1] > 130) begin
      fail("two ports on one bank did not alternate");
    end

    // Every port on one bank, none waiting more than a turn
    for (int port = 0; port < PORTS; port++) bank_reads(first, 32, 2, reads[port]);
    stream_all(slots, reads, waits);
  endtask

  // Reads of one RAM of a slot, the head array when ram is BANKS and a record bank otherwise
  function automatic void ram_reads(input int unsigned slot, input int unsigned count,
                                    input int unsigned ram, output read_t reads[$]);
    if (ram == BANKS || exp_count[slot] <= ram) random_reads(slot, count, int'(PS_HEAD), reads);
    else bank_reads(slot, count, ram, reads);
  endfunction

  // Reads that meet on one RAM of a closed slot. They arrive together or while another port
  // waits, and reads of random RAMs follow behind them on their ports. Last, every port streams
  // random reads with gaps.
  task automatic meeting_reads();
    read_t       reads                               [PORTS] [$];
    read_t       extra                               [    $];
    int unsigned slots                               [PORTS];
    int unsigned delays                              [PORTS];
    int unsigned waits                               [PORTS];
    int unsigned slot = 0;
    int unsigned together_before = together_meetings;
    int unsigned waiting_before = waiting_meetings;
    for (int index = 1; index < int'(SLOTS); index++) begin
      if (exp_count[index] > exp_count[slot]) slot = index;
    end
    $display("reads meeting on one RAM of slot %0d", slot);
    slots = '{default: slot};

    // Send one read from every port in the same cycle, on the head array and on each bank
    for (int ram = 0; ram <= int'(BANKS); ram++) begin
      for (int port = 0; port < PORTS; port++) ram_reads(slot, 1, ram, reads[port]);
      stream_all(slots, reads, waits);
    end

    // Start some ports together and others a cycle or two later, on one RAM
    repeat (40) begin
      int unsigned ram;
      ram = $urandom_range(BANKS);
      for (int port = 0; port < PORTS; port++) begin
        delays[port] = $urandom_range(2);
        reads[port].delete();
        if ($urandom_range(4) == 0) continue;
        ram_reads(slot, $urandom_range(3, 1), ram, reads[port]);
        random_reads(slot, $urandom_range(3), -1, extra);
        foreach (extra[index]) reads[port].push_back(extra[index]);
      end
      stream_staggered(slots, reads, delays, 0, waits);
    end

    // Stream random reads with gaps on every port
    delays = '{default: 0};
    repeat (4) begin
      for (int port = 0; port < PORTS; port++) random_reads(slot, 48, -1, reads[port]);
      stream_staggered(slots, reads, delays, 30, waits);
    end
    $display("meeting reads: %0d arrived together with another, %0d while another waited",
             together_meetings - together_before, waiting_meetings - waiting_before);
    if (together_meetings == together_before || waiting_meetings == waiting_before) begin
      fail("meeting reads did not meet");
    end
  endtask

  // Send a frame whose bin rows end inside a head word, with a third of its bins empty. Its
  // heads are read back to back on one port, row by row and one bin past each row, before the
  // walk.
  task automatic pair_frame();
    int unsigned slot = sent_frames % SLOTS;
    int unsigned across = MAX_WIDTH / 16;
    int unsigned width;
    int unsigned height = MAX_HEIGHT / 2;
    int unsigned waits;
    read_t       reads                      [$];
    if (across % PS_HEADS_PER_WORD == 0) across--;
    width = 16 * (across - 1) + 4;
    begin_frame(sent_frames, width, height);
    for (int by = 0; by < int'(bins_of(height)); by++) begin
      for (int bx = 0; bx < int'(across); bx++) begin
        int unsigned y;
        y = (16 * by + 8 < int'(height)) ? 16 * by + 8 : height - 1;
        if ((bx + 2 * by) % 3 == 0 || exp_count[slot] == MAX_PARTICLES) continue;
        add_peak(16 * bx + 2, y, 0, 0);
      end
    end
    end_frame(1'b0);
    $display("pair frame %0d: %0dx%0d, %0d bins across, %0d records", sent_frames, width, height,
             across, exp_count[slot]);
    send_entries(0);
    wait_close();
    sent_frames++;
    closed_frames = sent_frames;
    for (int by = 0; by < int'(bins_of(height)); by++) begin
      for (int bx = 0; bx <= int'(across); bx++) begin
        reads.push_back('{op: PS_HEAD, addr: bin_key(bx, by)});
      end
    end
    stream(2, slot, reads, waits);
    walk_frame(sent_frames - 1);
    walked_frames = sent_frames;
  endtask

  // Send one directed frame and read it in the cycle of its close pulse. Reads of the filling
  // slot meanwhile come back blank.
  task automatic directed_frame(input int unsigned width, input int unsigned height,
                                input int unsigned records, input bit bottom_right);
    int unsigned slot = sent_frames % SLOTS;
    int unsigned spread;
    int unsigned step;
    int unsigned last_key;
    read_t       reads                      [    $];
    read_t       head                       [    $];
    read_t       last                       [    $];
    int unsigned waits                      [PORTS];
    bit          closing;
    begin_frame(sent_frames, width, height);

    // Spread the records in raster order, the last one in the bottom-right bin if asked
    spread = bottom_right ? records - 1 : records;
    step   = (spread == 0) ? 1 : (width * height - 1) / spread;
    for (int index = 0; index < int'(spread); index++) begin
      int unsigned pixel = index * step + $urandom_range(step - 1);
      add_peak(pixel % width, pixel / width, int'($urandom_range(32)) - 16, int'($urandom_range(32
               )) - 16);
    end
    if (bottom_right) add_peak(width - 1, height - 1, 0, 0);
    end_frame(1'b0);
    $display("directed frame %0d: %0dx%0d, %0d records", sent_frames, width, height,
             exp_count[slot]);

    // Read the filling slot while its words are still in the buffers, when the frame is long
    // enough for those reads to end before the close
    for (int index = 0; index < 8; index++) reads.push_back('{op: PS_REC, addr: index});
    reads.push_back('{op: PS_HEAD, addr: 0});
    closing = 1'b0;
    waits   = '{default: 0};
    fork
      send_entries(0);
      begin
        if (records >= 16) begin
          while (desc[slot].state != SLOT_FILLING) @(negedge clk);
          stream(1, slot, reads, waits[1]);
        end
      end

      // Read the last record and its bin in the cycle of the close pulse
      begin
        while (!close_valid) @(negedge clk);
        closing = 1'b1;
        if (exp_count[slot] > 0) begin
          last_key = exp_bin[slot][exp_count[slot]-1];
          last.push_back('{op: PS_REC, addr: exp_count[slot] - 1});
          head.push_back('{op: PS_HEAD, addr: last_key});
          fork
            stream(SIDE_PORT, slot, last, waits[SIDE_PORT]);
            stream(0, slot, head, waits[0]);
          join
          close_reads++;
        end
      end
    join
    if (!closing) fail("directed frame never closed");
    if (waits[0] != 0 || waits[SIDE_PORT] != 0) fail("reads in the close cycle had to wait");
    wait_close();
    sent_frames++;
    closed_frames = sent_frames;
    walk_frame(sent_frames - 1);
    walked_frames = sent_frames;
  endtask

  // Last words of both packed arrays, partial and full
  task automatic buffer_words();
    int unsigned counts[$] = '{1, 31, 32, 33, 63, 64, 65, 5};
    int unsigned widths[$] = '{64, 68, 72, 76, 80, 84, 100, 116};
    $display("packed words: side words of every fill and head words of every row width");
    foreach (counts[index]) begin
      int unsigned width = widths[index];
      int unsigned count = counts[index];
      if (width > MAX_WIDTH) width = MAX_WIDTH - 4 * (index % 4);
      if (count > MAX_PARTICLES) count = MAX_PARTICLES - index;
      directed_frame(width, 16 + 4 * index, count, index % 2 == 0);
    end
    directed_frame(MAX_WIDTH, MAX_HEIGHT, MAX_PARTICLES / 2 + 7, 1'b1);
  endtask

  // Hold reset for a few cycles and check that no port is ready after its first edge or in the
  // first cycle after it. Return in that first cycle, so that the caller can offer at once.
  task automatic pulse_reset();
    rst_n = 1'b0;
    stop_traffic = 1'b1;
    in_valid = 1'b0;
    for (int port = 0; port < PORTS; port++) port_valid[port] = 1'b0;
    repeat (3) begin
      @(negedge clk);
      #1;
      if (in_ready || req_ready != '0) fail("ready during reset");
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
    if (in_ready || req_ready != '0) fail("ready in the first cycle after reset");
    if (rsp_valid != '0) fail("response after reset");
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (desc[slot] != '0) fail($sformatf("slot %0d descriptor not cleared by reset", slot));
    end
    fork
      begin
        @(negedge clk);
        #1;
        if (!in_ready || req_ready != '1) fail("ports not ready in the second cycle after reset");
      end
    join_none
  endtask

  // Reset while a side word is half full, and while a bin row is half written
  task automatic reset_mid_word();
    bit sent;
    $display("reset in the middle of a side word");
    make_frame(sent_frames, STYLE_FULL);
    sent = 1'b0;
    fork
      begin
        send_entries(0);
        sent = 1'b1;
      end
      begin
        while (!sent && !(u_dut.u_fill.store && u_dut.u_fill.count_r[4:0] == 5'd13
                          && (u_dut.u_fill.count_r > 32 || MAX_PARTICLES <= 64))) begin
          @(negedge clk);
        end
        if (sent) fail("frame ended before the middle of a side word");
        else pulse_reset();
      end
    join
    directed_frame(MAX_WIDTH - 8, MAX_HEIGHT / 2, 21, 1'b1);
    directed_frame(MAX_WIDTH, MAX_HEIGHT / 2, 45, 1'b0);

    $display("reset in the middle of a bin row of head words");
    make_frame(sent_frames, STYLE_FULL);
    sent = 1'b0;
    fork
      begin
        send_entries(0);
        sent = 1'b1;
      end
      begin
        while (!sent && !(u_dut.u_fill.head_write && u_dut.u_fill.low_row_r > 0
                          && (u_dut.u_fill.col_r == 1 || MAX_WIDTH <= 64))) begin
          @(negedge clk);
        end
        if (sent) fail("frame ended before the middle of a bin row");
        else pulse_reset();
      end
    join
    directed_frame(MAX_WIDTH - 4, MAX_HEIGHT - 4, 9, 1'b1);
  endtask

  // Reset at a random point of a frame, then send and read in the first cycle after it
  task automatic reset_mid_frame();
    ps_rsp_t result;
    head_t   pair;
    make_frame(sent_frames, STYLE_RANDOM);
    fork
      send_entries(0);
      begin
        repeat ($urandom_range(entries.size() / 2 + 2, 2)) @(negedge clk);
        pulse_reset();
      end
    join

    // An empty slot has no bins
    fork
      access (0, 1, '{op: PS_HEAD, addr: 0}, result, pair);
      begin
        // A run end before any frame closed is empty
        exp_stops.push_back(-1);
        make_frame(0, STYLE_SMALL);
        entries.push_front('{kind: ENTRY_STOP, payload: '0});
        send_entries(0);
        sent_frames = 1;
      end
    join
    if (result.head.nonempty || pair != '0) fail("empty slot returned a head");
    while (close_queue.size() == 0) @(negedge clk);
    walk_frame(close_queue.pop_front());
    walked_frames = 1;
  endtask

  initial begin
    int unsigned seed;
    int unsigned most_in_flight;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    cycle = 0;
    sent_frames = 0;
    closed_frames = 0;
    walked_frames = 0;
    stop_traffic = 1'b0;
    total_walked = 0;
    blank_reads = 0;
    close_reads = 0;
    most_in_flight = 0;
    timed_reads = 0;
    free_reads = 0;
    ram_waits = 0;
    port_waits = 0;
    together_meetings = 0;
    waiting_meetings = 0;
    pairs_checked = 0;
    pairs_word_end = 0;
    pairs_row_end = 0;
    pairs_next_empty = 0;
    pairs_next_full = 0;
    recent_count = '{default: 0};
    grant_seen = '{default: 1'b0};
    stops_seen = 0;
    empty_stops_seen = 0;
    closes_at_stop = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_entry = '0;
    for (int port = 0; port < PORTS; port++) begin
      port_valid[port] = 1'b0;
      port_req[port] = '0;
      max_wait[port] = 0;
      in_flight_max[port] = 0;
      last_grant[port] = -1;
    end
    $display("apv_pstore_tb: %0dx%0d, %0d particles, seed %0d", MAX_WIDTH, MAX_HEIGHT,
             MAX_PARTICLES, seed);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    run_frames(FRAMES, seed % STYLES);
    parallel_slots();
    pair_frame();
    meeting_reads();
    buffer_words();
    reset_mid_word();
    $display("reset in mid-frame");
    reset_mid_frame();
    run_frames(SLOTS + 1, 0);
    parallel_slots();
    meeting_reads();

    for (int port = 0; port < PORTS; port++) begin
      $display(
          "port %0d waited at most %0d cycles for a grant and had at most %0d reads unanswered",
          port, max_wait[port], in_flight_max[port]);
      if (max_wait[port] > PORTS - 1) fail($sformatf("port %0d starved", port));
      if (in_flight_max[port] > most_in_flight) most_in_flight = in_flight_max[port];
    end
    if (most_in_flight != PS_READS_IN_FLIGHT)
      fail("no port reached PS_READS_IN_FLIGHT reads unanswered");
    $display(
        "%0d reads timed: %0d answered at once, %0d waited for their RAM, %0d behind their port",
        timed_reads, free_reads, ram_waits, port_waits);
    $display("%0d pairs of reads met on one RAM arriving together, %0d with one of them waiting",
             together_meetings, waiting_meetings);
    if (free_reads == 0 || ram_waits == 0 || port_waits == 0) fail("read timing cases not covered");
    if (together_meetings == 0 || waiting_meetings == 0) fail("meeting reads not covered");
    $display(
        "%0d pairs checked: %0d word ends, %0d row ends in a word, next bin empty %0d, full %0d",
        pairs_checked, pairs_word_end, pairs_row_end, pairs_next_empty, pairs_next_full);
    if (pairs_word_end == 0 || pairs_row_end == 0)
      fail("pair cases at word and row ends not covered");
    if (pairs_next_empty == 0 || pairs_next_full == 0) fail("pair cases inside a word not covered");
    $display("%0d run ends, %0d of them empty, %0d blank reads of a filling slot", stops_seen,
             empty_stops_seen, blank_reads);
    if (exp_stops.size() != 0) fail($sformatf("%0d run ends never came", exp_stops.size()));
    if (empty_stops_seen == 0 || stops_seen == empty_stops_seen) fail("run ends not covered");
    if (blank_reads == 0) fail("no read met a filling slot");
    $display("%0d frames read in the cycle of their close pulse", close_reads);
    if (close_reads == 0) fail("no read in a close cycle");
    $display("apv_pstore_tb: %0d frames walked, %0d checks, %0d errors", total_walked, checks,
             errors);
    if (errors == 0) $display("PASS apv_pstore_tb");
    else $display("FAIL apv_pstore_tb");
    $finish;
  end

endmodule
