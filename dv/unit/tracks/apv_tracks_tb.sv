// Track unit testbench

module apv_tracks_tb
  import apv_pkg::*;
#(
    parameter int unsigned MAX_TRACKS = 64,
    parameter int MAXP = 96,
    parameter int NF = 18,
    parameter int W = 128,
    parameter int H = 64,
    parameter int CYCLE_LIMIT = 400000
);

  localparam int MT = MAX_TRACKS;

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
  logic                      birth_valid;
  logic                      birth_ready;
  birth_t                    birth;
  logic                      clear_valid;
  logic        [COUNT_W-1:0] clear_count;
  logic                      clear_done;
  logic                      claim_applied;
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
      .i_birth_valid     (birth_valid),
      .o_birth_ready     (birth_ready),
      .i_birth           (birth),
      .o_clear_valid     (clear_valid),
      .o_clear_count     (clear_count),
      .i_clear_done      (clear_done),
      .i_claim_applied   (claim_applied),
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

  // Test settings
  int          seed;
  bit          deadline_mode;
  int          host_ready_pct;
  int          store_ready_pct;
  int          particles;
  int          close_period;
  int          first_close;
  int          reset_at;
  int          stop_mode;
  int          stall_frames;
  int          stall_left = -1;
  int          stall_until = 0;
  int          max_behind = 0;
  int          n_skipped = 0;
  int unsigned rng_state;
  int          errors = 0;
  int          cycle = 0;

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

  // Last frame of the epoch that holds frame k, or NF + 2 when no stop follows it
  function automatic int epoch_end(int k);
    for (int f = k; f < NF; f++) begin
      if (f >= 0 && stop_after[f]) return f;
    end
    return NF + 2;
  endfunction

  // Particles of frame f as a linking of frame k sees them
  function automatic int seen_count(int k, int f);
    return (f > epoch_end(k) || f >= NF) ? 0 : fr_count[f];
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
    for (int f = 0; f < NF; f++) begin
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
      fr_link[f].gap = 2'(rand_range(0, 2));
    end
  endtask

  // Ranked candidate list of one track, from the Track search rule
  task automatic ranked_list(input int fk1, input int n1, input int fk2, input int n2,
                             input longint px, input longint py, input longint vx, input longint vy,
                             input longint r1sq, input longint r2sq, input int max_cand,
                             output int count, output int part[4], output longint key[4]);
    longint q1x, q1y, d, best, q2x, q2y;
    int     cand  [4];
    longint cand_d[4];
    int     n;
    q1x = px + vx;
    q1y = py + vy;
    n   = 0;

    // Keep the max_cand nearest by (dist2, index)
    for (int i = 0; i < n1; i++) begin
      d = dist2(fr_x[fk1][i], fr_y[fk1][i], q1x, q1y);
      if (d <= r1sq) begin
        int pos;
        pos = n;
        while (pos > 0 && (cand_d[pos-1] > d || (cand_d[pos-1] == d && cand[pos-1] > i))) begin
          if (pos < max_cand) begin
            cand[pos]   = cand[pos-1];
            cand_d[pos] = cand_d[pos-1];
          end
          pos--;
        end
        if (pos < max_cand) begin
          cand[pos]   = i;
          cand_d[pos] = d;
          if (n < max_cand) n++;
        end
      end
    end

    // Key each candidate by its frame-(k+2) miss
    for (int c = 0; c < n; c++) begin
      q2x  = 3 * fr_x[fk1][cand[c]] - 2 * px - vx;
      q2y  = 3 * fr_y[fk1][cand[c]] - 2 * py - vy;
      best = -1;
      for (int j = 0; j < n2; j++) begin
        d = dist2(fr_x[fk2][j], fr_y[fk2][j], q2x, q2y);
        if (d <= r2sq && (best < 0 || d < best)) best = d;
      end
      part[c] = cand[c];
      key[c]  = (best >= 0) ? best : 65536 + cand_d[c];
    end

    // Order by (key, index)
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
    count = n;
  endtask

  // Linked bits as the store holds them and as the model tracks them
  bit ps_linked[SLOTS][MAXP];
  bit m_linked [ NF+2][MAXP];

  // Nearest frame-k orphan whose continuation finds a frame-(k+2) particle
  function automatic int nearest_orphan(input int fk, input int fk2, input int n2, input longint cx,
                                        input longint cy, input longint rbsq, input longint r2sq,
                                        input bit from_store);
    longint d, best_d, ex, ey;
    int best;
    bit orphan, hit;
    best   = -1;
    best_d = 0;
    for (int o = 0; o < fr_count[fk]; o++) begin
      orphan = from_store ? !ps_linked[fk%SLOTS][o] : !m_linked[fk][o];
      d = dist2(fr_x[fk][o], fr_y[fk][o], cx, cy);
      if (orphan && d <= rbsq && (best < 0 || d < best_d)) begin
        ex  = 2 * cx - fr_x[fk][o];
        ey  = 2 * cy - fr_y[fk][o];
        hit = 0;
        for (int j = 0; j < n2; j++) begin
          if (dist2(fr_x[fk2][j], fr_y[fk2][j], ex, ey) <= r2sq) hit = 1;
        end
        if (hit) begin
          best   = o;
          best_d = d;
        end
      end
    end
    return best;
  endfunction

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

  // Model of the track table
  bit m_valid[MT];
  longint m_px[MT], m_py[MT], m_vx[MT], m_vy[MT];
  int m_gen[MT], m_age[MT], m_gap[MT];
  int           m_free    [$];
  int           m_hwm = 0;
  logic [127:0] expected  [$];
  logic [127:0] actual    [$];

  // Where a late linking stopped: nowhere, in the coast pass, or in the walk
  localparam int CUT_NONE = 0;
  localparam int CUT_SWEEP = 1;
  localparam int CUT_WALK = 2;

  function automatic longint sat_vel(longint v);
    return (v > 1023) ? 1023 : ((v < -1023) ? -1023 : v);
  endfunction

  function automatic longint clamp(longint v, longint high);
    return (v < 0) ? 0 : ((v > high) ? high : v);
  endfunction

  // One linking of the model, cut short as a late linking would be, into the expected batch
  task automatic model_link(int k, int cut_kind, int cut_value, int eob_flags);
    int fk1, fk2, count;
    link_t link;
    int list_n[MT], list_p[MT][4];
    longint list_k   [  MT] [4];
    bit     cl_valid [MAXP];
    int     cl_holder[MAXP];
    longint cl_key   [MAXP];
    int     st_rank  [  MT];
    bit st_holds[MT], st_pend[MT], st_next[MT];
    bit outcome [MT];
    bit stopped;
    int n_trk, n_new, n_end, unlinked, sweep_end;
    int n1, n2, last;
    fk1   = k + 1;
    fk2   = k + 2;
    last  = epoch_end(k);
    n1    = seen_count(k, fk1);
    n2    = seen_count(k, fk2);
    link  = fr_link[(fk2 < last) ? fk2 : last];
    n_trk = 0;
    n_new = 0;
    n_end = 0;

    // Rank the candidates of every live track
    for (int t = 0; t < MT; t++) begin
      if (m_valid[t]) begin
        int p[4];
        longint kk[4];
        ranked_list(fk1, n1, fk2, n2, m_px[t], m_py[t], m_vx[t], m_vy[t], radius_sq(link.r1),
                    radius_sq(link.r2), int'(link.max_cand), count, p, kk);
        list_n[t] = count;
        for (int c = 0; c < 4; c++) begin
          list_p[t][c] = p[c];
          list_k[t][c] = kk[c];
        end
      end
      st_rank[t]  = 0;
      st_holds[t] = 0;
      st_pend[t]  = m_valid[t];
      outcome[t]  = 0;
    end
    for (int i = 0; i < MAXP; i++) cl_valid[i] = 0;

    // Claim rounds
    for (int round = 1; round <= 3; round++) begin
      for (int t = 0; t < MT; t++) st_next[t] = 0;
      for (int t = 0; t < MT; t++) begin
        if (m_valid[t] && st_pend[t]) begin
          int rank;
          rank = (round == 1) ? 0 : st_rank[t] + 1;
          st_rank[t] = rank;
          if (rank < list_n[t]) begin
            int pi;
            longint kk;
            pi = list_p[t][rank];
            kk = list_k[t][rank];
            if (!cl_valid[pi] || cl_key[pi] > kk || (cl_key[pi] == kk && cl_holder[pi] > t)) begin
              if (cl_valid[pi]) begin
                st_holds[cl_holder[pi]] = 0;
                st_next[cl_holder[pi]]  = 1;
              end
              cl_valid[pi]  = 1;
              cl_holder[pi] = t;
              cl_key[pi]    = kk;
              st_holds[t]   = 1;
            end else begin
              st_next[t] = 1;
            end
          end
        end
      end
      for (int t = 0; t < MT; t++) st_pend[t] = st_next[t];
    end

    // Coast or end the tracks that hold nothing
    sweep_end = (cut_kind == CUT_SWEEP) ? cut_value : MT;
    for (int t = 0; t < sweep_end; t++) begin
      if (m_valid[t] && !st_holds[t]) begin
        outcome[t] = 1;
        if (m_gap[t] < int'(link.gap)) begin
          m_px[t]  = clamp(m_px[t] + m_vx[t], 32 * (W - 1));
          m_py[t]  = clamp(m_py[t] + m_vy[t], 32 * (H - 1));
          m_gap[t] = m_gap[t] + 1;
          m_age[t] = (m_age[t] >= 4095) ? 4095 : m_age[t] + 1;
        end else begin
          expected.push_back(make_record(
                             3, 1, fk1, m_gen[t], t, int'(m_px[t]), int'(m_py[t]), 0, m_age[t]));
          n_end++;
          m_valid[t] = 0;
          m_free.push_back(t);
        end
      end
    end

    // Walk frame k+1
    stopped = (cut_kind == CUT_SWEEP);
    for (int by = 0; by < (H + 15) / 16; by++) begin
      for (int bx = 0; bx < (W + 15) / 16; bx++) begin
        for (int c = n1 - 1; c >= 0; c--) begin
          if (cut_kind == CUT_WALK && n_trk >= cut_value) stopped = 1;
          if (!stopped && (fr_x[fk1][c] >> 9) == bx && (fr_y[fk1][c] >> 9) == by) begin
            int flags_c;
            flags_c = 2 * fr_sat[fk1][c] + fr_fb[fk1][c];
            if (cl_valid[c]) begin
              int t;
              t = cl_holder[c];
              m_vx[t] = sat_vel(fr_x[fk1][c] - m_px[t]);
              m_vy[t] = sat_vel(fr_y[fk1][c] - m_py[t]);
              m_px[t] = fr_x[fk1][c];
              m_py[t] = fr_y[fk1][c];
              m_gap[t] = 0;
              m_age[t] = (m_age[t] >= 4095) ? 4095 : m_age[t] + 1;
              outcome[t] = 1;
              expected.push_back(
                  make_record(
                  1, flags_c, fk1, m_gen[t], t, fr_x[fk1][c], fr_y[fk1][c], fr_amp[fk1][c], m_age[t]
                  ));
              n_trk++;
              m_linked[fk1][c] = 1;
            end else begin
              int o;
              o = nearest_orphan(k, fk2, n2, fr_x[fk1][c], fr_y[fk1][c], radius_sq(link.rb),
                                 radius_sq(link.r2), 0);
              if (o >= 0) begin
                int t;
                if (m_free.size() > 0) begin
                  t = m_free.pop_back();
                  m_gen[t] = (m_gen[t] + 1) % 256;
                end else if (m_hwm < MT) begin
                  t = m_hwm;
                  m_hwm++;
                  m_gen[t] = 0;
                end else begin
                  t = -1;
                end
                if (t >= 0) begin
                  m_valid[t] = 1;
                  m_px[t] = fr_x[fk1][c];
                  m_py[t] = fr_y[fk1][c];
                  m_vx[t] = sat_vel(fr_x[fk1][c] - fr_x[k][o]);
                  m_vy[t] = sat_vel(fr_y[fk1][c] - fr_y[k][o]);
                  m_age[t] = 1;
                  m_gap[t] = 0;
                  outcome[t] = 1;
                  expected.push_back(make_record(
                                     2,
                                     2 * fr_sat[k][o] + fr_fb[k][o],
                                     k,
                                     m_gen[t],
                                     t,
                                     fr_x[k][o],
                                     fr_y[k][o],
                                     fr_amp[k][o],
                                     0
                                     ));
                  expected.push_back(
                      make_record(
                      1, flags_c, fk1, m_gen[t], t, fr_x[fk1][c], fr_y[fk1][c], fr_amp[fk1][c], 1));
                  n_new++;
                  n_trk++;
                  m_linked[k][o]   = 1;
                  m_linked[fk1][c] = 1;
                end
              end
            end
          end
        end
      end
    end

    // End late every track still waiting for its outcome
    if (cut_kind != CUT_NONE) begin
      for (int t = 0; t < MT; t++) begin
        if (m_valid[t] && !outcome[t]) begin
          expected.push_back(make_record(
                             3, 2, fk1, m_gen[t], t, int'(m_px[t]), int'(m_py[t]), 0, m_age[t]));
          n_end++;
          m_valid[t] = 0;
          m_free.push_back(t);
        end
      end
    end

    // End every track that is left after the last linking of an epoch
    if (k == last) begin
      for (int t = 0; t < MT; t++) begin
        if (m_valid[t]) begin
          expected.push_back(make_record(
                             3, 3, fk1, m_gen[t], t, int'(m_px[t]), int'(m_py[t]), 0, m_age[t]));
          n_end++;
          m_valid[t] = 0;
          m_free.push_back(t);
        end
      end
    end

    // Close the batch
    unlinked = 0;
    for (int o = 0; o < fr_count[k]; o++) begin
      if (!m_linked[k][o]) unlinked++;
    end
    expected.push_back({
                       4'd4,
                       4'(eob_flags),
                       24'(fk1),
                       16'((fk1 < NF && fk1 <= last) ? sat16(
                           fr_fifo_drops[fk1] + fr_cap_drops[fk1]
                       ) : 0),
                       16'(unlinked),
                       16'(n_trk),
                       16'(n_new),
                       16'(n_end),
                       16'(n1)
                       });
  endtask

  // Save and restore the model around a linking that may have been cut short
  bit save_valid[MT];
  longint save_px[MT], save_py[MT], save_vx[MT], save_vy[MT];
  int save_gen[MT], save_age[MT], save_gap[MT];
  int save_free[$];
  int save_hwm;
  bit save_linked_k[MAXP], save_linked_k1[MAXP];

  task automatic model_save(int k);
    save_valid = m_valid;
    save_px = m_px;
    save_py = m_py;
    save_vx = m_vx;
    save_vy = m_vy;
    save_gen = m_gen;
    save_age = m_age;
    save_gap = m_gap;
    save_free = m_free;
    save_hwm = m_hwm;
    save_linked_k = m_linked[k];
    save_linked_k1 = m_linked[k+1];
  endtask

  task automatic model_restore(int k);
    m_valid = save_valid;
    m_px = save_px;
    m_py = save_py;
    m_vx = save_vx;
    m_vy = save_vy;
    m_gen = save_gen;
    m_age = save_age;
    m_gap = save_gap;
    m_free = save_free;
    m_hwm = save_hwm;
    m_linked[k] = save_linked_k;
    m_linked[k+1] = save_linked_k1;
    expected.delete();
  endtask

  function automatic bit batch_matches();
    if (expected.size() != actual.size()) return 0;
    foreach (actual[i]) begin
      if (expected[i] !== actual[i]) return 0;
    end
    return 1;
  endfunction

  // Check a received batch against the model, finding where a late linking stopped
  int late_cut_sweep = 0;
  int late_cut_walk = 0;

  link_perf_t perf_queue[$];
  int perf_checked = 0;

  task automatic check_batch(int k, int flags);
    int n_trk_actual;
    int live_at_start;
    bit found;
    live_at_start = 0;
    for (int t = 0; t < MT; t++) live_at_start += int'(m_valid[t]);
    if (perf_queue.size() == 0) begin
      fail($sformatf("batch %0d arrived without its linking time", k));
    end else begin
      link_perf_t perf;
      perf = perf_queue.pop_front();
      if (int'(perf.tracks) != live_at_start) begin
        fail($sformatf(
             "batch %0d: linking started with %0d tracks, the model had %0d",
             k,
             perf.tracks,
             live_at_start
             ));
      end
      perf_checked++;
    end
    model_save(k);
    model_restore(k);
    model_link(k, CUT_NONE, 0, flags);
    found = batch_matches();
    if (!found && flags[0]) begin
      n_trk_actual = 0;
      foreach (actual[i]) begin
        if (actual[i][127:124] == 4'd1) n_trk_actual++;
      end
      if (n_trk_actual > 0) begin
        model_restore(k);
        model_link(k, CUT_WALK, n_trk_actual, flags);
        found = batch_matches();
        if (found) late_cut_walk++;
      end else begin
        for (int c = 0; c <= MT && !found; c++) begin
          model_restore(k);
          model_link(k, CUT_SWEEP, c, flags);
          found = batch_matches();
        end
        if (found) late_cut_sweep++;
      end
    end
    if (!found) begin
      model_restore(k);
      model_link(k, CUT_NONE, 0, flags);
      fail($sformatf(
           "batch %0d differs from the model, %0d records against %0d",
           k,
           actual.size(),
           expected.size()
           ));
      for (int i = 0; i < actual.size() || i < expected.size(); i++) begin
        $display("  %3d  got %h  want %h", i, (i < actual.size()) ? actual[i] : 'x,
                 (i < expected.size()) ? expected[i] : 'x);
      end
    end
  endtask

  // Store stand-in: descriptors, closes and the access port
  int slot_frame[SLOTS];
  int closed_frames = 0;
  int close_timer = 0;
  bit eob_seen[NF];
  int flight_op;
  int stop_timer = 0;
  int stop_waiting = -1;
  int empty_stop_timer = 0;
  int stops_sent = 0;
  int stops_in_linking = 0;
  int empty_stops_sent = 0;
  int flight_slot;
  int flight_addr;

  function automatic ps_rsp_t store_read(int op, int slot, int addr);
    ps_rsp_t rsp;
    int f, bx, by, best, nxt;
    rsp = ps_rsp_t'({$bits(ps_rsp_t) {1'b1}});
    f   = slot_frame[slot];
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
    end else if (op == PS_REC) begin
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
    end else begin
      rsp.linked = ps_linked[slot][addr];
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
      flight_op = -1;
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
      for (int s = 0; s < SLOTS; s++) begin
        for (int i = 0; i < MAXP; i++) ps_linked[s][i] = 1'b0;
      end
    end else begin
      cycle++;

      // Respond two cycles after acceptance
      ps_rsp_valid <= flight_op >= 0;
      if (flight_op >= 0) ps_rsp <= store_read(flight_op, flight_slot, flight_addr);
      flight_op = -1;
      if (ps_req_valid && ps_req_ready) begin
        int f;
        f = slot_frame[ps_req.slot];
        if (desc[ps_req.slot].state != SLOT_CLOSED) begin
          fail($sformatf("store access to slot %0d that is not closed", ps_req.slot));
        end
        if (ctx.empty_k1 && ps_req.slot == ctx.slot_k1) begin
          fail($sformatf("store access to slot %0d, which holds no frame of this epoch", ps_req.slot
               ));
        end
        if (ps_req.op == PS_SET) begin
          if (int'(ps_req.addr) >= fr_count[f]) fail("linked bit set beyond the count");
          else ps_linked[ps_req.slot][ps_req.addr] = 1'b1;
        end else begin
          flight_op   = int'(ps_req.op);
          flight_slot = int'(ps_req.slot);
          flight_addr = int'(ps_req.addr);
        end
      end
      ps_req_ready <= chance(store_ready_pct);

      // Send the stop of an epoch after the close of its last frame
      stop_valid   <= 1'b0;
      stop_empty   <= 1'b0;
      if (stop_waiting >= 0) begin
        if (stop_timer > 0) begin
          stop_timer--;
        end else begin
          stop_valid <= 1'b1;
          stop_frame <= FRAME_W'(stop_waiting);
          stops_sent++;
          if (dut.phase != apv_tracks_pkg::PHASE_NONE) stops_in_linking++;
          stop_waiting = -1;
          if (stop_mode == 2) close_timer = rand_range(0, 3);
          if (chance(50)) empty_stop_timer = rand_range(1, 30);
        end
      end else if (empty_stop_timer > 0) begin
        // An epoch that stored no frame ends with an empty stop, which changes nothing
        empty_stop_timer--;
        if (empty_stop_timer == 0) begin
          stop_valid <= 1'b1;
          stop_empty <= 1'b1;
          stop_frame <= FRAME_W'(rand32());
          empty_stops_sent++;
        end
      end

      // Close frames, in normal mode only once the linking three back has ended
      close_valid <= 1'b0;
      if (close_timer > 0) close_timer--;
      if (closed_frames < NF && close_timer == 0 && stop_waiting < 0 &&
          (deadline_mode || closed_frames < 3 || eob_seen[closed_frames-3])) begin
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
        close_timer = deadline_mode ? close_period : rand_range(0, 300);
        if (stop_after[f]) begin
          stop_waiting = f;
          stop_timer   = (stop_mode == 2) ? 0 : rand_range(0, 400);
        end

        // Reopen the next slot for the following frame
        if (f + 1 < NF) begin
          int s1;
          s1 = (f + 1) % SLOTS;
          desc[s1].state  <= SLOT_FILLING;
          desc[s1].frame  <= FRAME_W'(f + 1);
          desc[s1].width  <= DIM_W'(W);
          desc[s1].height <= DIM_W'(H);
          desc[s1].count  <= '0;
          desc[s1].link   <= fr_link[f+1];
          slot_frame[s1] = f + 1;
          for (int i = 0; i < MAXP; i++) ps_linked[s1][i] = 1'b0;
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
  int          clear_timer = 0;
  bit          lk_valid;
  lookup_req_t lk_req;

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
      lk_valid = 0;
      clear_timer = 0;
    end else begin
      if (clear_valid) begin
        clear_timer = int'(clear_count) / 4 + 2;
        clear_done <= 1'b0;
      end else if (clear_timer > 0) begin
        clear_timer--;
        if (clear_timer == 0) begin
          for (int i = 0; i < MAXP; i++) as_valid[i] = 0;
          clear_done <= 1'b1;
        end
      end

      // Answer look-ups two cycles after acceptance
      lookup_rsp_valid <= lk_valid;
      if (lk_valid) begin
        lookup_rsp_t rsp;
        int i;
        rsp = lookup_rsp_t'({$bits(lookup_rsp_t) {1'b1}});
        i   = int'(lk_req.index);
        if (lk_req.kind == LOOKUP_STATE) begin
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
            rsp.claim.valid = as_valid[i];
            rsp.claim.holder = TRK_W'(as_holder[i]);
            rsp.claim.key = KEY_W'(as_key[i]);
          end
        end
        lookup_rsp <= rsp;
      end
      lk_valid = lookup_valid && lookup_ready;
      lk_req   = lookup;
      lookup_ready <= chance(80);
    end
  end

  // Search stand-in: jobs finish out of order after random delays
  typedef struct {
    job_t job;
    int   due;
  } pending_t;

  pending_t pending        [$];
  birth_t   births         [$];
  int       claims_out = 0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_ready <= 1'b0;
      birth_valid <= 1'b0;
      claim_applied <= 1'b0;
      search_idle <= 1'b1;
      pending.delete();
      births.delete();
    end else begin
      claim_applied <= 1'b0;
      if (search_abort) begin
        pending.delete();
        births.delete();
        birth_valid <= 1'b0;
      end else begin
        if (job_valid && job_ready) begin
          pending_t p;
          p.job = job;
          p.due = cycle + rand_range(3, 40);
          pending.push_back(p);
        end

        // Finish at most one due job per cycle
        for (int i = 0; i < pending.size(); i++) begin
          if (pending[i].due <= cycle) begin
            job_t j;
            j = pending[i].job;
            pending.delete(i);
            if (j.kind == JOB_TRACK) begin
              claim_t c;
              int n, p[4];
              longint kk[4];
              // Honour the empty frames of an ended epoch as the search unit does
              if (ctx.empty_k1) fail("track job for an empty frame k+1");
              ranked_list(
                  slot_frame[ctx.slot_k1], ctx.empty_k1 ? 0 : fr_count[slot_frame[ctx.slot_k1]],
                  slot_frame[ctx.slot_k2], ctx.empty_k2 ? 0 : fr_count[slot_frame[ctx.slot_k2]],
                  longint'(j.px), longint'(j.py), longint'(j.vx), longint'(j.vy),
                  longint'(ctx.r1_sq), longint'(ctx.r2_sq), int'(ctx.max_cand), n, p, kk);
              c = '0;
              c.track = j.track;
              c.round = j.round;
              c.rank = j.rank;
              c.has_cand = int'(j.rank) < n;
              if (c.has_cand) begin
                c.particle = PART_W'(p[j.rank]);
                c.key = KEY_W'(kk[j.rank]);
              end
              apply_claim(c);
              claim_applied <= 1'b1;
            end else begin
              birth_t b;
              int o, fk;
              fk = slot_frame[ctx.slot_k];
              o = nearest_orphan(
                fk,
                slot_frame[ctx.slot_k2],
                ctx.empty_k2 ? 0 : fr_count[slot_frame[ctx.slot_k2]],
                longint'(j.px),
                longint'(j.py),
                longint'(ctx.rb_sq),
                longint'(ctx.r2_sq),
                1
              );
              b = '0;
              b.tag = j.tag;
              b.found = o >= 0;
              if (o >= 0) begin
                b.orphan = PART_W'(o);
                b.ox = POS_W'(fr_x[fk][o]);
                b.oy = POS_W'(fr_y[fk][o]);
                b.amp = AMP_W'(fr_amp[fk][o]);
                b.sat = fr_sat[fk][o];
                b.fallback = fr_fb[fk][o];
              end
              births.push_back(b);
            end
            break;
          end
        end

        // Hand birth results back one at a time
        if (birth_valid && birth_ready) begin
          void'(births.pop_front());
        end
        birth_valid <= births.size() > 0;
        if (births.size() > 0) begin
          birth <= births[0];
        end
      end
      job_ready   <= chance(85) && pending.size() < 8;
      search_idle <= pending.size() == 0 && births.size() == 0 && !(job_valid && job_ready);
    end
  end

  // Host sink with back-pressure
  logic [63:0] first_beat;
  bit          have_first = 0;
  int          got_batches = 0;
  int n_trk = 0, n_new = 0, n_end = 0, n_late = 0, n_eob_late = 0, n_stop = 0;
  int batch_trk = 0, batch_new = 0, batch_end = 0;
  int            batch_phase = 0;
  int            frame_trk       [NF + 2];
  int            frame_new       [NF + 2];
  int            frame_drops     [NF + 2];
  bit   [MT-1:0] live_ids_valid;
  int            live_ids        [    MT];
  bit            prev_valid = 0;
  logic [  64:0] prev_beat;
  int stat_born = 0, stat_ended = 0, stat_late = 0, stat_unlinked = 0, stat_drop_late = 0;
  int stat_table = 0, stat_batches = 0, rejobs = 0;
  int cycles_claim = 0, cycles_sweep = 0, cycles_walk = 0;
  int run_cycles = 0, run_claim = 0, run_sweep = 0, run_walk = 0;
  bit closing;

  // Sequencer states that close a batch
  localparam int SEQ_STATE_ACCOUNT = 8;
  localparam int SEQ_STATE_EOB = 9;
  localparam int SEQ_STATE_STOP = 11;
  int late_link_drops = 0;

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

    // Order inside a batch: END lost, TRK and NEW, END late, EOB
    case (kind)
      3: begin
        if (flags == 1 && batch_phase > 0) fail("END lost after the walk records");
        if (flags == 2 && batch_phase > 2) fail("END late after an END stop");
        if (flags == 2) batch_phase = 2;
        if (flags == 3) batch_phase = 3;
        if (flags == 3) n_stop++;
        if (flags == 2) n_late++;
        n_end++;
        batch_end++;
      end
      1, 2: begin
        if (batch_phase > 1) fail("walk record after a late END");
        batch_phase = 1;
        if (kind == 1) begin
          n_trk++;
          batch_trk++;
          if (frame < NF + 2) frame_trk[frame]++;
        end else begin
          n_new++;
          batch_new++;
          if (frame < NF + 2) frame_new[frame]++;
        end
      end
      4: ;
      default: fail($sformatf("unknown record type %0d", kind));
    endcase
    if (kind != 4) check_ids(kind, id);

    actual.push_back(record);

    // Check the batch counts at EOB
    if (kind == 4) begin
      int trk, nw, en, stored, link_drops, fk;
      trk = int'(record[63:48]);
      nw = int'(record[47:32]);
      en = int'(record[31:16]);
      stored = int'(record[15:0]);
      link_drops = int'(record[79:64]);
      fk = frame - 1;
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
      if (stored != seen_count(frame - 1, frame)) fail("EOB particle count");
      if (fk >= 0 && fk < NF) begin
        frame_drops[fk] += link_drops;
        if (flags[0]) late_link_drops += link_drops;
        if (frame_trk[fk] + frame_new[fk] + frame_drops[fk] != fr_count[fk]) begin
          fail($sformatf(
               "frame %0d: %0d TRK + %0d NEW + %0d drops != %0d stored",
               fk,
               frame_trk[fk],
               frame_new[fk],
               frame_drops[fk],
               fr_count[fk]
               ));
        end
      end
      if (flags[0]) n_eob_late++;
      if (flags[1]) n_skipped++;
      if (flags[1] && !flags[0]) fail($sformatf("batch %0d skipped but not late", fk));
      if (fk != got_batches)
        fail($sformatf("batch %0d arrived where batch %0d was due", fk, got_batches));
      if (deadline_mode == 0 && flags[1:0] != 0) fail("late batch in normal mode");
      if (flags[2] != (fk == epoch_end(fk)))
        fail($sformatf("batch %0d stop flag %0d", fk, flags[2]));
      check_batch(fk, flags);
      actual.delete();
      if (fk >= 0 && fk < NF) eob_seen[fk] = 1;
      $display("batch %0d: TRK %0d NEW %0d END %0d link drops %0d flags %0d", fk, trk, nw, en,
               link_drops, flags);
      got_batches++;
      batch_trk   = 0;
      batch_new   = 0;
      batch_end   = 0;
      batch_phase = 0;
    end
  endtask

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_tready <= 1'b0;
      prev_valid = 0;
      have_first = 0;
    end else begin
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
        stall_left = stall_frames;
        stall_until = closed_frames + stall_frames;
        $display("host stall from cycle %0d until frame %0d closes", cycle, stall_until - 1);
      end
      if (stall_left > 0 && (closed_frames >= stall_until || closed_frames >= NF)) begin
        stall_left = 0;
        $display("host stall ends at cycle %0d", cycle);
      end
      rec_tready <= (stall_left <= 0) && chance(host_ready_pct);

      // Note how far behind the latest close each linking starts
      if (dut.u_seq.state_r == 0 && dut.u_seq.may_start && int'(dut.u_seq.distance) > max_behind)
        max_behind = int'(dut.u_seq.distance);

      // Count the event pulses
      stat_born += int'(stat.born);
      stat_ended += int'(stat.ended);
      stat_late += int'(stat.late);
      stat_unlinked += int'(stat.drop_unlinked);
      stat_drop_late += int'(stat.drop_late);
      stat_table += int'(stat.drop_table);
      stat_batches += int'(stat.batch_done);
      rejobs += int'(dut.u_commit.o_rejob);
      case (dut.phase)
        apv_tracks_pkg::PHASE_CLAIM: cycles_claim++;
        apv_tracks_pkg::PHASE_SWEEP: cycles_sweep++;
        apv_tracks_pkg::PHASE_WALK: cycles_walk++;
        default: ;
      endcase

      // Time each linking from the phase it is in, and compare at its EOB. The engine keeps
      // its phase while the stop pass runs and the batch closes, and those cycles count only
      // in the total.
      closing = int'(dut.u_seq.state_r) inside {SEQ_STATE_ACCOUNT, SEQ_STATE_EOB, SEQ_STATE_STOP};
      if (dut.phase == apv_tracks_pkg::PHASE_NONE) begin
        {run_cycles, run_claim, run_sweep, run_walk} = '0;
      end else begin
        run_cycles++;
        run_claim += int'(dut.phase == apv_tracks_pkg::PHASE_CLAIM && !closing);
        run_sweep += int'(dut.phase == apv_tracks_pkg::PHASE_SWEEP && !closing);
        run_walk += int'(dut.phase == apv_tracks_pkg::PHASE_WALK && !closing);
      end
      if (link_perf_valid) begin
        perf_queue.push_back(link_perf);
        if (!dut.eob_push) fail("linking time without an EOB entering the output FIFO");
        if (int'(link_perf.cycles) != run_cycles) begin
          fail($sformatf("linking took %0d cycles, reported %0d", run_cycles, link_perf.cycles));
        end
        if (longint'(link_perf.search) + longint'(link_perf.coast) + longint'(link_perf.update)
            > longint'(link_perf.cycles)) begin
          fail("linking phase cycles add up to more than the linking");
        end
        if (!dut.u_seq.late_r && (int'(link_perf.search) != run_claim ||
            int'(link_perf.coast) != run_sweep || int'(link_perf.update) != run_walk)) begin
          fail($sformatf(
               "phase cycles %0d %0d %0d, reported %0d %0d %0d",
               run_claim,
               run_sweep,
               run_walk,
               link_perf.search,
               link_perf.coast,
               link_perf.update
               ));
        end
      end
      if (dut.eob_push && !link_perf_valid)
        fail("EOB entered the output FIFO without a linking time");
    end
  end

  // Start the model and the checks afresh
  task automatic prepare_pass();
    for (int f = 0; f < NF + 2; f++) begin
      for (int i = 0; i < MAXP; i++) m_linked[f][i] = 0;
    end
    for (int f = 0; f < NF; f++) begin
      frame_trk[f] = 0;
      frame_new[f] = 0;
      frame_drops[f] = 0;
      eob_seen[f] = 0;
    end
    for (int t = 0; t < MT; t++) begin
      m_valid[t] = 0;
      m_gen[t]   = 0;
    end
    m_free.delete();
    m_hwm = 0;
    expected.delete();
    actual.delete();
    live_ids_valid = '0;
    got_batches = 0;
    {n_trk, n_new, n_end, n_late, n_eob_late, n_stop} = '0;
    {batch_trk, batch_new, batch_end, batch_phase} = '0;
    {stat_born, stat_ended, stat_late, stat_unlinked, stat_drop_late, stat_table, stat_batches} = '0;
    late_link_drops = 0;
    perf_queue.delete();
    perf_checked = 0;
  endtask

  initial begin
    int drops_total;
    int batches_due;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("deadline=%d", deadline_mode)) deadline_mode = 0;
    rng_state = 32'h9E37_79B9 ^ (seed * 32'h0101_0101 + 17);
    host_ready_pct = deadline_mode ? rand_range(5, 60) : rand_range(30, 100);
    store_ready_pct = rand_range(50, 100);
    if ($value$plusargs("host=%d", host_ready_pct)) store_ready_pct = host_ready_pct;
    if (!$value$plusargs("particles=%d", particles)) particles = rand_range(20, MAXP - 6);
    close_period = rand_range(40, 600);
    first_close  = rand_range(0, 30);
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("stop=%d", stop_mode)) stop_mode = 0;
    if (!$value$plusargs("stall=%d", stall_frames)) stall_frames = 0;
    $display(
        "apv_tracks_tb seed %0d, deadline mode %0d, stop mode %0d, %0d particles, host ready %0d%%",
        seed, deadline_mode, stop_mode, particles, host_ready_pct);
    make_scene();

    // Epochs of one, two and many frames, and a stop after the last frame
    for (int f = 0; f < NF; f++) stop_after[f] = 0;
    if (stop_mode != 0) begin
      stop_after[0] = 1;
      stop_after[2] = 1;
      stop_after[rand_range(6, NF-3)] = 1;
      stop_after[NF-1] = 1;
      $write("epochs end after frames");
      for (int f = 0; f < NF; f++) if (stop_after[f]) $write(" %0d", f);
      $display("");
    end
    batches_due = (stop_mode != 0) ? NF : NF - 2;

    // Run part of the scene and reset in mid-traffic
    if (reset_at > 0) begin
      prepare_pass();
      repeat (5) @(posedge i_clk);
      i_rst_n <= 1'b1;
      while (cycle < reset_at) @(posedge i_clk);
      $display("reset in mid-traffic at cycle %0d after %0d batches, phase %0d", cycle,
               got_batches, dut.phase);
      i_rst_n <= 1'b0;
      repeat (2) @(posedge i_clk);
    end

    // Run the whole scene from reset
    prepare_pass();
    repeat (5) @(posedge i_clk);
    i_rst_n <= 1'b1;
    while (got_batches < batches_due && cycle < CYCLE_LIMIT) @(posedge i_clk);
    repeat (3000) @(posedge i_clk);
    if (got_batches != batches_due)
      fail($sformatf("%0d of %0d batches arrived", got_batches, batches_due));
    if (stop_mode != 0) begin
      $display("stops: %0d sent, %0d while a linking ran, %0d empty, %0d END stop records",
               stops_sent, stops_in_linking, empty_stops_sent, n_stop);
      if (live_tracks != 0) fail($sformatf("%0d live tracks after the final stop", live_tracks));
    end
    if (actual.size() != 0) fail($sformatf("%0d records after the last EOB", actual.size()));

    // A long stall must skip linkings that start far behind the latest close
    if (stall_frames > 0) begin
      $display("stall: %0d skipped batches, linking started up to %0d frames behind", n_skipped,
               max_behind);
      if (n_skipped == 0) fail("the host stall skipped no linking");
      if (max_behind < stall_frames - 2)
        fail($sformatf("the host stall left linking only %0d frames behind", max_behind));
    end

    // Compare the event pulses with the records
    drops_total = 0;
    for (int f = 0; f < NF; f++) drops_total += frame_drops[f];
    if (stat_born != n_new) fail($sformatf("born pulses %0d, NEW records %0d", stat_born, n_new));
    if (stat_ended != n_end)
      fail($sformatf("ended pulses %0d, END records %0d", stat_ended, n_end));
    if (stat_late != n_late)
      fail($sformatf("late pulses %0d, late END records %0d", stat_late, n_late));
    if (stat_unlinked != drops_total - late_link_drops || stat_drop_late != late_link_drops) begin
      fail($sformatf(
           "drop pulses %0d unlinked and %0d late, EOB link drops %0d of which %0d late",
           stat_unlinked,
           stat_drop_late,
           drops_total,
           late_link_drops
           ));
    end
    if (stat_batches != got_batches) fail("batch done pulses differ from EOB records");
    if (perf_checked != got_batches) fail("linking times differ from EOB records");
    if (int'(live_tracks) != $countones(live_ids_valid)) begin
      fail($sformatf(
           "live tracks %0d, records leave %0d live", live_tracks, $countones(live_ids_valid)));
    end
    $display(
        "summary: %0d batches, TRK %0d NEW %0d END %0d (late %0d), late batches %0d, refused births %0d, repeated queries %0d, cycles %0d",
        got_batches, n_trk, n_new, n_end, n_late, n_eob_late, stat_table, rejobs, cycle);
    $display("late batches matched: %0d cut in the claim or coast pass, %0d cut in the walk",
             late_cut_sweep, late_cut_walk);
    $display("phase cycles: claim rounds %0d, coast and late passes %0d, walk %0d", cycles_claim,
             cycles_sweep, cycles_walk);
    if (errors == 0) $display("PASS apv_tracks_tb seed %0d", seed);
    else $display("FAIL apv_tracks_tb seed %0d, %0d errors", seed, errors);
    $finish;
  end

endmodule
