// Track unit testbench

module apv_tracks_tb
  import apv_pkg::*;
#(
    parameter int unsigned MAX_TRACKS = 64,
    parameter int MAXP = 96,
    parameter int NF = 4120,
    parameter int W = 128,
    parameter int H = 64,
    parameter int CYCLE_LIMIT = 1000000
);

  localparam int MT = MAX_TRACKS;
  localparam int ONE_POINT_KEY = 1 << 21;
  localparam int NO_MATCH_KEY = 1 << 20;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #1 i_clk = ~i_clk;

  // DUT ports
  slot_desc_t  [  SLOTS-1:0] desc;
  logic                      close_valid;
  logic        [ SLOT_W-1:0] close_slot;
  logic                      stop_valid;
  logic        [FRAME_W-1:0] stop_frame;
  logic                      stop_empty;
  link_ctx_t                 ctx;
  logic                      search_abort;
  logic                      search_idle;
  logic                      job_valid;
  logic                      job_ready;
  job_t                      job;
  logic                      clear_valid;
  logic        [COUNT_W-1:0] clear_count;
  logic                      clear_done;
  logic                      claim_applied;
  logic        [COUNT_W-1:0] held_count;
  logic                      lookup_valid;
  logic                      lookup_ready;
  lookup_req_t               lookup;
  logic                      lookup_rsp_valid;
  lookup_rsp_t               lookup_rsp;
  logic                      ps_req_valid;
  logic                      ps_req_ready;
  ps_req_t                   ps_req;
  logic                      ps_rsp_valid;
  ps_rsp_t                   ps_rsp;
  logic                      rec_tvalid;
  logic                      rec_tready;
  logic        [       63:0] rec_tdata;
  logic                      rec_tlast;
  stat_evt_t                 stat;
  logic        [COUNT_W-1:0] live_tracks;
  logic                      link_perf_valid;
  link_perf_t                link_perf;

  apv_tracks #(
      .MAX_WIDTH (W),
      .MAX_TRACKS(MAX_TRACKS)
  ) dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_desc            (desc),
      .i_close_valid     (close_valid),
      .i_close_slot      (close_slot),
      .i_stop_valid      (stop_valid),
      .i_stop_frame      (stop_frame),
      .i_stop_empty      (stop_empty),
      .o_ctx             (ctx),
      .o_search_abort    (search_abort),
      .i_search_idle     (search_idle),
      .o_job_valid       (job_valid),
      .i_job_ready       (job_ready),
      .o_job             (job),
      .o_clear_valid     (clear_valid),
      .o_clear_count     (clear_count),
      .i_clear_done      (clear_done),
      .i_claim_applied   (claim_applied),
      .i_held_count      (held_count),
      .o_lookup_valid    (lookup_valid),
      .i_lookup_ready    (lookup_ready),
      .o_lookup          (lookup),
      .i_lookup_rsp_valid(lookup_rsp_valid),
      .i_lookup_rsp      (lookup_rsp),
      .o_ps_req_valid    (ps_req_valid),
      .i_ps_req_ready    (ps_req_ready),
      .o_ps_req          (ps_req),
      .i_ps_rsp_valid    (ps_rsp_valid),
      .i_ps_rsp          (ps_rsp),
      .o_rec_tvalid      (rec_tvalid),
      .i_rec_tready      (rec_tready),
      .o_rec_tdata       (rec_tdata),
      .o_rec_tlast       (rec_tlast),
      .o_stat            (stat),
      .o_live_tracks     (live_tracks),
      .o_link_perf_valid (link_perf_valid),
      .o_link_perf       (link_perf)
  );

  // Register block on the tracks outputs
  logic                   regs_write;
  logic                   regs_awready;
  logic                   regs_wready;
  logic                   regs_bvalid;
  logic [            1:0] regs_bresp;
  logic                   regs_arvalid;
  logic                   regs_arready;
  logic [AXIL_ADDR_W-1:0] regs_araddr;
  logic                   regs_rvalid;
  logic [           31:0] regs_rdata;
  logic [            1:0] regs_rresp;
  cfg_t                   regs_cfg;
  logic                   regs_irq;
  logic                   task_arvalid = 1'b0;
  logic [AXIL_ADDR_W-1:0] task_araddr = '0;
  logic                   eob_push_r;
  logic                   eob_push_r2;
  bit                     clear_at_eob = 0;
  bit                     read_after_eob = 0;
  int                     eob_clears = 0;
  int                     eob_reads = 0;

  localparam logic [AXIL_ADDR_W-1:0] ADDR_STAT_CLEAR = AXIL_ADDR_W'('h28);
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LINK_CYCLES = AXIL_ADDR_W'('h70);
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LINK_MAX = AXIL_ADDR_W'('h84);

  always_ff @(posedge i_clk) eob_push_r <= i_rst_n && dut.u_seq.o_eob_push;
  always_ff @(posedge i_clk) eob_push_r2 <= i_rst_n && eob_push_r;

  // Write STAT_CLEAR in the cycle after an EOB enters the output FIFO, when its figures are written
  assign regs_write   = i_rst_n && clear_at_eob && eob_push_r;

  // Read LINK_CYCLES in the second cycle after it, the first that returns the new figures, or as a
  // task asks
  assign regs_arvalid = task_arvalid || (i_rst_n && read_after_eob && eob_push_r2);
  assign regs_araddr  = task_arvalid ? task_araddr : ADDR_LINK_CYCLES;

  apv_regs #(
      .MAX_WIDTH (W),
      .MAX_HEIGHT(H)
  ) u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_axil_awvalid   (regs_write),
      .o_axil_awready   (regs_awready),
      .i_axil_awaddr    (ADDR_STAT_CLEAR),
      .i_axil_awprot    (3'd0),
      .i_axil_wvalid    (regs_write),
      .o_axil_wready    (regs_wready),
      .i_axil_wdata     (32'd1),
      .i_axil_wstrb     (4'hF),
      .o_axil_bvalid    (regs_bvalid),
      .i_axil_bready    (1'b1),
      .o_axil_bresp     (regs_bresp),
      .i_axil_arvalid   (regs_arvalid),
      .o_axil_arready   (regs_arready),
      .i_axil_araddr    (regs_araddr),
      .i_axil_arprot    (3'd0),
      .o_axil_rvalid    (regs_rvalid),
      .i_axil_rready    (1'b1),
      .o_axil_rdata     (regs_rdata),
      .o_axil_rresp     (regs_rresp),
      .o_cfg_next       (regs_cfg),
      .i_stat           (stat),
      .i_live_tracks    (live_tracks),
      .i_link_perf_valid(link_perf_valid),
      .i_link_perf      (link_perf),
      .o_irq            (regs_irq)
  );

  // Read one register, driving the channel between clock edges
  task automatic read_register(input logic [AXIL_ADDR_W-1:0] address, output logic [31:0] data);
    task_araddr  = address;
    task_arvalid = 1'b1;
    while (!regs_arready) @(negedge i_clk);
    @(negedge i_clk);
    task_arvalid = 1'b0;
    while (!regs_rvalid) @(negedge i_clk);
    data = regs_rdata;
  endtask

  // A linking whose figures are written in the cycle of a clear is lost from the LINK figures, so
  // both read back as zero after a clear in the cycle after its EOB push
  always begin
    @(negedge i_clk);
    if (regs_write) begin
      logic [31:0] cycles;
      logic [31:0] largest;
      if (!regs_awready || !regs_wready) begin
        fail("STAT_CLEAR not taken in the cycle after the EOB push");
      end else begin
        eob_clears++;
        repeat (4) @(negedge i_clk);
        read_register(ADDR_LINK_CYCLES, cycles);
        read_register(ADDR_LINK_MAX, largest);
        if (cycles != 0 || largest != 0) begin
          fail($sformatf(
               "LINK_CYCLES %0d and LINK_MAX %0d after a clear in the cycle after the EOB push, expected 0",
               cycles,
               largest
               ));
        end
      end
    end
  end

  // A read taken in the second cycle after the EOB push already returns the figures of that
  // linking, so it equals a read made a few cycles later
  always begin
    @(negedge i_clk);
    if (regs_arvalid && !task_arvalid) begin
      logic [31:0] early;
      logic [31:0] later;
      if (!regs_arready) begin
        fail("LINK_CYCLES read not taken in the second cycle after the EOB push");
      end else begin
        @(negedge i_clk);
        while (!regs_rvalid) @(negedge i_clk);
        early = regs_rdata;
        eob_reads++;
        repeat (4) @(negedge i_clk);
        read_register(ADDR_LINK_CYCLES, later);
        if (early != later) begin
          fail($sformatf(
               "LINK_CYCLES read %0d in the second cycle after the EOB push, %0d four cycles later",
               early,
               later
               ));
        end
      end
    end
  end

  // Test settings
  int          seed;
  bit          deadline_mode;
  int          host_ready_pct;
  int          store_ready_pct;
  int          store_wait_pct;
  int unsigned wait_state;
  int          particles;
  int          nframes;
  int          close_period;
  int          first_close;
  int          reset_at;
  bit          stop_reset;
  int          stop_mode;
  int          stall_frames;
  bit          stall_from_halt;
  int          age_mode;
  int          cycle_limit;
  int          gap_low;
  int          gap_high;
  int          debug_k = -1;
  int          stall_left = -1;
  int          stall_until = 0;
  int          max_behind = 0;
  int unsigned rng_state;
  int          errors = 0;
  int          cycle = 0;

  // Sequencer states that the linking time and the give-up case watch
  localparam int SEQ_IDLE = 0;
  localparam int SEQ_FIRST = 1;
  localparam int SEQ_CLEAR = 2;
  localparam int SEQ_CLEAR_WAIT = 3;
  localparam int SEQ_ROUND = 4;
  localparam int SEQ_DRAIN = 5;
  localparam int SEQ_COAST = 8;
  localparam int SEQ_WALK = 9;
  localparam int SEQ_FINISH = 13;

  // Stand-in that the give-up case withholds from a planned linking
  localparam int WITHHOLD_SEARCH = 1;
  localparam int WITHHOLD_CLEAR = 2;
  localparam int WITHHOLD_ROUND_LOOKUP = 3;
  localparam int WITHHOLD_COAST_LOOKUP = 4;

  // Give-up outcomes, as model_link takes them
  localparam int GIVE_UP_AFTER_COAST = 1;
  localparam int GIVE_UP_BEFORE_COAST = 2;

  int giveup_mode = 0;
  int giveup_plan[NF];
  int giveup_pass[NF];
  int giveup_finished[NF];
  int giveup_release_at[NF];
  bit giveup_released[NF];
  int giveup_engaged[NF];

  // Withhold a stand-in while the planned linking waits for the reopen of its frame-(k+1) slot
  function automatic bit withheld(int plan);
    int k;
    k = int'(ctx.frame_k);
    return giveup_mode != 0 && k < NF && giveup_plan[k] == plan && !giveup_released[k];
  endfunction

  // Hold searches back once the planned number of them has finished
  function automatic bit searches_withheld();
    return withheld(WITHHOLD_SEARCH) && giveup_finished[ctx.frame_k] >= giveup_pass[ctx.frame_k];
  endfunction

  // Hold look-ups back in the sequencer state that the plan waits in
  function automatic bit lookups_withheld();
    int state;
    state = int'(dut.u_seq.state_r);
    if (state inside {SEQ_ROUND, SEQ_DRAIN}) return withheld(WITHHOLD_ROUND_LOOKUP);
    if (state == SEQ_COAST) return withheld(WITHHOLD_COAST_LOOKUP);
    return 0;
  endfunction

  function automatic int unsigned rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(rand32() % (high - low + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'(rand32() % 100) < pct;
  endfunction

  function automatic void fail(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
    if (errors > 20) begin
      $display("FAIL apv_tracks_tb too many errors");
      $finish;
    end
  endfunction

  // Frames of the scene
  int    fr_count     [NF];
  int    fr_x         [NF] [MAXP];
  int    fr_y         [NF] [MAXP];
  int    fr_amp       [NF] [MAXP];
  bit    fr_sat       [NF] [MAXP];
  bit    fr_fb        [NF] [MAXP];
  int    fr_fifo_drops[NF];
  int    fr_cap_drops [NF];
  link_t fr_link      [NF];
  bit    stop_after   [NF];

  // Last frame of the run that holds frame k, or past the scene when no stop follows it
  function automatic int run_end(int k);
    if (stop_mode == 0) return nframes + 2;
    for (int f = (k < 0) ? 0 : k; f < nframes; f++) begin
      if (stop_after[f]) return f;
    end
    return nframes + 2;
  endfunction

  // Particles of frame f as a linking of frame k sees them
  function automatic int seen_count(int k, int f);
    return (f > run_end(k) || f >= nframes) ? 0 : fr_count[f];
  endfunction

  // Squared radius from a float field, from the Radii rule
  function automatic longint radius_sq(fp_t radius);
    longint base;
    int     shift;
    base  = (8 + radius.mantissa) * (8 + radius.mantissa);
    shift = 2 * int'(radius.exponent) + 4;
    return (shift >= 0) ? (base << shift) : (base >> (-shift));
  endfunction

  function automatic longint dist2(longint ax, longint ay, longint bx, longint by);
    return (ax - bx) * (ax - bx) + (ay - by) * (ay - by);
  endfunction

  // Draw 44 random frames, or every frame of a longer run, so that every seed keeps its scene
  // whatever NF is. The age run has a scene of its own.
  function automatic int random_frames();
    int n;
    n = (age_mode == 0 && nframes > 44) ? nframes : 44;
    return (n > NF) ? NF : n;
  endfunction

  // Keep six particles still for the whole run, so that their tracks reach the largest age, and
  // hide the first one every third frame from frame 4098 on, so that its track coasts at that age
  task automatic make_still_scene();
    for (int f = 0; f < nframes; f++) begin
      int n;
      n = 0;
      for (int i = 0; i < 6; i++) begin
        if (i == 0 && f >= 4098 && f % 3 == 0) continue;
        fr_x[f][n]   = 300 + 600 * i;
        fr_y[f][n]   = 200 + 300 * i;
        fr_amp[f][n] = 100 + i;
        fr_sat[f][n] = 0;
        fr_fb[f][n]  = 0;
        n++;
      end
      fr_count[f] = n;
      fr_fifo_drops[f] = 0;
      fr_cap_drops[f] = 0;
      fr_link[f].r1 = 7'h14;
      fr_link[f].r2 = 7'h0A;
      fr_link[f].rb = 7'h22;
      fr_link[f].max_cand = 3'd4;
      fr_link[f].gap = 2'd1;
    end
  endtask

  // Generate moving particles with some clutter
  task automatic make_scene();
    int tx[MAXP], ty[MAXP], tvx[MAXP], tvy[MAXP], alive[MAXP];
    int n, total;
    total = (particles > MAXP) ? MAXP : particles;
    for (int i = 0; i < total; i++) begin
      tx[i] = rand_range(0, 32 * (W - 1));
      ty[i] = rand_range(0, 32 * (H - 1));
      tvx[i] = rand_range(-64, 64);
      tvy[i] = rand_range(-64, 64);
      alive[i] = 1;
    end
    for (int f = 0; f < random_frames(); f++) begin
      n = 0;
      for (int i = 0; i < total && n < MAXP - 4; i++) begin
        if (alive[i] == 0 && chance(10)) begin
          alive[i] = 1;
          tx[i] = rand_range(0, 32 * (W - 1));
          ty[i] = rand_range(0, 32 * (H - 1));
        end else if (alive[i] == 1 && chance(4)) begin
          alive[i] = 0;
        end
        if (alive[i] == 1 && !chance(3)) begin
          fr_x[f][n] = tx[i] + rand_range(-3, 3);
          fr_y[f][n] = ty[i] + rand_range(-3, 3);
          n++;
        end
        tvx[i] += rand_range(-6, 6);
        tvy[i] += rand_range(-6, 6);
        tx[i] += tvx[i];
        ty[i] += tvy[i];
        if (tx[i] < 0 || tx[i] > 32 * (W - 1) || ty[i] < 0 || ty[i] > 32 * (H - 1)) begin
          alive[i] = 0;
        end
      end

      // Add clutter
      for (int c = rand_range(0, 3); c > 0; c--) begin
        fr_x[f][n] = rand_range(0, 32 * (W - 1));
        fr_y[f][n] = rand_range(0, 32 * (H - 1));
        n++;
      end

      // Clamp, shuffle and fill the other fields
      for (int i = 0; i < n; i++) begin
        if (fr_x[f][i] < 0) fr_x[f][i] = 0;
        if (fr_x[f][i] > 32 * (W - 1)) fr_x[f][i] = 32 * (W - 1);
        if (fr_y[f][i] < 0) fr_y[f][i] = 0;
        if (fr_y[f][i] > 32 * (H - 1)) fr_y[f][i] = 32 * (H - 1);
      end
      for (int i = n - 1; i > 0; i--) begin
        int j, sx, sy;
        j = rand_range(0, i);
        sx = fr_x[f][i];
        sy = fr_y[f][i];
        fr_x[f][i] = fr_x[f][j];
        fr_y[f][i] = fr_y[f][j];
        fr_x[f][j] = sx;
        fr_y[f][j] = sy;
      end
      for (int i = 0; i < n; i++) begin
        fr_amp[f][i] = rand_range(24, 1023);
        fr_sat[f][i] = chance(5);
        fr_fb[f][i]  = chance(8);
      end
      fr_count[f] = n;
      fr_fifo_drops[f] = chance(20) ? rand_range(1, 70000) : 0;
      fr_cap_drops[f] = chance(10) ? rand_range(1, 3) : 0;
      fr_link[f].r1 = chance(50) ? 7'h14 : 7'h16;
      fr_link[f].r2 = chance(50) ? 7'h0A : 7'h0C;
      fr_link[f].rb = chance(50) ? 7'h1A : 7'h22;
      fr_link[f].max_cand = 3'(rand_range(1, 4));
      fr_link[f].gap = 2'(rand_range(gap_low, gap_high));
    end
  endtask

  // Insert particle i at distance d into a list kept by (dist2, index), at most limit long
  task automatic keep_nearest(inout int index[8], inout longint distance[8], inout int n,
                              input int limit, input int i, input longint d);
    int pos;
    pos = n;
    while (pos > 0 && (distance[pos-1] > d || (distance[pos-1] == d && index[pos-1] > i))) begin
      if (pos < limit) begin
        index[pos] = index[pos-1];
        distance[pos] = distance[pos-1];
      end
      pos--;
    end
    if (pos < limit) begin
      index[pos] = i;
      distance[pos] = d;
      if (n < limit) n++;
    end
  endtask

  // Smallest dist2 of a frame particle within r2 of a point, or -1
  function automatic longint nearest_miss(int fk2, int n2, longint qx, longint qy, longint r2sq);
    longint best, d;
    best = -1;
    for (int j = 0; j < n2; j++) begin
      d = dist2(fr_x[fk2][j], fr_y[fk2][j], qx, qy);
      if (d <= r2sq && (best < 0 || d < best)) best = d;
    end
    return best;
  endfunction

  // Order a candidate list by (key, index)
  task automatic sort_by_key(input int n, inout int part[4], inout longint key[4]);
    for (int a = 1; a < n; a++) begin
      for (int b = a; b > 0; b--) begin
        if (key[b-1] > key[b] || (key[b-1] == key[b] && part[b-1] > part[b])) begin
          int tp;
          longint tk;
          tp = part[b];
          part[b] = part[b-1];
          part[b-1] = tp;
          tk = key[b];
          key[b] = key[b-1];
          key[b-1] = tk;
        end
      end
    end
  endtask

  // Candidates of an established track, from the Established search and Keys rules
  task automatic established_list(
      input int fk1, input int n1, input int fk2, input int n2, input longint px, input longint py,
      input longint vx, input longint vy, input longint r1sq, input longint r2sq,
      input int max_cand, output int count, output int part[4], output longint key[4]);
    longint q1x, q1y, d, best, q2x, q2y;
    int     cand  [8];
    longint cand_d[8];
    int     n;
    q1x = px + vx;
    q1y = py + vy;
    n   = 0;

    // Keep the max_cand nearest by (dist2, index)
    for (int i = 0; i < n1; i++) begin
      d = dist2(fr_x[fk1][i], fr_y[fk1][i], q1x, q1y);
      if (d <= r1sq) keep_nearest(cand, cand_d, n, max_cand, i, d);
    end

    // Key each candidate by its frame-(k+2) miss
    for (int c = 0; c < n; c++) begin
      q2x = 3 * fr_x[fk1][cand[c]] - 2 * px - vx;
      q2y = 3 * fr_y[fk1][cand[c]] - 2 * py - vy;
      best = nearest_miss(fk2, n2, q2x, q2y, r2sq);
      part[c] = cand[c];
      key[c] = (best >= 0) ? best : NO_MATCH_KEY + cand_d[c];
    end

    sort_by_key(n, part, key);
    count = n;
  endtask

  // Candidates of a one-point track, from the One-point search rule
  task automatic one_point_list(input int fk1, input int n1, input int fk2, input int n2,
                                input longint px, input longint py, input longint rbsq,
                                input longint r2sq, input int max_cand, output int count,
                                output int part[4], output longint key[4]);
    int     near  [8];
    longint near_d[8];
    int     n;
    longint d, ex, ey;
    n = 0;

    // Take the 8 nearest within rb, by (dist2, index)
    for (int i = 0; i < n1; i++) begin
      d = dist2(fr_x[fk1][i], fr_y[fk1][i], px, py);
      if (d <= rbsq) keep_nearest(near, near_d, n, 8, i, d);
    end

    // Keep the first max_cand whose straight continuation finds a frame-(k+2) particle, keyed
    // by the smallest miss of that continuation
    count = 0;
    for (int c = 0; c < n && count < max_cand; c++) begin
      longint best;
      ex   = 2 * fr_x[fk1][near[c]] - px;
      ey   = 2 * fr_y[fk1][near[c]] - py;
      best = nearest_miss(fk2, n2, ex, ey, r2sq);
      if (best >= 0) begin
        part[count] = near[c];
        key[count]  = ONE_POINT_KEY + best;
        count++;
      end
    end

    sort_by_key(count, part, key);
  endtask

  // Records as the interface specification lays them out
  function automatic logic [127:0] make_record(int kind, int flags, int frame, int gen, int slot,
                                               int x, int y, int amp, int age);
    logic [63:0] beat0, beat1;
    beat0 = {4'(kind), 4'(flags), 24'(frame), 11'd0, 8'(gen), 13'(slot)};
    beat1 = {16'(x), 16'(y), 16'(amp), 16'(age)};
    return {beat0, beat1};
  endfunction

  function automatic int sat16(longint value);
    return (value > 65535) ? 65535 : int'(value);
  endfunction

  function automatic longint sat_vel(longint v);
    return (v > 1023) ? 1023 : ((v < -1023) ? -1023 : v);
  endfunction

  function automatic longint clamp(longint v, longint high);
    return (v < 0) ? 0 : ((v > high) ? high : v);
  endfunction

  // Model of the track table
  bit m_valid[MT], m_op[MT];
  longint m_px[MT], m_py[MT], m_vx[MT], m_vy[MT];
  int m_gen[MT], m_age[MT], m_gap[MT];
  int           m_free        [$];
  int           m_hwm = 0;
  logic [127:0] expected      [$];
  logic [127:0] actual        [$];
  int           m_table_drops;

  function automatic int model_alloc();
    int t;
    if (m_free.size() > 0) begin
      t = m_free.pop_back();
      m_gen[t] = (m_gen[t] + 1) % 256;
    end else if (m_hwm < MT) begin
      t = m_hwm;
      m_hwm++;
      m_gen[t] = 0;
    end else begin
      return -1;
    end
    m_valid[t] = 1;
    return t;
  endfunction

  function automatic void model_end(int t, int reason, int frame);
    expected.push_back(make_record(
                       3, reason, frame, m_gen[t], t, int'(m_px[t]), int'(m_py[t]), 0, m_age[t]));
    m_valid[t] = 0;
    m_free.push_back(t);
  endfunction

  // Walk order of a frame: bin rows, bins, then the highest index first
  function automatic void walk_order(int f, int n, ref int order[$]);
    order.delete();
    for (int by = 0; by < (H + 15) / 16; by++) begin
      for (int bx = 0; bx < (W + 15) / 16; bx++) begin
        for (int c = n - 1; c >= 0; c--) begin
          if ((fr_x[f][c] >> 9) == bx && (fr_y[f][c] >> 9) == by) order.push_back(c);
        end
      end
    end
  endfunction

  function automatic logic [127:0] eob_record(int flags, int frame, int detect, int link_drops,
                                              int trk, int nw, int en, int stored);
    return {
      4'd4,
      4'(flags),
      24'(frame),
      16'(detect),
      16'(link_drops),
      16'(trk),
      16'(nw),
      16'(en),
      16'(stored)
    };
  endfunction

  function automatic int detect_of(int f);
    return sat16(fr_fifo_drops[f] + fr_cap_drops[f]);
  endfunction

  // Update pass over frame f, stopping once limit records have left
  bit unreached[MT];

  task automatic model_update(int f, int n, bit have_claims, bit cl_valid[MAXP],
                              int cl_holder[MAXP], int limit, output int n_trk, output int n_new);
    int order[$];
    n_trk = 0;
    n_new = 0;
    for (int t = 0; t < MT; t++) unreached[t] = 0;
    walk_order(f, n, order);
    foreach (order[i]) begin
      int c, flags_c;
      c = order[i];

      // A walk cut by a reopened slot leaves its holders waiting
      if (n_trk + n_new >= limit) begin
        if (have_claims && cl_valid[c]) unreached[cl_holder[c]] = 1;
        continue;
      end
      flags_c = 2 * fr_sat[f][c] + fr_fb[f][c];
      if (have_claims && cl_valid[c]) begin
        int t;
        t = cl_holder[c];
        m_vx[t] = sat_vel(fr_x[f][c] - m_px[t]);
        m_vy[t] = sat_vel(fr_y[f][c] - m_py[t]);
        m_px[t] = fr_x[f][c];
        m_py[t] = fr_y[f][c];
        m_gap[t] = 0;
        m_op[t] = 0;
        m_age[t] = (m_age[t] >= 4095) ? 4095 : m_age[t] + 1;
        expected.push_back(
            make_record(1, flags_c, f, m_gen[t], t, fr_x[f][c], fr_y[f][c], fr_amp[f][c], m_age[t]
            ));
        n_trk++;
      end else begin
        int t;
        t = model_alloc();
        if (t < 0) begin
          m_table_drops++;
        end else begin
          m_px[t]  = fr_x[f][c];
          m_py[t]  = fr_y[f][c];
          m_vx[t]  = 0;
          m_vy[t]  = 0;
          m_op[t]  = 1;
          m_age[t] = 0;
          m_gap[t] = 0;
          expected.push_back(make_record(
                             2, flags_c, f, m_gen[t], t, fr_x[f][c], fr_y[f][c], fr_amp[f][c], 0));
          n_new++;
        end
      end
    end
  endtask

  // Update-only pass of a run's first frame
  task automatic model_first(int f, int flags, int limit);
    int n_trk, n_new, stored;
    bit no_claim [MAXP];
    int no_holder[MAXP];
    stored = (flags[3]) ? 0 : fr_count[f];
    if (!flags[1]) model_update(f, fr_count[f], 0, no_claim, no_holder, limit, n_trk, n_new);
    else {n_trk, n_new} = '0;
    expected.push_back(
        eob_record(
        flags, f, flags[3] ? 0 : detect_of(f), stored - n_trk - n_new, n_trk, n_new, 0, stored));
  endtask

  // Candidate lists of the live tracks at the start of a linking
  int     list_n[MT];
  int     list_p[MT] [4];
  longint list_k[MT] [4];

  task automatic model_lists(int k);
    int fk1, fk2, n1, n2, last;
    link_t link;
    fk1  = k + 1;
    fk2  = k + 2;
    last = run_end(k);
    n1   = seen_count(k, fk1);
    n2   = seen_count(k, fk2);
    link = fr_link[(fk2<last)?fk2 : last];
    for (int t = 0; t < MT; t++) begin
      int p[4];
      longint kk[4];
      list_n[t] = 0;
      if (m_valid[t]) begin
        if (m_op[t]) begin
          one_point_list(fk1, n1, fk2, n2, m_px[t], m_py[t], radius_sq(link.rb), radius_sq(link.r2),
                         int'(link.max_cand), list_n[t], p, kk);
        end else begin
          established_list(fk1, n1, fk2, n2, m_px[t], m_py[t], m_vx[t], m_vy[t], radius_sq(link.r1),
                           radius_sq(link.r2), int'(link.max_cand), list_n[t], p, kk);
        end
        for (int c = 0; c < 4; c++) begin
          list_p[t][c] = p[c];
          list_k[t][c] = kk[c];
        end
        if (debug_k == k) begin
          $display(
              "debug k %0d track %0d op %0d p %0d,%0d v %0d,%0d gap %0d: %0d cands %0d/%0d %0d/%0d %0d/%0d",
              k, t, m_op[t], m_px[t], m_py[t], m_vx[t], m_vy[t], m_gap[t], list_n[t], p[0], kk[0],
              p[1], kk[1], p[2], kk[2]);
        end
      end
    end
  endtask

  // Tracks that coasted at the largest age in the last linking of the model
  int link_coasts_at_max;
  int coasts_at_max = 0;
  int trk_at_max = 0;

  // Tracks that coasted and then ended in a give-up after the coast pass, which a walk cut before
  // its first record would have left live
  int coasted_ends;

  // One linking of the model. A late linking was cut in round cut_round before the first
  // search of kind cut_kind (0 established, 1 one-point) at slot cut_slot or later.
  task automatic model_link(int k, int flags, int cut_round, int cut_kind, int cut_slot,
                            int walk_limit, int give_up);
    int fk1, n1, last, gap_limit;
    bit     cl_valid [MAXP];
    int     cl_holder[MAXP];
    longint cl_key   [MAXP];
    int     st_rank  [  MT];
    bit st_holds[MT], st_pend[MT], st_next[MT];
    int n_trk, n_new, n_end, held, live, unheld, free_slots, ends, forced, stored;
    bit late, empty_k1;
    fk1 = k + 1;
    last = run_end(k);
    empty_k1 = (k == last);
    n1 = seen_count(k, fk1);
    gap_limit = int'(fr_link[(k+2<last)?k+2 : last].gap);
    late = flags[0];
    n_trk = 0;
    n_new = 0;
    n_end = 0;
    stored = flags[3] ? 0 : n1;
    link_coasts_at_max = 0;

    // A skipped linking, or one given up before its coast pass, ends every track late
    if (flags[1] || give_up == 2) begin
      for (int t = 0; t < MT; t++) begin
        if (m_valid[t]) begin
          model_end(t, 2, fk1);
          n_end++;
        end
      end
      expected.push_back(eob_record(
                         flags,
                         fk1,
                         (flags[3] || fk1 >= nframes || fk1 > last) ? 0 : detect_of(
                             fk1
                         ),
                         stored,
                         0,
                         0,
                         n_end,
                         stored
                         ));
      return;
    end

    // Claim rounds, applied in slot order with established tracks first
    for (int i = 0; i < MAXP; i++) cl_valid[i] = 0;
    for (int t = 0; t < MT; t++) begin
      st_rank[t]  = -1;
      st_holds[t] = 0;
      st_pend[t]  = m_valid[t] && !empty_k1;
    end
    for (int round = 1; round <= 3 && round <= cut_round && !empty_k1; round++) begin
      for (int t = 0; t < MT; t++) st_next[t] = 0;
      for (int kind = 0; kind < 2; kind++) begin
        for (int t = 0; t < MT; t++) begin
          if (m_valid[t] && st_pend[t] && int'(m_op[t]) == kind) begin
            int rank;
            if (round == cut_round && (kind > cut_kind || (kind == cut_kind && t >= cut_slot))) begin
              // Never searched before the deadline, so the track stays without an outcome
              st_next[t] = 1;
              continue;
            end
            rank = st_rank[t] + 1;
            st_rank[t] = rank;
            if (rank < list_n[t]) begin
              int pi;
              longint kk;
              pi = list_p[t][rank];
              kk = list_k[t][rank];
              if (!cl_valid[pi] || cl_key[pi] > kk || (cl_key[pi] == kk && cl_holder[pi] > t)) begin
                if (cl_valid[pi]) begin
                  st_holds[cl_holder[pi]] = 0;
                  st_next[cl_holder[pi]]  = (round < 3);
                end
                cl_valid[pi]  = 1;
                cl_holder[pi] = t;
                cl_key[pi]    = kk;
                st_holds[t]   = 1;
              end else begin
                st_next[t] = (round < 3);
              end
            end
          end
        end
      end
      for (int t = 0; t < MT; t++) st_pend[t] = st_next[t];
    end
    if (cut_round > 3) begin
      for (int t = 0; t < MT; t++) st_pend[t] = 0;
    end

    // Count what the coast pass ends, then end just enough coasting tracks
    held = 0;
    live = 0;
    ends = 0;
    for (int i = 0; i < MAXP; i++) held += int'(cl_valid[i]);
    for (int t = 0; t < MT; t++) begin
      if (m_valid[t]) begin
        live++;
        if (!st_holds[t] && ((late && st_pend[t]) || m_op[t] || m_gap[t] >= gap_limit)) ends++;
      end
    end
    unheld = n1 - held;
    free_slots = MT - live;
    forced = (unheld > free_slots + ends) ? unheld - free_slots - ends : 0;
    for (int t = 0; t < MT; t++) begin
      if (m_valid[t] && !st_holds[t]) begin
        if (late && st_pend[t]) begin
          model_end(t, 2, fk1);
          n_end++;
        end else if (m_op[t] || m_gap[t] >= gap_limit || forced > 0) begin
          if (!(m_op[t] || m_gap[t] >= gap_limit)) forced--;
          model_end(t, 1, fk1);
          n_end++;
        end else begin
          m_px[t]  = clamp(m_px[t] + m_vx[t], 32 * (W - 1));
          m_py[t]  = clamp(m_py[t] + m_vy[t], 32 * (H - 1));
          m_gap[t] = m_gap[t] + 1;
          link_coasts_at_max += int'(m_age[t] >= 4095);
          m_age[t] = (m_age[t] >= 4095) ? 4095 : m_age[t] + 1;
        end
      end
    end

    // Update pass, or END stop for every track after the last linking of a run. A linking
    // given up before its walk ends every track left late instead.
    coasted_ends = 0;
    if (give_up == 1) begin
      for (int t = 0; t < MT; t++) begin
        if (m_valid[t]) begin
          coasted_ends += int'(!st_holds[t]);
          model_end(t, 2, fk1);
          n_end++;
        end
      end
    end else if (!empty_k1) begin
      model_update(fk1, n1, 1, cl_valid, cl_holder, walk_limit, n_trk, n_new);
      for (int t = 0; t < MT; t++) begin
        if (unreached[t] && m_valid[t]) begin
          model_end(t, 2, fk1);
          n_end++;
        end
      end
    end else begin
      for (int t = 0; t < MT; t++) begin
        if (m_valid[t]) begin
          model_end(t, 3, fk1);
          n_end++;
        end
      end
    end
    expected.push_back(eob_record(
                       flags,
                       fk1,
                       (fk1 >= nframes || fk1 > last) ? 0 : detect_of(
                           fk1
                       ),
                       stored - n_trk - n_new,
                       n_trk,
                       n_new,
                       n_end,
                       stored
                       ));
  endtask

  // Save and restore the model around a linking that may have been cut short
  bit save_valid[MT], save_op[MT];
  longint save_px[MT], save_py[MT], save_vx[MT], save_vy[MT];
  int save_gen[MT], save_age[MT], save_gap[MT];
  int save_free[$];
  int save_hwm, save_drops;

  task automatic model_save();
    save_valid = m_valid;
    save_op = m_op;
    save_px = m_px;
    save_py = m_py;
    save_vx = m_vx;
    save_vy = m_vy;
    save_gen = m_gen;
    save_age = m_age;
    save_gap = m_gap;
    save_free = m_free;
    save_hwm = m_hwm;
    save_drops = m_table_drops;
  endtask

  task automatic model_restore();
    m_valid = save_valid;
    m_op = save_op;
    m_px = save_px;
    m_py = save_py;
    m_vx = save_vx;
    m_vy = save_vy;
    m_gen = save_gen;
    m_age = save_age;
    m_gap = save_gap;
    m_free = save_free;
    m_hwm = save_hwm;
    m_table_drops = save_drops;
    expected.delete();
  endtask

  function automatic bit batch_matches();
    if (expected.size() != actual.size()) return 0;
    foreach (actual[i]) begin
      if (expected[i] !== actual[i]) return 0;
    end
    return 1;
  endfunction

  // Batches in the order they must arrive: the first frame of each run, then its linkings
  int due_first[$];
  int due_k[$];
  int late_cuts = 0;
  int late_mid_round = 0;
  int given_up = 0;
  int given_up_before = 0;
  int given_up_after = 0;
  int given_up_coasted = 0;
  int linking_walk_cuts = 0;
  int walk_cuts = 0;
  int lost_batches = 0;
  int first_batches = 0;
  int first_skipped = 0;
  int forced_seen = 0;

  task automatic plan_batches();
    int f0;
    due_first.delete();
    due_k.delete();
    f0 = 0;
    while (f0 < nframes) begin
      int last, top;
      last = run_end(f0);
      due_first.push_back(1);
      due_k.push_back(f0);
      top = (last < nframes) ? last : nframes - 3;
      for (int k = f0; k <= top; k++) begin
        due_first.push_back(0);
        due_k.push_back(k);
      end
      if (last >= nframes) break;
      f0 = last + 1;
    end
  endtask

  // Check a received batch against the model, finding where a late linking was cut
  link_perf_t perf_queue[$];
  int perf_checked = 0;

  task automatic check_batch(bit is_first, int k, int flags);
    int walk_records, live_at_start, give_up;
    bit found;
    give_up = (!is_first && k < NF) ? giveup_engaged[k] : 0;
    walk_records = 0;
    foreach (actual[i]) begin
      if (actual[i][127:124] == 4'd1 || actual[i][127:124] == 4'd2) walk_records++;
    end
    live_at_start = 0;
    for (int t = 0; t < MT; t++) live_at_start += int'(m_valid[t]);
    if (perf_queue.size() == 0) begin
      fail($sformatf("batch of frame %0d arrived without its linking time", k));
    end else begin
      link_perf_t perf;
      perf = perf_queue.pop_front();
      $display(
          "linking time of frame %0d: %0d cycles, rounds %0d, coast %0d, update %0d, %0d tracks",
          is_first ? k : k + 1, perf.cycles, perf.search, perf.coast, perf.update, perf.tracks);
      if (int'(perf.tracks) != live_at_start) begin
        fail($sformatf(
             "linking started with %0d tracks, the model had %0d", perf.tracks, live_at_start));
      end
      if (is_first && (perf.search != 0 || perf.coast != 0)) begin
        fail("first-frame pass reports claim or coast cycles");
      end
      perf_checked++;
    end
    model_save();
    expected.delete();
    if (is_first) begin
      model_first(k, flags, flags[0] ? walk_records : MAXP);
      found = batch_matches();
      if (found && flags[0]) walk_cuts++;
    end else if (give_up != 0) begin
      // The reopen came before the update pass, so only a given-up linking matches
      model_lists(k);
      for (int r = 1; r <= 4 && !found; r++) begin
        for (int kind = 0; kind < 2 && !found; kind++) begin
          for (int c = 0; c <= MT && !found; c++) begin
            model_restore();
            model_link(k, flags, r, kind, c, 0, give_up);
            found = batch_matches();
            if (r == 4 || give_up == GIVE_UP_BEFORE_COAST) c = MT;
          end
        end
      end
      if (flags != 1) begin
        fail($sformatf(
             "given-up batch of frame %0d has flags %0d, not the late bit alone", k + 1, flags));
      end
      if (found && give_up == GIVE_UP_BEFORE_COAST) given_up_before++;
      if (found && give_up == GIVE_UP_AFTER_COAST) begin
        given_up_after++;
        given_up_coasted += coasted_ends;
      end
    end else begin
      model_lists(k);
      model_link(k, flags, 4, 0, 0, flags[0] ? walk_records : MAXP, 0);
      found = batch_matches();
      if (found) coasts_at_max += link_coasts_at_max;
      for (int r = 1; r <= 3 && !found && flags[0]; r++) begin
        for (int kind = 0; kind < 2 && !found; kind++) begin
          for (int c = 0; c <= MT && !found; c++) begin
            model_restore();
            model_link(k, flags, r, kind, c, walk_records, 0);
            found = batch_matches();
            if (found && (r > 1 || kind > 0 || c > 0)) late_mid_round++;
          end
        end
      end
      if (found && flags[0]) late_cuts++;
      if (found && flags[0]) begin
        bit after_walk;
        after_walk = 0;
        foreach (actual[i]) begin
          if (actual[i][127:124] inside {4'd1, 4'd2}) after_walk = 1;
          if (after_walk && actual[i][127:124] == 4'd3 && actual[i][123:120] == 4'd2) begin
            linking_walk_cuts++;
            break;
          end
        end
      end

      // A slot reopened before the walk gives the linking up, before or after its coast pass
      for (int g = 1; g <= 2 && !found && flags[0] && walk_records == 0; g++) begin
        for (int r = 1; r <= 4 && !found; r++) begin
          for (int kind = 0; kind < 2 && !found; kind++) begin
            for (int c = 0; c <= MT && !found; c++) begin
              model_restore();
              model_link(k, flags, r, kind, c, 0, g);
              found = batch_matches();
              if (r == 4) c = MT;
            end
          end
        end
        if (found) given_up++;
      end
    end
    if (!found) begin
      model_restore();
      if (is_first) model_first(k, flags, MAXP);
      else if (give_up != 0) model_link(k, flags, 4, 0, 0, 0, give_up);
      else model_link(k, flags, 4, 0, 0, MAXP, 0);
      fail($sformatf(
           "%s batch of frame %0d differs from the model, %0d records against %0d",
           is_first ? "first-frame" : ((give_up != 0) ? "given-up" : "linking"),
           is_first ? k : k + 1,
           actual.size(),
           expected.size()
           ));
      for (int i = 0; i < actual.size() || i < expected.size(); i++) begin
        $display("  %3d  got %h  want %h", i, (i < actual.size()) ? actual[i] : 'x,
                 (i < expected.size()) ? expected[i] : 'x);
      end
    end
  endtask

  // Store stand-in: descriptors, closes and the read port
  typedef struct {
    int op;
    int frame;
    int addr;
    int due;
    int slot;
    bit blank;
  } store_read_t;

  int          slot_frame           [ SLOTS];
  int          closed_frames = 0;
  int          close_timer = 0;
  bit          link_done            [NF + 4];
  store_read_t store_flight         [     $];
  int          stop_timer = 0;
  int          stop_waiting = -1;
  int          empty_stop_timer = 0;
  int          stops_sent = 0;
  int          empty_stops_sent = 0;
  bit          req_held = 0;
  ps_req_t     req_last;
  bit          slot_was_closed      [ SLOTS];
  int          blank_reads = 0;
  int          reopened_reads = 0;
  int          reset_edges = 0;

  // Answer from the frame the slot held when the read was accepted
  function automatic ps_rsp_t store_read(int op, int f, int addr);
    ps_rsp_t rsp;
    int bx, by, best, nxt;
    rsp = ps_rsp_t'({$bits(ps_rsp_t) {1'b1}});
    if (op == PS_HEAD) begin
      bx   = addr & 127;
      by   = addr >> 7;
      best = -1;
      if (bx < (W + 15) / 16 && by < (H + 15) / 16) begin
        for (int i = 0; i < fr_count[f]; i++) begin
          if ((fr_x[f][i] >> 9) == bx && (fr_y[f][i] >> 9) == by) best = i;
        end
      end
      rsp.head.nonempty = best >= 0;
      if (best >= 0) rsp.head.index = PART_W'(best);
    end else begin
      if (addr >= fr_count[f]) begin
        fail($sformatf("record read of index %0d beyond count %0d", addr, fr_count[f]));
      end else begin
        nxt = addr;
        for (int i = 0; i < addr; i++) begin
          if ((fr_x[f][i] >> 9) == (fr_x[f][addr] >> 9) && (fr_y[f][i] >> 9) == (fr_y[f][addr] >> 9))
            nxt = i;
        end
        rsp.rec.xoff = 9'(fr_x[f][addr]);
        rsp.rec.yoff = 9'(fr_y[f][addr]);
        rsp.rec.amp = 10'(fr_amp[f][addr]);
        rsp.rec.sat = fr_sat[f][addr];
        rsp.rec.fallback = fr_fb[f][addr];
        rsp.rec.next = PART_W'(nxt);
      end
    end
    return rsp;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_valid  <= 1'b0;
      ps_req_ready <= 1'b0;
      ps_rsp_valid <= 1'b0;
      stop_valid   <= 1'b0;
      stop_frame   <= '0;
      stop_empty   <= 1'b0;
      store_flight.delete();
      req_held = 0;
      for (int s = 0; s < SLOTS; s++) slot_was_closed[s] = 0;
      stop_waiting = -1;
      empty_stop_timer = (stop_mode != 0) ? rand_range(1, 20) : 0;
      for (int s = 0; s < SLOTS; s++) begin
        desc[s] <= '0;
        slot_frame[s] = 0;
      end
      desc[0].state  <= SLOT_FILLING;
      desc[0].width  <= DIM_W'(W);
      desc[0].height <= DIM_W'(H);
      desc[0].link   <= fr_link[0];
      close_timer   = first_close;
      closed_frames = 0;
    end else begin
      cycle++;

      // Answer each read PS_READ_LATENCY cycles after acceptance, in order
      // Blank every read whose slot is reopened before its answer, which is more than the
      // store does, so that any answer used after a reopen shows in the records
      foreach (store_flight[i]) begin
        if (desc[store_flight[i].slot].state != SLOT_CLOSED) store_flight[i].blank = 1;
      end
      ps_rsp_valid <= 1'b0;
      if (store_flight.size() > 0 && store_flight[0].due <= cycle + 1) begin
        store_read_t r;
        r = store_flight.pop_front();
        ps_rsp_valid <= 1'b1;
        if (r.blank) begin
          ps_rsp <= '0;
          blank_reads++;
        end else begin
          ps_rsp <= store_read(r.op, r.frame, r.addr);
        end
      end

      // Check the request handshake, and that no new read follows a reopen of its slot
      if (req_held && (!ps_req_valid || ps_req !== req_last)) begin
        fail("store request withdrawn or changed before it was taken");
      end
      if (ps_req_valid && !req_held && !slot_was_closed[ps_req.slot]) begin
        fail($sformatf("store read of slot %0d issued after the slot was reopened", ps_req.slot));
      end
      req_held = ps_req_valid && !ps_req_ready;
      req_last = ps_req;
      for (int s = 0; s < SLOTS; s++) slot_was_closed[s] = desc[s].state == SLOT_CLOSED;

      if (ps_req_valid && ps_req_ready) begin
        store_read_t r;
        if (ctx.empty_k1 && ps_req.slot == ctx.slot_k1) begin
          fail($sformatf("store read of slot %0d, which holds no frame of this run", ps_req.slot));
        end
        r.op = int'(ps_req.op);
        r.frame = slot_frame[ps_req.slot];
        r.addr = int'(ps_req.addr);
        r.due = cycle + int'(PS_READ_LATENCY);

        // Hold some answers back, as the store does when reads meet on one RAM. A separate
        // generator keeps the other draws of a seed unchanged.
        wait_state = wait_state ^ (wait_state << 13);
        wait_state = wait_state ^ (wait_state >> 17);
        wait_state = wait_state ^ (wait_state << 5);
        if (int'(wait_state % 100) < store_wait_pct) r.due += 1 + int'((wait_state >> 8) % 8);
        r.slot  = int'(ps_req.slot);
        r.blank = desc[ps_req.slot].state != SLOT_CLOSED;
        reopened_reads += int'(r.blank);
        store_flight.push_back(r);
      end
      ps_req_ready <= chance(store_ready_pct);

      // Send the stop of a run after the close of its last frame
      stop_valid   <= 1'b0;
      stop_empty   <= 1'b0;
      if (stop_waiting >= 0) begin
        if (stop_timer > 0) begin
          stop_timer--;
        end else begin
          stop_valid <= 1'b1;
          stop_frame <= FRAME_W'(stop_waiting);
          stops_sent++;
          stop_waiting = -1;
          if (stop_mode == 2) close_timer = rand_range(0, 3);
          if (chance(50)) empty_stop_timer = rand_range(1, 30);
        end
      end else if (empty_stop_timer > 0) begin
        // A run that stored no frame ends with an empty stop, which changes nothing
        empty_stop_timer--;
        if (empty_stop_timer == 0) begin
          stop_valid <= 1'b1;
          stop_empty <= 1'b1;
          stop_frame <= FRAME_W'(rand32());
          empty_stops_sent++;
        end
      end

      // Close frames, in normal mode only once linking f-3 has ended
      close_valid <= 1'b0;
      if (close_timer > 0) close_timer--;
      if (closed_frames < nframes && close_timer == 0 && stop_waiting < 0 &&
          (deadline_mode || closed_frames < 3 || link_done[closed_frames-3])) begin
        int f, s;
        f = closed_frames;
        s = f % SLOTS;
        desc[s].state <= SLOT_CLOSED;
        desc[s].count <= COUNT_W'(fr_count[f]);
        desc[s].fifo_drops <= DROP_W'(fr_fifo_drops[f]);
        desc[s].cap_drops <= DROP_W'(fr_cap_drops[f]);
        close_valid <= 1'b1;
        close_slot <= SLOT_W'(s);
        closed_frames++;
        close_timer = deadline_mode ? close_period : rand_range(0, (age_mode != 0) ? 20 : 300);
        if (stop_after[f]) begin
          stop_waiting = f;
          stop_timer   = (stop_mode == 2) ? 0 : rand_range(0, 400);
        end

        // Reopen the next slot for the following frame
        if (f + 1 < nframes) begin
          int s1;
          s1 = (f + 1) % SLOTS;
          desc[s1].state  <= SLOT_FILLING;
          desc[s1].frame  <= FRAME_W'(f + 1);
          desc[s1].width  <= DIM_W'(W);
          desc[s1].height <= DIM_W'(H);
          desc[s1].count  <= '0;
          desc[s1].link   <= fr_link[f+1];
          slot_frame[s1] = f + 1;
        end
      end
    end
  end

  // Assign stand-in: claim table, round state and look-ups
  bit     as_valid [MAXP];
  int     as_holder[MAXP];
  longint as_key   [MAXP];
  int     as_rank  [  MT];
  bit as_holds[MT], as_pend2[MT], as_pend3[MT];
  int clear_timer = 0;
  typedef struct {
    lookup_req_t req;
    int          due;
  } lookup_flight_t;
  lookup_flight_t lookup_flight[$];

  task automatic apply_claim(claim_t c);
    int t, p, r;
    t = int'(c.track);
    r = int'(c.round);
    as_rank[t] = int'(c.rank);
    if (!c.has_cand) begin
      as_holds[t] = 0;
      as_pend2[t] = 0;
      as_pend3[t] = 0;
    end else begin
      p = int'(c.particle);
      if (!as_valid[p] || as_key[p] > longint'(c.key) ||
          (as_key[p] == longint'(c.key) && as_holder[p] > t)) begin
        if (as_valid[p]) begin
          as_holds[as_holder[p]] = 0;
          as_pend2[as_holder[p]] = (r == 1);
          as_pend3[as_holder[p]] = (r == 2);
        end
        as_valid[p] = 1;
        as_holder[p] = t;
        as_key[p] = longint'(c.key);
        as_holds[t] = 1;
        as_pend2[t] = 0;
        as_pend3[t] = 0;
      end else begin
        as_holds[t] = 0;
        as_pend2[t] = (r == 1);
        as_pend3[t] = (r == 2);
      end
    end
  endtask

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_done <= 1'b1;
      lookup_ready <= 1'b0;
      lookup_rsp_valid <= 1'b0;
      held_count <= '0;
      lookup_flight.delete();
      clear_timer = 0;
    end else begin
      int held;
      if (clear_valid) begin
        clear_timer = int'(clear_count) / 4 + 2;
        clear_done <= 1'b0;
      end else if (clear_timer > 0 && !withheld(WITHHOLD_CLEAR)) begin
        clear_timer--;
        if (clear_timer == 0) begin
          for (int i = 0; i < MAXP; i++) as_valid[i] = 0;
          clear_done <= 1'b1;
        end
      end

      // Answer look-ups LOOKUP_LATENCY cycles after acceptance
      lookup_rsp_valid <= 1'b0;
      if (lookup_flight.size() > 0 && lookup_flight[0].due <= cycle + 1) begin
        lookup_rsp_t rsp;
        lookup_flight_t l;
        int i;
        l   = lookup_flight.pop_front();
        rsp = lookup_rsp_t'({$bits(lookup_rsp_t) {1'b1}});
        i   = int'(l.req.index);
        if (debug_k == int'(ctx.frame_k)) begin
          $display("debug cycle %0d lookup kind %0d index %0d holds %0d pend %0d%0d", cycle,
                   l.req.kind, i, as_holds[i], as_pend2[i], as_pend3[i]);
        end
        if (l.req.kind == LOOKUP_STATE) begin
          if (i >= MT) fail("state look-up beyond the track table");
          else begin
            rsp.state.rank  = RANK_W'(as_rank[i]);
            rsp.state.holds = as_holds[i];
            rsp.state.pend2 = as_pend2[i];
            rsp.state.pend3 = as_pend3[i];
          end
        end else begin
          if (i >= MAXP) fail("holder look-up beyond the frame");
          else begin
            rsp.claim.valid  = as_valid[i];
            rsp.claim.holder = TRK_W'(as_holder[i]);
            rsp.claim.key    = key_t'(KEY_W'(as_key[i]));
          end
        end
        lookup_rsp_valid <= 1'b1;
        lookup_rsp <= rsp;
      end
      if (lookup_valid && lookup_ready) begin
        lookup_flight_t l;
        l.req = lookup;
        l.due = cycle + int'(LOOKUP_LATENCY);
        lookup_flight.push_back(l);
      end
      lookup_ready <= chance(80) && !lookups_withheld();
      held = 0;
      for (int i = 0; i < MAXP; i++) held += int'(as_valid[i]);
      held_count <= COUNT_W'(held);
    end
  end

  // Search stand-in: jobs finish out of order after random delays
  typedef struct {
    job_t job;
    int   due;
  } pending_t;

  pending_t pending[$];
  int jobs_established = 0;
  int jobs_one_point = 0;
  int idle_lag = 0;
  int idle_run = 0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_ready <= 1'b0;
      claim_applied <= 1'b0;
      search_idle <= 1'b1;
      idle_run = 0;
      pending.delete();
    end else begin
      claim_applied <= 1'b0;
      if (search_abort) begin
        pending.delete();
      end else begin
        if (job_valid && job_ready) begin
          pending_t p;
          p.job = job;
          p.due = cycle + rand_range(3, 40);
          pending.push_back(p);
          if (job.kind == JOB_ONE_POINT) jobs_one_point++;
          else jobs_established++;
        end

        // Finish at most one due job per cycle, unless the give-up case holds the rest back
        for (int i = 0; i < pending.size(); i++) begin
          if (pending[i].due <= cycle && !searches_withheld()) begin
            job_t   j;
            claim_t c;
            int n, p[4], f1, f2, n1, n2;
            longint kk[4];
            j = pending[i].job;
            if (int'(ctx.frame_k) < NF) giveup_finished[ctx.frame_k]++;
            pending.delete(i);
            if (ctx.empty_k1) fail("search job for an empty frame k+1");
            f1 = slot_frame[ctx.slot_k1];
            f2 = slot_frame[ctx.slot_k2];
            n1 = ctx.empty_k1 ? 0 : fr_count[f1];
            n2 = ctx.empty_k2 ? 0 : fr_count[f2];
            if (j.kind == JOB_ONE_POINT) begin
              if (j.vx != 0 || j.vy != 0) fail("one-point job with a velocity");
              one_point_list(f1, n1, f2, n2, longint'(j.px), longint'(j.py), longint'(ctx.rb_sq),
                             longint'(ctx.r2_sq), int'(ctx.max_cand), n, p, kk);
            end else begin
              established_list(f1, n1, f2, n2, longint'(j.px), longint'(j.py), longint'(j.vx),
                               longint'(j.vy), longint'(ctx.r1_sq), longint'(ctx.r2_sq),
                               int'(ctx.max_cand), n, p, kk);
            end
            c = '0;
            c.track = j.track;
            c.round = j.round;
            c.rank = j.rank;
            c.has_cand = int'(j.rank) < n;
            if (c.has_cand) begin
              c.particle = PART_W'(p[j.rank]);
              c.key = key_t'(KEY_W'(kk[j.rank]));
            end
            if (debug_k == int'(ctx.frame_k)) begin
              $display(
                  "debug cycle %0d claim track %0d round %0d rank %0d has %0d part %0d key %0d",
                  cycle, c.track, c.round, c.rank, c.has_cand, c.particle, c.key);
            end
            apply_claim(c);
            claim_applied <= 1'b1;
            break;
          end
        end
      end
      job_ready <= chance(85) && pending.size() < 8;

      // Raise idle only after idle_lag cycles without work, as a search with registered idle might
      if (pending.size() == 0 && !(job_valid && job_ready)) idle_run++;
      else idle_run = 0;
      search_idle <= idle_run > idle_lag;
    end
  end

  // Note whether the reopen of frame k+1 caught linking k waiting on a withheld stand-in, and
  // release the stand-in a little later
  always @(posedge i_clk) begin
    if (i_rst_n && giveup_mode != 0) begin
      if (close_valid) begin
        int k, state;
        k = slot_frame[close_slot] - 4;
        state = int'(dut.u_seq.state_r);
        if (k >= 0 && k + 5 < nframes && giveup_plan[k] != 0 && !giveup_released[k]) begin
          if (state != SEQ_IDLE && int'(ctx.frame_k) == k) begin
            case (giveup_plan[k])
              WITHHOLD_SEARCH: if (pending.size() > 0) giveup_engaged[k] = GIVE_UP_BEFORE_COAST;
              WITHHOLD_CLEAR: if (clear_timer > 0) giveup_engaged[k] = GIVE_UP_BEFORE_COAST;
              WITHHOLD_ROUND_LOOKUP:
              if (lookup_valid && state inside {SEQ_ROUND, SEQ_DRAIN})
                giveup_engaged[k] = GIVE_UP_BEFORE_COAST;
              default:
              if (lookup_valid && state == SEQ_COAST) giveup_engaged[k] = GIVE_UP_AFTER_COAST;
            endcase
          end
          giveup_release_at[k] = cycle + ((giveup_engaged[k] != 0) ? rand_range(2, 30) : 0);
          if (giveup_engaged[k] != 0) begin
            $display("give-up: frame %0d reopened while linking %0d waits in state %0d, plan %0d",
                     k + 1, k, state, giveup_plan[k]);
          end
        end
      end
      for (int k = 0; k < nframes; k++) begin
        if (!giveup_released[k] && giveup_release_at[k] >= 0 && cycle >= giveup_release_at[k])
          giveup_released[k] = 1;
      end
    end
  end

  // Host sink with back-pressure
  logic [63:0] first_beat;
  bit          have_first = 0;
  int          got_batches = 0;
  int n_trk = 0, n_new = 0, n_end = 0, n_late = 0, n_eob_late = 0, n_stop = 0, n_skipped = 0;
  int n_link_drops = 0, n_late_drops = 0;
  int batch_trk = 0, batch_new = 0, batch_end = 0;
  int            batch_phase = 0;
  bit   [MT-1:0] live_ids_valid;
  int            live_ids        [MT];
  bit            prev_valid = 0;
  logic [  64:0] prev_beat;
  int stat_born = 0, stat_ended = 0, stat_late = 0, stat_link = 0, stat_drop_late = 0;
  int stat_table = 0, stat_batches = 0, stat_lost = 0;
  int run_cycles = 0, run_search = 0, run_coast = 0, run_update = 0;
  int eob_cycles = 0, eob_search = 0, eob_coast = 0, eob_update = 0;
  bit eob_pushed = 0;

  // Check the ID bookkeeping of one record
  task automatic check_ids(int kind, int id);
    int slot;
    slot = id & 8191;
    if (slot >= MT) begin
      fail($sformatf("track slot %0d outside the table", slot));
      return;
    end
    if (kind == 2) begin
      if (live_ids_valid[slot]) fail($sformatf("NEW on live slot %0d", slot));
      live_ids_valid[slot] = 1;
      live_ids[slot] = id;
    end else if (kind == 1 || kind == 3) begin
      if (!live_ids_valid[slot] || live_ids[slot] != id) begin
        fail($sformatf("record type %0d for ID %0h that is not live", kind, id));
      end
      if (kind == 3) live_ids_valid[slot] = 0;
    end
  endtask

  task automatic take_record(logic [127:0] record);
    int kind, flags, frame, id;
    kind  = int'(record[127:124]);
    flags = int'(record[123:120]);
    frame = int'(record[119:96]);
    id    = int'(record[95:64]);

    // Order inside a batch: END lost and late, TRK and NEW, END late of a cut walk, END stop, EOB
    case (kind)
      3: begin
        if (flags == 1 && batch_phase > 0) fail("END lost after the walk records");
        if (flags == 2 && batch_phase > 2) fail("END late after an END stop");
        if (flags == 2 && batch_phase > 0) batch_phase = 2;
        if (flags == 3) batch_phase = 3;
        if (flags == 3) n_stop++;
        if (flags == 2) n_late++;
        n_end++;
        batch_end++;
      end
      1, 2: begin
        if (batch_phase > 1) fail("walk record after the END records of the walk");
        if (kind == 1 && record[15:0] == 16'd4095) trk_at_max++;
        batch_phase = 1;
        if (kind == 1) begin
          n_trk++;
          batch_trk++;
        end else begin
          n_new++;
          batch_new++;
        end
      end
      4: ;
      default: fail($sformatf("unknown record type %0d", kind));
    endcase
    if (kind != 4) check_ids(kind, id);

    actual.push_back(record);

    // Check the batch at its EOB
    if (kind == 4) begin
      int trk, nw, en, stored, link_drops, k;
      bit is_first;
      trk = int'(record[63:48]);
      nw = int'(record[47:32]);
      en = int'(record[31:16]);
      stored = int'(record[15:0]);
      link_drops = int'(record[79:64]);
      if (trk != batch_trk || nw != batch_new || en != batch_end) begin
        fail($sformatf(
             "EOB counts %0d %0d %0d, batch had %0d %0d %0d",
             trk,
             nw,
             en,
             batch_trk,
             batch_new,
             batch_end
             ));
      end
      if (stored != trk + nw + link_drops) begin
        fail($sformatf(
             "frame %0d: %0d stored, %0d TRK + %0d NEW + %0d link drops",
             frame,
             stored,
             trk,
             nw,
             link_drops
             ));
      end
      if (due_k.size() == 0) begin
        fail($sformatf("batch of frame %0d was not due", frame));
      end else begin
        is_first = due_first.pop_front();
        k = due_k.pop_front();
        if (frame != (is_first ? k : k + 1)) begin
          fail($sformatf(
               "batch of frame %0d arrived where frame %0d was due", frame, is_first ? k : k + 1));
        end
        if (!is_first && flags[2] != (k == run_end(k)))
          fail($sformatf("batch of frame %0d stop flag %0d", frame, flags[2]));
        if (is_first && flags[2]) fail("first-frame batch with the stop bit");
        if (deadline_mode == 0 && flags[1:0] != 0) fail("late batch in normal mode");
        if (flags[1] && !flags[0])
          fail($sformatf("batch of frame %0d skipped but not late", frame));
        if (flags[3] && (stored != 0 || record[95:80] != 0))
          fail("counts-lost batch reports counts");
        if (is_first && batch_end != 0) fail("first-frame batch ends tracks");
        if (is_first) first_batches++;
        if (is_first && flags[1]) first_skipped++;
        n_link_drops += link_drops;
        if (flags[0]) n_eob_late++;
        if (flags[1]) n_skipped++;
        if (flags[3]) lost_batches++;
        check_batch(is_first, k, flags);
        if (!is_first) link_done[k] = 1;
        $display("batch of frame %0d%s: TRK %0d NEW %0d END %0d link drops %0d flags %0d", frame,
                 is_first ? " (first)" : "", trk, nw, en, link_drops, flags);
      end
      actual.delete();
      got_batches++;
      batch_trk   = 0;
      batch_new   = 0;
      batch_end   = 0;
      batch_phase = 0;
    end
  endtask

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (reset_edges > 0 && (rec_tvalid || ps_req_valid)) begin
        fail($sformatf(
             "port active in reset: rec_tvalid %0d ps_req_valid %0d", rec_tvalid, ps_req_valid));
      end
      reset_edges++;
      rec_tready <= 1'b0;
      prev_valid = 0;
      have_first = 0;
      run_cycles = 0;
      eob_pushed = 0;
    end else begin
      int state;
      reset_edges = 0;

      // Beats must hold under back-pressure
      if (prev_valid && !rec_tvalid) fail("record valid dropped before it was taken");
      if (prev_valid && {rec_tlast, rec_tdata} !== prev_beat)
        fail("record beat changed while held");
      prev_valid = rec_tvalid && !rec_tready;
      prev_beat  = {rec_tlast, rec_tdata};
      if (rec_tvalid && rec_tready) begin
        if (!have_first) begin
          if (rec_tlast) fail("tlast on the first beat of a record");
          first_beat = rec_tdata;
          have_first = 1;
        end else begin
          if (!rec_tlast) fail("second beat without tlast");
          take_record({first_beat, rec_tdata});
          have_first = 0;
        end
      end

      // Hold the host off while several frames close, once two batches have arrived
      if (stall_frames > 0 && stall_left < 0 && got_batches >= 2) begin
        stall_left  = stall_frames;
        stall_until = closed_frames + stall_frames;
        if (stall_from_halt) begin
          $display("host stall from cycle %0d until %0d frames close with no EOB pushed", cycle,
                   stall_frames);
        end else begin
          $display("host stall from cycle %0d until frame %0d closes", cycle, stall_until - 1);
        end
      end

      // Count the stall again from every EOB that enters the output FIFO, so that linking is
      // held for the whole stall however many linkings it takes to fill the FIFO
      if (stall_from_halt && stall_left > 0 && stat.batch_done) begin
        stall_until = closed_frames + stall_frames;
      end
      if (stall_left > 0 && (closed_frames >= stall_until || closed_frames >= nframes)) begin
        stall_left = 0;
        $display("host stall ends at cycle %0d after frame %0d closed", cycle, closed_frames - 1);
      end
      rec_tready <= (stall_left <= 0) && chance(host_ready_pct);

      // Note how far behind the latest close each linking starts
      if (dut.u_seq.state_r == 0 && dut.u_seq.may_start && int'(dut.u_seq.distance) > max_behind)
        max_behind = int'(dut.u_seq.distance);

      // Count the event pulses
      stat_born += int'(stat.born);
      stat_ended += int'(stat.ended);
      stat_late += int'(stat.late);
      stat_link += int'(stat.drop_unlinked);
      stat_drop_late += int'(stat.drop_late);
      stat_table += int'(stat.drop_table);
      stat_batches += int'(stat.batch_done);
      stat_lost += int'(stat.acct_lost);
      if (dut.u_sweep.scan_pop && dut.u_sweep.force_end) forced_seen++;

      // Time each linking by its phases and compare at its EOB
      state = int'(dut.u_seq.state_r);
      // The figures follow the EOB push by one cycle and cover the linking up to that push
      if (link_perf_valid != eob_pushed) begin
        fail(
            $sformatf(
            "linking figures valid %0d one cycle after an EOB push %0d", link_perf_valid, eob_pushed
            ));
      end
      if (link_perf_valid) begin
        perf_queue.push_back(link_perf);
        if (int'(link_perf.cycles) != eob_cycles) begin
          fail($sformatf("linking took %0d cycles, reported %0d", eob_cycles, link_perf.cycles));
        end
        if (int'(link_perf.search) != eob_search || int'(link_perf.coast) != eob_coast ||
            int'(link_perf.update) != eob_update) begin
          fail($sformatf(
               "phase cycles %0d %0d %0d, reported %0d %0d %0d",
               eob_search,
               eob_coast,
               eob_update,
               link_perf.search,
               link_perf.coast,
               link_perf.update
               ));
        end
      end
      eob_pushed = dut.u_seq.o_eob_push;
      if (eob_pushed) begin
        {eob_cycles, eob_search, eob_coast, eob_update} = {
          run_cycles, run_search, run_coast, run_update
        };
      end
      if (state == SEQ_IDLE) begin
        if (dut.u_seq.may_first || dut.u_seq.may_start) begin
          {run_cycles, run_search, run_coast, run_update} = '0;
          run_cycles = 1;
        end
      end else if (state != SEQ_FINISH) begin
        run_cycles++;
        if (state inside {SEQ_CLEAR, SEQ_CLEAR_WAIT, SEQ_ROUND}) run_search++;
        if (state == SEQ_COAST) run_coast++;
        if (state inside {SEQ_FIRST, SEQ_WALK}) run_update++;
      end
    end
  end

  // Start the model and the checks afresh
  task automatic prepare_pass();
    for (int f = 0; f < NF + 4; f++) link_done[f] = 0;
    for (int t = 0; t < MT; t++) begin
      m_valid[t] = 0;
      m_gen[t]   = 0;
    end
    m_free.delete();
    m_hwm = 0;
    m_table_drops = 0;
    expected.delete();
    actual.delete();
    live_ids_valid = '0;
    got_batches = 0;
    {n_trk, n_new, n_end, n_late, n_eob_late, n_stop, n_skipped} = '0;
    {n_link_drops, n_late_drops, lost_batches, first_batches, first_skipped} = '0;
    {batch_trk, batch_new, batch_end, batch_phase} = '0;
    {stat_born, stat_ended, stat_late, stat_link, stat_drop_late, stat_table} = '0;
    {stat_batches, stat_lost} = '0;
    perf_queue.delete();
    perf_checked = 0;
    for (int k = 0; k < NF; k++) begin
      giveup_finished[k] = 0;
      giveup_release_at[k] = -1;
      giveup_released[k] = 0;
      giveup_engaged[k] = 0;
    end
    plan_batches();
  endtask

  initial begin
    int batches_due;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("deadline=%d", deadline_mode)) deadline_mode = 0;
    rng_state = 32'h9E37_79B9 ^ (seed * 32'h0101_0101 + 17);
    host_ready_pct = deadline_mode ? rand_range(5, 60) : rand_range(30, 100);
    store_ready_pct = rand_range(50, 100);
    if (!$value$plusargs("store_wait=%d", store_wait_pct)) store_wait_pct = 0;
    if ($test$plusargs("clear_at_eob")) begin
      clear_at_eob = 1;
      $display("STAT_CLEAR written in the cycle after every EOB push");
    end
    if ($test$plusargs("read_after_eob")) begin
      read_after_eob = 1;
      $display("LINK_CYCLES read in the second cycle after every EOB push");
    end
    if ($value$plusargs("idle_lag=%d", idle_lag))
      $display("search idle rises %0d cycles late", idle_lag);
    wait_state = 32'h9E37_79B9 ^ 32'(seed);
    if (store_wait_pct > 0) $display("store answers held back on %0d%% of reads", store_wait_pct);
    if (!$value$plusargs("particles=%d", particles)) particles = rand_range(20, MAXP - 6);
    if (!$value$plusargs("frames=%d", nframes)) nframes = 18;
    if (nframes > NF) nframes = NF;
    if (!$value$plusargs("gap_low=%d", gap_low)) gap_low = 0;
    if (!$value$plusargs("gap_high=%d", gap_high)) gap_high = 2;
    close_period = rand_range(40, 600);
    if ($value$plusargs("period=%d", close_period));
    first_close = rand_range(0, 30);
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    stop_reset = $test$plusargs("stop_reset");
    if ($value$plusargs("debug_k=%d", debug_k));
    if (!$value$plusargs("stop=%d", stop_mode)) stop_mode = 0;
    if (!$value$plusargs("stall=%d", stall_frames)) stall_frames = 0;
    stall_from_halt = $test$plusargs("stall_from_halt");
    if ($value$plusargs("giveup=%d", giveup_mode));
    if (!$value$plusargs("age=%d", age_mode)) age_mode = 0;
    if (!$value$plusargs("cycle_limit=%d", cycle_limit)) cycle_limit = CYCLE_LIMIT;

    // Give-up runs need linkings that reach their coast pass in time, so the host is quicker and
    // the closes further apart
    if (giveup_mode != 0) begin
      host_ready_pct = rand_range(50, 100);
      if (!$value$plusargs("period=%d", close_period)) close_period = rand_range(300, 900);
    end
    $display(
        "apv_tracks_tb seed %0d, deadline mode %0d, stop mode %0d, %0d particles, %0d frames, gap %0d to %0d, host ready %0d%%",
        seed, deadline_mode, stop_mode, particles, nframes, gap_low, gap_high, host_ready_pct);
    make_scene();
    if (age_mode != 0) make_still_scene();

    // Plan every fourth linking of a give-up run, so that the linkings in between recover, and
    // hold the coast pass of the second. The close of frame k+4 must reopen the slot of frame
    // k+1, so frame k+5 must follow.
    for (int k = 0; k < NF; k++) begin
      giveup_plan[k] = 0;
      giveup_pass[k] = 0;
      if (giveup_mode != 0 && k % 4 == 1 && k + 5 < nframes) begin
        giveup_plan[k] = (k == 5) ? WITHHOLD_COAST_LOOKUP :
            rand_range(WITHHOLD_SEARCH, (k == 1) ? WITHHOLD_ROUND_LOOKUP : WITHHOLD_COAST_LOOKUP);
        giveup_pass[k] = rand_range(0, 40);
      end
    end

    // Runs of one, two and many frames, and a stop after the last frame
    for (int f = 0; f < NF; f++) stop_after[f] = 0;
    if (stop_mode != 0) begin
      stop_after[0] = 1;
      stop_after[2] = 1;
      stop_after[rand_range(6, nframes-3)] = 1;
      stop_after[nframes-1] = 1;
      $write("runs end after frames");
      for (int f = 0; f < nframes; f++) if (stop_after[f]) $write(" %0d", f);
      $display("");
    end

    // Run part of the scene and reset in mid-traffic
    if (reset_at > 0 || stop_reset) begin
      bit main_plan[NF];

      // End other runs before the reset, after frames 0, 1 and 4, and reset after the third.
      // A run end kept over the reset would then end frame 4 of the next pass, which is no run
      // end there.
      main_plan = stop_after;
      if (stop_reset) begin
        for (int f = 0; f < NF; f++) stop_after[f] = 0;
        stop_after[0] = 1;
        stop_after[1] = 1;
        stop_after[4] = 1;
        $display("runs end after frames 0 1 4 before the reset");
      end

      prepare_pass();
      repeat (5) @(posedge i_clk);
      i_rst_n <= 1'b1;
      if (stop_reset) begin
        while (stops_sent < 3 && cycle < cycle_limit) @(posedge i_clk);
        repeat (rand_range(2, 40)) @(posedge i_clk);
      end else begin
        while (cycle < reset_at) @(posedge i_clk);
      end
      $display("reset in mid-traffic at cycle %0d after %0d batches, sequencer state %0d", cycle,
               got_batches, dut.u_seq.state_r);
      i_rst_n <= 1'b0;
      repeat (2) @(posedge i_clk);
      stop_after = main_plan;
    end

    // Run the whole scene from reset
    prepare_pass();
    batches_due = due_k.size();
    repeat (5) @(posedge i_clk);
    i_rst_n <= 1'b1;
    while (got_batches < batches_due && cycle < cycle_limit) @(posedge i_clk);
    repeat (3000) @(posedge i_clk);
    if (got_batches != batches_due)
      fail($sformatf("%0d of %0d batches arrived", got_batches, batches_due));
    if (stop_mode != 0) begin
      $display("stops: %0d sent, %0d empty, %0d END stop records", stops_sent, empty_stops_sent,
               n_stop);
      if (live_tracks != 0) fail($sformatf("%0d live tracks after the final stop", live_tracks));
    end
    if (actual.size() != 0) fail($sformatf("%0d records after the last EOB", actual.size()));

    // A long stall must skip linkings that start far behind the latest close
    if (stall_frames > 0) begin
      $display(
          "stall: %0d skipped batches (%0d first-frame), %0d with counts lost, linking up to %0d frames behind",
          n_skipped, first_skipped, lost_batches, max_behind);
      if (n_skipped == 0) fail("the host stall skipped no linking");
      if (stall_frames > 34 && lost_batches == 0) fail("the host stall lost no counts");
      if (stop_mode != 0 && first_skipped == 0) fail("the host stall skipped no first-frame pass");
    end

    // The age run must saturate the age in the update pass and in the coast pass
    if (age_mode != 0) begin
      $display("age: %0d TRK records at age 4095, %0d tracks coasted at that age", trk_at_max,
               coasts_at_max);
      if (trk_at_max == 0) fail("no TRK record reached age 4095");
      if (coasts_at_max == 0) fail("no track coasted at age 4095");
    end

    // Each give-up run must give linkings up both before and after their coast pass
    if (giveup_mode != 0) begin
      $display(
          "giveup: %0d linkings given up before and %0d after the coast pass as planned (%0d coasted tracks ended), %0d more by chance",
          given_up_before, given_up_after, given_up_coasted, given_up);
      if (given_up_before == 0) fail("no planned linking was given up before its coast pass");
      if (given_up_coasted == 0)
        fail("no coasted track was ended by a give-up after the coast pass");
    end

    // The slot rule must have ended coasting tracks when the case asks for it
    if ($test$plusargs("expect_forced") && forced_seen == 0) begin
      fail("no coasting track was ended to make room for a particle");
    end

    // Compare the event pulses with the records
    if (stat_born != n_new) fail($sformatf("born pulses %0d, NEW records %0d", stat_born, n_new));
    if (stat_ended != n_end)
      fail($sformatf("ended pulses %0d, END records %0d", stat_ended, n_end));
    if (stat_late != n_late)
      fail($sformatf("late pulses %0d, late END records %0d", stat_late, n_late));
    // A cut walk hides the table drops that follow its last record, so a late run checks a floor
    if (stat_link != n_link_drops || stat_table + stat_drop_late != stat_link ||
        (deadline_mode ? stat_table < m_table_drops : stat_table != m_table_drops)) begin
      fail($sformatf(
           "drop pulses %0d link, %0d table, %0d late, EOB link drops %0d, model table drops %0d",
           stat_link,
           stat_table,
           stat_drop_late,
           n_link_drops,
           m_table_drops
           ));
    end
    if (stat_lost != lost_batches) fail("counts-lost pulses differ from flagged EOB records");
    if (stat_batches != got_batches) fail("batch done pulses differ from EOB records");
    if (perf_checked != got_batches) fail("linking times differ from EOB records");
    if (clear_at_eob) begin
      $display("clears: %0d STAT_CLEAR writes in the cycle after an EOB push", eob_clears);
      if (eob_clears == 0) fail("no STAT_CLEAR met an EOB push");
    end
    if (read_after_eob) begin
      $display("reads: %0d LINK_CYCLES reads in the second cycle after an EOB push", eob_reads);
      if (eob_reads == 0) fail("no LINK_CYCLES read followed an EOB push");
    end
    if (int'(live_tracks) != $countones(live_ids_valid)) begin
      fail($sformatf(
           "live tracks %0d, records leave %0d live", live_tracks, $countones(live_ids_valid)));
    end
    begin
      int model_one_point;
      model_one_point = 0;
      for (int t = 0; t < MT; t++) model_one_point += int'(m_op[t] && m_valid[t]);
      if (int'(dut.one_point_r) != model_one_point)
        fail($sformatf("%0d one-point tracks, the model has %0d", dut.one_point_r, model_one_point
             ));
    end
    $display(
        "summary: %0d batches (%0d first-frame), TRK %0d NEW %0d END %0d (late %0d), late batches %0d, table drops %0d, forced ends %0d, cycles %0d",
        got_batches, first_batches, n_trk, n_new, n_end, n_late, n_eob_late, m_table_drops,
        forced_seen, cycle);
    $display(
        "searches: %0d established, %0d one-point; late batches matched: %0d cut in the rounds (%0d after the first search), %0d first-frame and %0d linking walks cut, %0d given up, %0d blank store answers (%0d read after the reopen)",
        jobs_established, jobs_one_point, late_cuts, late_mid_round, walk_cuts, linking_walk_cuts,
        given_up, blank_reads, reopened_reads);
    if (errors == 0) $display("PASS apv_tracks_tb seed %0d", seed);
    else $display("FAIL apv_tracks_tb seed %0d, %0d errors", seed, errors);
    $finish;
  end

endmodule
