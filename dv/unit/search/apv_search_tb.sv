// Search unit testbench

module apv_search_tb #(
    parameter int unsigned CONTEXTS = apv_search_pkg::SEARCH_CONTEXTS
);

  import apv_pkg::*;

  localparam int unsigned PS_LANES = apv_search_pkg::SEARCH_STORE_PORTS;
  localparam int unsigned STORE_WORDS = 8192;
  localparam int unsigned ROLES = 2;
  localparam int unsigned ROLE_K1 = 0;
  localparam int unsigned ROLE_K2 = 1;
  localparam longint NO_MATCH = 64'd1 << 20;
  localparam longint ONE_POINT = 64'd1 << 21;
  localparam int unsigned NEAR_CAP = ONE_POINT_CANDS;
  localparam int unsigned LATENCY = PS_READ_LATENCY;
  localparam int unsigned PS_BANK_BITS = 2;

  // Scenario settings
  typedef struct {
    string       name;
    int unsigned seed;
    int          width;
    int          height;
    logic [6:0]  r1;
    logic [6:0]  r2;
    logic [6:0]  rb;
    int          max_cand;
    int          particles;
    int          extras;
    int          max_disp;
    int          noise;
    int          tracks;
    int          stray_tracks;
    int          one_points;
    int          stray_one_points;
    int          rank_pct;
    int          fixed_rank;
    int          edge_pct;
    int          twin_pct;
    int          store_ready_pct;
    int          store_wait_pct;
    int          out_ready_pct;
    int          job_pct;
    int          exact_pct;
    int          abort_at;
    int          reset_at;
    bit          empty_k2;
    bit          rotating;
    bit          directed;
    bit          measure;
    bit          fill;
    bit          serial;
    bit          walk_layout;
  } scenario_t;

  // Position of one port's walk, followed from its reads and answers
  typedef struct {
    bit     open;
    bit     waiting;
    ps_op_e op;
    int     addr;
    int     bx;
    int     by;
    int     first_bx;
    int     head_bx;
    int     head_by;
    int     next_record;
    bit     pair_valid;
    head_t  pair;
    longint answered;
  } walk_watch_t;

  // Expected claim of one job
  typedef struct {
    job_kind_e          kind;
    bit                 has_cand;
    logic [PART_W-1:0]  particle;
    logic [KEY_W-1:0]   key;
    logic [ROUND_W-1:0] round;
    logic [RANK_W-1:0]  rank;
  } claim_exp_t;

  logic                      clk;
  logic                      rst_n;

  link_ctx_t                 ctx;
  link_ctx_t                 ctx_next;
  logic                      abort;
  logic                      idle;
  logic                      job_valid;
  logic                      job_ready;
  job_t                      job;
  logic                      claim_valid;
  logic                      claim_ready;
  claim_t                    claim;

  logic       [PS_LANES-1:0] ps_req_valid;
  logic       [PS_LANES-1:0] ps_req_ready;
  ps_req_t    [PS_LANES-1:0] ps_req;
  logic       [PS_LANES-1:0] ps_rsp_valid;
  ps_rsp_t    [PS_LANES-1:0] ps_rsp;
  head_t      [PS_LANES-1:0] ps_rsp_pair;

  // Store contents, every slot and word
  head_t                     head_mem          [   SLOTS] [STORE_WORDS];
  prec_t                     rec_mem           [   SLOTS] [STORE_WORDS];
  int                        slot_count        [   SLOTS];

  // Particles of frames k+1 and k+2 as the model sees them, and their order by x
  int                        role_slot         [   ROLES];
  int                        role_count        [   ROLES];
  int                        part_x            [   ROLES] [STORE_WORDS];
  int                        part_y            [   ROLES] [STORE_WORDS];
  int                        by_x              [   ROLES] [          $];

  // Radii and limits of the running scenario
  scenario_t                 scene;
  longint                    r1_sq;
  longint                    r2_sq;
  longint                    rb_sq;
  int                        bins_x;
  int                        bins_y;

  // Job queue and expectations
  job_t                      job_queue         [       $];
  claim_exp_t                claim_exp         [int];
  int                        intent            [int];
  int                        jobs_accepted;
  int                        claims_seen;
  int                        claims_with_cand;
  int                        kind_seen         [       2];
  int                        errors;
  bit                        hold_jobs;
  longint                    cycle;
  int                        reset_cycles;
  longint                    first_job_cycle;
  longint                    last_result_cycle;
  longint                    reads             [PS_LANES];
  longint                    read_kinds        [       2];
  longint                    busy_cycles       [PS_LANES];
  longint                    conflict_cycles;
  bit                        abort_last;

  // Store port model: random ready, one grant per slot and array, answers in order per port at
  // the read latency or later, and at most PS_READS_IN_FLIGHT reads unanswered per port
  localparam int unsigned STORE_OUTSTANDING = PS_READS_IN_FLIGHT;
  logic        [PS_LANES-1:0] offer_ready_r;
  int                         conflict_turn_r;
  ps_rsp_t                    answer_data       [PS_LANES] [$];
  head_t                      answer_pair       [PS_LANES] [$];
  longint                     answer_due        [PS_LANES] [$];
  logic        [PS_LANES-1:0] rsp_valid_r;
  ps_rsp_t     [PS_LANES-1:0] rsp_data_r;
  head_t       [PS_LANES-1:0] rsp_pair_r;
  longint                     late_answers;
  longint                     junk_pairs;

  // Cycles with a job on offer and no free context in either lane, late answers in them, and
  // cycles in which the job port is still closed behind a context freed a cycle before
  longint                     full_cycles;
  longint                     full_late_answers;
  longint                     reopen_cycles;
  bit                         primed;

  // Walks followed with one job in flight: reads timed from their answers and those that came
  // late, head reads of a bin that came as a pair, untimed row starts of frame-(k+1) walks, and
  // how often each pair case came up
  walk_watch_t                watch             [PS_LANES];
  longint                     watched_walks;
  longint                     timed_reads;
  longint                     late_reads;
  longint                     pair_rereads;
  longint                     row_starts;
  longint                     row_start_gap_min;
  longint                     row_start_gap_max;
  longint                     row_chains;
  longint                     pair_records;
  longint                     pair_skips;
  longint                     word_end_heads;

  apv_search #(
      .CONTEXTS(CONTEXTS)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ctx         (ctx),
      .i_abort       (abort),
      .o_idle        (idle),
      .i_job_valid   (job_valid),
      .o_job_ready   (job_ready),
      .i_job         (job),
      .o_claim_valid (claim_valid),
      .i_claim_ready (claim_ready),
      .o_claim       (claim),
      .o_ps_req_valid(ps_req_valid),
      .i_ps_req_ready(ps_req_ready),
      .o_ps_req      (ps_req),
      .i_ps_rsp_valid(ps_rsp_valid),
      .i_ps_rsp      (ps_rsp),
      .i_ps_rsp_pair (ps_rsp_pair)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Report a mismatch and count it
  function automatic void fail(input string text);
    errors++;
    if (errors <= 20) begin
      $display("[%0d] ERROR %s: %s", cycle, scene.name, text);
    end
  endfunction

  function automatic int pct_hit(input int pct);
    return ($urandom_range(99, 0) < pct) ? 1 : 0;
  endfunction

  // Squared radius of a float factor
  function automatic longint radius_sq(input logic [6:0] code);
    int     mantissa;
    int     exponent;
    int     shift;
    longint base;
    mantissa = int'(code[2:0]);
    exponent = int'($signed(code[6:3]));
    base     = longint'((8 + mantissa) * (8 + mantissa));
    shift    = 2 * exponent + 4;
    if (shift >= 0) begin
      return base << shift;
    end
    return base >> (-shift);
  endfunction

  function automatic longint dist2(input longint ax, input longint ay, input longint bx,
                                   input longint by);
    return (ax - bx) * (ax - bx) + (ay - by) * (ay - by);
  endfunction

  // (distance, index) order used throughout linking
  function automatic bit pair_less(input longint d_a, input int i_a, input longint d_b,
                                   input int i_b);
    return (d_a < d_b) || (d_a == d_b && i_a < i_b);
  endfunction

  function automatic int int_sqrt(input longint value);
    int root;
    root = 0;
    while (longint'(root + 1) * longint'(root + 1) <= value) root++;
    return root;
  endfunction

  // First entry of a frame whose x is at least a bound
  function automatic int first_at(input int role, input longint x);
    int low;
    int high;
    int middle;
    low  = 0;
    high = by_x[role].size();
    while (low < high) begin
      middle = (low + high) / 2;
      if (longint'(part_x[role][by_x[role][middle]]) < x) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  // Particles of a frame within a squared radius of a point, nearest first by (dist2, index)
  function automatic void near_list(input int role, input longint qx, input longint qy,
                                    input longint rsq, output longint near_d[$],
                                    output int near_i[$]);
    int     radius;
    int     place;
    int     i;
    longint d;
    near_d.delete();
    near_i.delete();
    radius = int_sqrt(rsq);
    for (int n = first_at(role, qx - radius); n < by_x[role].size(); n++) begin
      i = by_x[role][n];
      if (longint'(part_x[role][i]) > qx + radius) break;
      d = dist2(part_x[role][i], part_y[role][i], qx, qy);
      if (d > rsq) continue;
      place = 0;
      while (place < near_d.size() && pair_less(near_d[place], near_i[place], d, i)) place++;
      near_d.insert(place, d);
      near_i.insert(place, i);
    end
  endfunction

  // Smallest dist2 from a point to a frame-(k+2) particle within r2, -1 when none
  function automatic longint nearest_k2(input longint qx, input longint qy);
    longint near_d[$];
    int     near_i[$];
    if (scene.empty_k2) return -1;
    near_list(ROLE_K2, qx, qy, r2_sq, near_d, near_i);
    return (near_d.size() > 0) ? near_d[0] : -1;
  endfunction

  // Established search: max_cand nearest to q1, ranked by continuation cost
  function automatic claim_exp_t expect_established(input job_t query);
    claim_exp_t result;
    longint     q1x;
    longint     q1y;
    longint     near_d [$];
    int         near_i [$];
    longint     keys   [$];
    int         order  [$];
    int         place;
    longint     cost;
    longint     q2x;
    longint     q2y;
    q1x = longint'(query.px) + longint'(query.vx);
    q1y = longint'(query.py) + longint'(query.vy);
    near_list(ROLE_K1, q1x, q1y, r1_sq, near_d, near_i);
    while (near_d.size() > scene.max_cand) begin
      void'(near_d.pop_back());
      void'(near_i.pop_back());
    end

    for (int n = 0; n < near_i.size(); n++) begin
      q2x  = 3 * longint'(part_x[ROLE_K1][near_i[n]]) - 2 * longint'(query.px) - longint'(query.vx);
      q2y  = 3 * longint'(part_y[ROLE_K1][near_i[n]]) - 2 * longint'(query.py) - longint'(query.vy);
      cost = nearest_k2(q2x, q2y);
      keys.push_back((cost >= 0) ? cost : NO_MATCH + near_d[n]);
    end

    for (int n = 0; n < near_i.size(); n++) begin
      place = 0;
      while (place < order.size() && pair_less(
          keys[order[place]], near_i[order[place]], keys[n], near_i[n]
      )) begin
        place++;
      end
      order.insert(place, n);
    end

    result.kind     = JOB_ESTABLISHED;
    result.round    = query.round;
    result.rank     = query.rank;
    result.has_cand = (int'(query.rank) < order.size());
    result.particle = '0;
    result.key      = '0;
    if (result.has_cand) begin
      result.particle = PART_W'(near_i[order[query.rank]]);
      result.key      = KEY_W'(keys[order[query.rank]]);
    end
    return result;
  endfunction

  // One-point search: up to 8 nearest within rb, the first max_cand confirmed by 2c - p, ranked
  // by continuation miss
  function automatic claim_exp_t expect_one_point(input job_t query);
    claim_exp_t result;
    longint     near_d [$];
    int         near_i [$];
    longint     kept_m [$];
    int         kept_i [$];
    longint     px;
    longint     py;
    longint     miss;
    int         c;
    int         place;
    px = longint'(query.px);
    py = longint'(query.py);
    near_list(ROLE_K1, px, py, rb_sq, near_d, near_i);
    for (int n = 0; n < near_i.size() && n < NEAR_CAP && kept_i.size() < scene.max_cand; n++) begin
      c = near_i[n];
      miss =
          nearest_k2(2 * longint'(part_x[ROLE_K1][c]) - px, 2 * longint'(part_y[ROLE_K1][c]) - py);
      if (miss < 0) continue;
      place = 0;
      while (place < kept_m.size() && pair_less(kept_m[place], kept_i[place], miss, c)) place++;
      kept_m.insert(place, miss);
      kept_i.insert(place, c);
    end
    result.kind     = JOB_ONE_POINT;
    result.round    = query.round;
    result.rank     = query.rank;
    result.has_cand = (int'(query.rank) < kept_i.size());
    result.particle = '0;
    result.key      = '0;
    if (result.has_cand) begin
      result.particle = PART_W'(kept_i[query.rank]);
      result.key      = KEY_W'(ONE_POINT + kept_m[query.rank]);
    end
    return result;
  endfunction

  function automatic int clamp(input int value, input int low, input int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Place a particle, sometimes exactly on a bin edge
  function automatic int place_axis(input int value, input int limit);
    int bin;
    value = clamp(value, 0, limit);
    if (pct_hit(scene.edge_pct) != 0) begin
      bin   = value >> 9;
      value = (($urandom_range(1, 0) != 0) ? (bin << 9) : ((bin << 9) + 511));
      value = clamp(value, 0, limit);
    end
    return value;
  endfunction

  // Add a particle to a frame when it lies inside, and return its index or -1
  function automatic int add_particle(input int role, input int x, input int y);
    int n;
    n = role_count[role];
    if (x < 0 || x > 32 * (scene.width - 1) || y < 0 || y > 32 * (scene.height - 1)) return -1;
    if (n >= STORE_WORDS) return -1;
    part_x[role][n]  = x;
    part_y[role][n]  = y;
    role_count[role] = n + 1;
    return n;
  endfunction

  // Fill a slot with random words, then write one frame of bin lists into it
  task automatic write_slot(input int slot, input int role, input int count);
    int addr;
    int bx;
    int by;
    for (int w = 0; w < STORE_WORDS; w++) begin
      head_mem[slot][w] = head_t'($bits(head_t)'($urandom()));
      rec_mem[slot][w]  = prec_t'($bits(prec_t)'({$urandom(), $urandom()}));
    end
    for (by = 0; by < bins_y; by++) begin
      for (bx = 0; bx < bins_x; bx++) begin
        head_mem[slot][(by<<BINX_W)|bx].nonempty = 1'b0;
      end
    end
    for (int i = 0; i < count; i++) begin
      bx                    = part_x[role][i] >> OFF_W;
      by                    = part_y[role][i] >> OFF_W;
      addr                  = (by << BINX_W) | bx;
      rec_mem[slot][i].xoff = OFF_W'(part_x[role][i]);
      rec_mem[slot][i].yoff = OFF_W'(part_y[role][i]);
      if (head_mem[slot][addr].nonempty) begin
        rec_mem[slot][i].next = head_mem[slot][addr].index;
      end else begin
        rec_mem[slot][i].next = PART_W'($urandom_range(STORE_WORDS - 1, i));
      end
      head_mem[slot][addr].nonempty = 1'b1;
      head_mem[slot][addr].index    = PART_W'(i);
    end
    slot_count[slot] = count;
  endtask

  // Shuffle one frame so that index order differs from the motion order
  task automatic shuffle_role(input int role);
    int j;
    int t;
    for (int i = role_count[role] - 1; i > 0; i--) begin
      j = $urandom_range(i, 0);
      t = part_x[role][i];
      part_x[role][i] = part_x[role][j];
      part_x[role][j] = t;
      t = part_y[role][i];
      part_y[role][i] = part_y[role][j];
      part_y[role][j] = t;
    end
  endtask

  // Order a frame by x for the reference searches
  task automatic sort_role(input int role);
    by_x[role].delete();
    for (int i = 0; i < role_count[role]; i++) by_x[role].push_back(i);
    by_x[role].sort() with (part_x[role][item]);
  endtask

  // Step of exactly one radius along an axis
  function automatic void axis_step(input int radius, output int dx, output int dy);
    int direction;
    direction = $urandom_range(3, 0);
    unique case (direction)
      0: begin
        dx = radius;
        dy = 0;
      end
      1: begin
        dx = -radius;
        dy = 0;
      end
      2: begin
        dx = 0;
        dy = radius;
      end
      default: begin
        dx = 0;
        dy = -radius;
      end
    endcase
  endfunction

  function automatic logic [RANK_W-1:0] pick_rank();
    if (scene.fixed_rank >= 0) return RANK_W'(scene.fixed_rank);
    return RANK_W'((pct_hit(scene.rank_pct) != 0) ? $urandom_range(3, 1) : 0);
  endfunction

  // Put a candidate exactly on r1 and its continuation exactly on r2
  function automatic void exact_track(inout job_t query);
    int c;
    int dx;
    int dy;
    int q1x;
    int q1y;
    int vx;
    int vy;
    int px;
    int py;
    c = $urandom_range(role_count[ROLE_K1] - 1, 0);
    axis_step(int_sqrt(r1_sq), dx, dy);
    q1x = part_x[ROLE_K1][c] + dx;
    q1y = part_y[ROLE_K1][c] + dy;
    vx  = $urandom_range(600, 0) - 300;
    vy  = $urandom_range(600, 0) - 300;
    px  = q1x - vx;
    py  = q1y - vy;
    if (px < 0 || px > 65535 || py < 0 || py > 65535) return;
    query.px = POS_W'(px);
    query.py = POS_W'(py);
    query.vx = VEL_W'(vx);
    query.vy = VEL_W'(vy);
    axis_step(int_sqrt(r2_sq), dx, dy);
    void'(add_particle(
        ROLE_K2,
        3 * part_x[ROLE_K1][c] - 2 * px - vx + dx,
        3 * part_y[ROLE_K1][c] - 2 * py - vy + dy
    ));
  endfunction

  // Put a near particle exactly on rb with its continuation exactly on r2
  function automatic void exact_one_point(input job_t query);
    int dx;
    int dy;
    int cx;
    int cy;
    axis_step(int_sqrt(rb_sq), dx, dy);
    cx = int'(query.px) + dx;
    cy = int'(query.py) + dy;
    if (add_particle(ROLE_K1, cx, cy) < 0) return;
    axis_step(int_sqrt(r2_sq), dx, dy);
    void'(add_particle(ROLE_K2, 2 * cx - int'(query.px) + dx, 2 * cy - int'(query.py) + dy));
  endfunction

  // Queue one job with a unique track number
  function automatic void queue_job(input job_kind_e kind, input int px, input int py, input int vx,
                                    input int vy, input int rank);
    job_t query;
    query       = '0;
    query.kind  = kind;
    query.track = TRK_W'(job_queue.size());
    query.round = ROUND_W'($urandom_range(2, 0));
    query.rank  = RANK_W'(rank);
    query.px    = POS_W'(px);
    query.py    = POS_W'(py);
    query.vx    = VEL_W'(vx);
    query.vy    = VEL_W'(vy);
    job_queue.push_back(query);
  endfunction

  // Hand-placed one-point cases; intent holds the particle a rank-0 claim must name
  task automatic build_directed();
    int p_x;
    int p_y;
    int c;
    int near_index[ $];
    int offsets_x [10] = '{96, -128, 0, 160, -192, 0, 224, -256, 288, 0};
    int offsets_y [10] = '{0, 0, 128, 0, 0, -192, 0, 0, 0, -320};

    // Nearest fails its continuation, so the second nearest is kept
    p_x = 40 * 32;
    p_y = 40 * 32;
    c   = add_particle(ROLE_K1, p_x + 5 * 32, p_y);
    c   = add_particle(ROLE_K1, p_x, p_y + 8 * 32);
    void'(add_particle(ROLE_K2, p_x, p_y + 16 * 32 + 40));
    for (int rank = 0; rank < 4; rank++) begin
      if (rank == 0) intent[job_queue.size()] = c;
      queue_job(JOB_ONE_POINT, p_x, p_y, 0, 0, rank);
    end

    // Ten near particles, the eight nearest unconfirmed, so nothing is claimed
    p_x = 120 * 32;
    p_y = 40 * 32;
    for (int n = 0; n < 10; n++) begin
      c = add_particle(ROLE_K1, p_x + offsets_x[n], p_y + offsets_y[n]);
      if (n >= 8) void'(add_particle(ROLE_K2, p_x + 2 * offsets_x[n], p_y + 2 * offsets_y[n]));
    end
    for (int rank = 0; rank < 4; rank++) begin
      if (rank == 0) intent[job_queue.size()] = -1;
      queue_job(JOB_ONE_POINT, p_x, p_y, 0, 0, rank);
    end

    // Ten near particles, all confirmed, and two at one distance to test the index order
    p_x = 200 * 32;
    p_y = 40 * 32;
    near_index.delete();
    for (int n = 0; n < 10; n++) begin
      c = add_particle(ROLE_K1, p_x + offsets_x[n], p_y + offsets_y[n]);
      near_index.push_back(c);
      void'(add_particle(ROLE_K2, p_x + 2 * offsets_x[n] + 20, p_y + 2 * offsets_y[n]));
    end
    for (int rank = 0; rank < 4; rank++) begin
      if (rank == 0) intent[job_queue.size()] = near_index[0];
      queue_job(JOB_ONE_POINT, p_x, p_y, 0, 0, rank);
    end

    // One particle exactly at rb and one just beyond, both confirmed
    p_x = 100 * 32;
    p_y = 150 * 32;
    c   = add_particle(ROLE_K1, p_x - int_sqrt(rb_sq), p_y);
    void'(add_particle(ROLE_K2, p_x - 2 * int_sqrt(rb_sq), p_y));
    void'(add_particle(ROLE_K1, p_x, p_y + int_sqrt(rb_sq) + 1));
    void'(add_particle(ROLE_K2, p_x, p_y + 2 * int_sqrt(rb_sq) + 2));
    for (int rank = 0; rank < 4; rank++) begin
      if (rank == 0) intent[job_queue.size()] = (longint'(int_sqrt(rb_sq)) ** 2 == rb_sq) ? c : -1;
      queue_job(JOB_ONE_POINT, p_x, p_y, 0, 0, rank);
    end

    // Two one-point tracks 11 and 12 pixels from one confirmed particle
    p_x = 240 * 32;
    p_y = 150 * 32;
    c   = add_particle(ROLE_K1, p_x, p_y);
    void'(add_particle(ROLE_K2, p_x + 11 * 32, p_y));
    void'(add_particle(ROLE_K2, p_x - 12 * 32, p_y));
    intent[job_queue.size()] = c;
    queue_job(JOB_ONE_POINT, p_x - 11 * 32, p_y, 0, 0, 0);
    intent[job_queue.size()] = c;
    queue_job(JOB_ONE_POINT, p_x + 12 * 32, p_y, 0, 0, 0);

    // The nearer of two confirmed particles misses its continuation by more, so it wins only
    // when max_cand keeps it alone
    p_x = 180 * 32;
    p_y = 220 * 32;
    c   = add_particle(ROLE_K1, p_x + 4 * 32, p_y);
    void'(add_particle(ROLE_K2, p_x + 8 * 32, p_y + 70));
    near_index.delete();
    near_index.push_back(c);
    c = add_particle(ROLE_K1, p_x, p_y - 6 * 32);
    void'(add_particle(ROLE_K2, p_x + 10, p_y - 12 * 32));
    intent[job_queue.size()] = (scene.max_cand == 1) ? near_index[0] : c;
    queue_job(JOB_ONE_POINT, p_x, p_y, 0, 0, 0);

    // Established tracks aimed at the same particles
    queue_job(JOB_ESTABLISHED, p_x - 11 * 32, p_y, 352, 0, 0);
    queue_job(JOB_ESTABLISHED, 40 * 32, 40 * 32, 0, 256, 0);
  endtask

  // Count the frame-(k+2) walks of a job, one per near particle or candidate it checks
  function automatic int cost_walks(input job_t query);
    longint near_d[$];
    int     near_i[$];
    longint px;
    longint py;
    longint q2x;
    longint q2y;
    int     c;
    int     walks;
    int     kept;
    px = longint'(query.px);
    py = longint'(query.py);
    if (int'(query.rank) >= scene.max_cand || scene.empty_k2) return 0;
    if (query.kind == JOB_ESTABLISHED) begin
      near_list(ROLE_K1, px + longint'(query.vx), py + longint'(query.vy), r1_sq, near_d, near_i);
      return (near_i.size() < scene.max_cand) ? near_i.size() : scene.max_cand;
    end
    near_list(ROLE_K1, px, py, rb_sq, near_d, near_i);
    walks = 0;
    kept  = 0;
    for (int n = 0; n < near_i.size() && n < NEAR_CAP && kept < scene.max_cand; n++) begin
      c   = near_i[n];
      q2x = 2 * longint'(part_x[ROLE_K1][c]) - px;
      q2y = 2 * longint'(part_y[ROLE_K1][c]) - py;
      walks++;
      if (nearest_k2(q2x, q2y) >= 0) kept++;
    end
    return walks;
  endfunction

  // Lay out 0 to 3 particles a bin in a fixed pattern, move them by a uniform flow into frame
  // k+2, and aim jobs of both kinds at them. Keep only jobs that walk frame k+2 at most once, so
  // that a port never meets two walks of one job.
  task automatic build_walk_layout();
    int   flow_x;
    int   flow_y;
    int   count;
    int   x;
    int   y;
    int   px;
    int   py;
    int   skipped;
    job_t query;
    flow_x = 3 * 32;
    flow_y = 2 * 32;

    // Place the particles of both frames
    for (int by = 0; by < bins_y; by++) begin
      for (int bx = 0; bx < bins_x; bx++) begin
        count = (3 * bx + by * by + by) % 5;
        if (count > 3) count = 0;
        for (int n = 0; n < count; n++) begin
          x = 512 * bx + $urandom_range(511, 0);
          y = 512 * by + $urandom_range(511, 0);
          if (add_particle(ROLE_K1, x, y) < 0) continue;
          x = x + flow_x + $urandom_range(64, 0) - 32;
          y = y + flow_y + $urandom_range(64, 0) - 32;
          void'(add_particle(ROLE_K2, x, y));
        end
      end
    end
    shuffle_role(ROLE_K1);
    shuffle_role(ROLE_K2);
    sort_role(ROLE_K1);
    sort_role(ROLE_K2);

    // Aim a one-point and an established job at every particle
    skipped = 0;
    for (int c = 0; c < role_count[ROLE_K1]; c++) begin
      for (int kind = 0; kind < 2; kind++) begin
        px         = part_x[ROLE_K1][c] - flow_x + $urandom_range(32, 0) - 16;
        py         = part_y[ROLE_K1][c] - flow_y + $urandom_range(32, 0) - 16;
        query      = '0;
        query.kind = (kind == 0) ? JOB_ONE_POINT : JOB_ESTABLISHED;
        query.px   = POS_W'(clamp(px, 0, 32 * (scene.width - 1)));
        query.py   = POS_W'(clamp(py, 0, 32 * (scene.height - 1)));
        query.vx   = (kind == 0) ? '0 : VEL_W'(flow_x);
        query.vy   = (kind == 0) ? '0 : VEL_W'(flow_y);
        if (cost_walks(query) > 1) begin
          skipped++;
          continue;
        end
        queue_job(query.kind, int'(query.px), int'(query.py), int'(query.vx), int'(query.vy), 0);
      end
    end
    $display("[%0d] scenario %s: %0d jobs that walk frame k+2 more than once left out", cycle,
             scene.name, skipped);
  endtask

  // Build two frames of moving particles and the job list
  task automatic build_scene();
    int x_limit;
    int y_limit;
    int n;
    int ax[];
    int ay[];
    int ux[];
    int uy[];
    int slots[4];
    int t;
    int j;
    real centre_x;
    real centre_y;
    real omega;
    job_t query;

    x_limit = 32 * (scene.width - 1);
    y_limit = 32 * (scene.height - 1);
    bins_x  = (scene.width + 15) / 16;
    bins_y  = (scene.height + 15) / 16;
    r1_sq   = radius_sq(scene.r1);
    r2_sq   = radius_sq(scene.r2);
    rb_sq   = radius_sq(scene.rb);
    n       = scene.particles;
    ax      = new[n];
    ay      = new[n];
    ux      = new[n];
    uy      = new[n];
    job_queue.delete();
    intent.delete();
    for (int role = 0; role < ROLES; role++) role_count[role] = 0;

    // Motion of every true particle, random or a solid-body rotation
    centre_x = real'(x_limit) / 2.0;
    centre_y = real'(y_limit) / 2.0;
    omega    = real'(scene.max_disp) / $sqrt(centre_x * centre_x + centre_y * centre_y);
    for (int i = 0; i < n; i++) begin
      ax[i] = $urandom_range(x_limit, 0);
      ay[i] = $urandom_range(y_limit, 0);
      if (scene.rotating) begin
        ux[i] = int'(-(real'(ay[i]) - centre_y) * omega);
        uy[i] = int'((real'(ax[i]) - centre_x) * omega);
      end else begin
        ux[i] = $urandom_range(2 * scene.max_disp, 0) - scene.max_disp;
        uy[i] = $urandom_range(2 * scene.max_disp, 0) - scene.max_disp;
      end
    end

    // Frames k+1 and k+2, with twins and extra strays
    for (int role = 0; role < ROLES; role++) begin
      for (int i = 0; i < n + scene.extras && role_count[role] < STORE_WORDS; i++) begin
        int x;
        int y;
        if (i < n) begin
          x = ax[i] + (role + 1) * ux[i] +
              ((role == ROLE_K2) ? $urandom_range(2 * scene.noise, 0) - scene.noise : 0);
          y = ay[i] + (role + 1) * uy[i] +
              ((role == ROLE_K2) ? $urandom_range(2 * scene.noise, 0) - scene.noise : 0);
        end else begin
          x = $urandom_range(x_limit, 0);
          y = $urandom_range(y_limit, 0);
        end
        if (x < 0 || x > x_limit || y < 0 || y > y_limit) continue;
        if (role_count[role] > 0 && pct_hit(scene.twin_pct) != 0) begin
          j = $urandom_range(role_count[role] - 1, 0);
          x = part_x[role][j];
          y = part_y[role][j];
        end
        part_x[role][role_count[role]] = place_axis(x, x_limit);
        part_y[role][role_count[role]] = place_axis(y, y_limit);
        role_count[role]++;
      end
      shuffle_role(role);
    end

    // Established jobs follow true particles, strays point anywhere including out of the frame
    for (int t_index = 0; t_index < scene.tracks + scene.stray_tracks; t_index++) begin
      query       = '0;
      query.kind  = JOB_ESTABLISHED;
      query.round = ROUND_W'($urandom_range(2, 0));
      query.rank  = pick_rank();
      if (t_index < scene.tracks) begin
        j = t_index % n;
        query.px = POS_W'(clamp(ax[j], 0, x_limit));
        query.py = POS_W'(clamp(ay[j], 0, y_limit));
        query.vx =
            VEL_W'(clamp(ux[j] + $urandom_range(2 * scene.noise, 0) - scene.noise, -1023, 1023));
        query.vy =
            VEL_W'(clamp(uy[j] + $urandom_range(2 * scene.noise, 0) - scene.noise, -1023, 1023));
        if (pct_hit(scene.exact_pct) != 0) begin
          exact_track(query);
        end
      end else begin
        if ($urandom_range(1, 0) != 0) begin
          query.px = POS_W'(($urandom_range(1, 0) != 0) ? $urandom_range(200, 0) :
                            x_limit - $urandom_range(200, 0));
          query.py = POS_W'($urandom_range(y_limit, 0));
        end else begin
          query.px = POS_W'($urandom_range(x_limit, 0));
          query.py = POS_W'(($urandom_range(1, 0) != 0) ? $urandom_range(200, 0) :
                            y_limit - $urandom_range(200, 0));
        end
        query.vx = VEL_W'($urandom_range(2046, 0) - 1023);
        query.vy = VEL_W'($urandom_range(2046, 0) - 1023);
      end
      job_queue.push_back(query);
    end

    // One-point jobs at frame-k positions of true particles and anywhere, mixed in at random
    for (int b = 0; b < scene.one_points + scene.stray_one_points; b++) begin
      query       = '0;
      query.kind  = JOB_ONE_POINT;
      query.round = ROUND_W'($urandom_range(2, 0));
      query.rank  = pick_rank();
      if (b < scene.one_points) begin
        j        = b % n;
        query.px = POS_W'(clamp(ax[j], 0, x_limit));
        query.py = POS_W'(clamp(ay[j], 0, y_limit));
      end else begin
        query.px = POS_W'($urandom_range(x_limit, 0));
        query.py = POS_W'($urandom_range(y_limit, 0));
      end
      if (pct_hit(scene.exact_pct) != 0) begin
        exact_one_point(query);
      end
      if (scene.tracks + scene.stray_tracks == 0) begin
        job_queue.push_back(query);
      end else begin
        job_queue.insert($urandom_range(job_queue.size(), 0), query);
      end
    end
    for (int q = 0; q < job_queue.size(); q++) job_queue[q].track = TRK_W'(q);

    if (scene.directed) build_directed();
    if (scene.walk_layout) build_walk_layout();

    // Slots in a random order, the two spare ones holding frames of their own
    slots = '{0, 1, 2, 3};
    for (int i = 3; i > 0; i--) begin
      j        = $urandom_range(i, 0);
      t        = slots[i];
      slots[i] = slots[j];
      slots[j] = t;
    end
    for (int role = 0; role < ROLES; role++) begin
      role_slot[role] = slots[role];
      write_slot(slots[role], role, role_count[role]);
      sort_role(role);
    end
    write_slot(slots[2], ROLE_K1, role_count[ROLE_K1] / 2);
    write_slot(slots[3], ROLE_K2, role_count[ROLE_K2] / 3);

    ctx_next          = '0;
    ctx_next.frame_k  = FRAME_W'($urandom());
    ctx_next.slot_k1  = SLOT_W'(role_slot[ROLE_K1]);
    ctx_next.slot_k2  = SLOT_W'(role_slot[ROLE_K2]);
    ctx_next.width    = DIM_W'(scene.width);
    ctx_next.height   = DIM_W'(scene.height);
    ctx_next.r1_sq    = DIST_W'(r1_sq);
    ctx_next.r2_sq    = DIST_W'(r2_sq);
    ctx_next.rb_sq    = DIST_W'(rb_sq);
    ctx_next.max_cand = 3'(scene.max_cand);
    ctx_next.empty_k2 = scene.empty_k2;
  endtask

  // Grant one port per slot and head array or record bank in a cycle, as the store does,
  // with the first port after a rotating pointer winning
  function automatic bit same_ram(input ps_req_t a, input ps_req_t b);
    return a.slot == b.slot && a.op == b.op
        && (a.op == PS_HEAD || a.addr[PS_BANK_BITS-1:0] == b.addr[PS_BANK_BITS-1:0]);
  endfunction

  always_comb begin
    int port;
    int other;
    ps_req_ready = offer_ready_r;
    for (int lane = 0; lane < PS_LANES; lane++) begin
      if (answer_due[lane].size() >= STORE_OUTSTANDING) ps_req_ready[lane] = 1'b0;
    end
    for (int step = 0; step < PS_LANES; step++) begin
      port = (conflict_turn_r + step) % PS_LANES;
      if (!(ps_req_valid[port] && ps_req_ready[port])) continue;
      for (int later = step + 1; later < PS_LANES; later++) begin
        other = (conflict_turn_r + later) % PS_LANES;
        if (ps_req_valid[other] && same_ram(ps_req[port], ps_req[other])) begin
          ps_req_ready[other] = 1'b0;
        end
      end
    end
  end

  // Head of the next bin in the same word of four, as the store sends it with a head. A bin past
  // the last bin column of the frame holds anything in the store, so it gets fresh junk here.
  function automatic head_t head_pair(input int slot, input int addr);
    int bx;
    bx = addr & ((1 << BINX_W) - 1);
    if (bx % PS_HEADS_PER_WORD == PS_HEADS_PER_WORD - 1) return '0;
    if (bx + 1 >= bins_x) begin
      junk_pairs++;
      return head_t'($bits(head_t)'($urandom()));
    end
    return head_mem[slot][addr+1];
  endfunction

  // Answer store requests in order, LATENCY cycles after acceptance or, held back, later
  always @(posedge clk) begin
    for (int lane = 0; lane < PS_LANES; lane++) begin
      ps_rsp_t data;
      head_t   pair;
      data = ps_rsp_t'($bits(ps_rsp_t)'({$urandom(), $urandom()}));
      pair = '0;
      if (rst_n && ps_req_valid[lane] && ps_req_ready[lane]) begin
        int slot;
        int addr;
        slot = int'(ps_req[lane].slot);
        addr = int'(ps_req[lane].addr);
        reads[lane]++;
        read_kinds[ps_req[lane].op]++;
        if (slot != role_slot[(lane<PS_LANES/2)?ROLE_K1 : ROLE_K2]) begin
          fail($sformatf("port %0d read slot %0d, which is not the frame of that port", lane, slot
               ));
        end
        if (scene.empty_k2 && slot == role_slot[ROLE_K2]) begin
          fail($sformatf("lane %0d read frame k+2, which stands in empty", lane));
        end
        if (ps_req[lane].op == PS_HEAD) begin
          if ((addr & ((1 << BINX_W) - 1)) >= bins_x || (addr >> BINX_W) >= bins_y) begin
            fail($sformatf(
                 "lane %0d head read of bin (%0d, %0d) outside the frame",
                 lane,
                 addr & ((1 << BINX_W) - 1),
                 addr >> BINX_W
                 ));
          end
          data.head = head_mem[slot][addr];
          pair      = head_pair(slot, addr);
        end else begin
          if (addr >= slot_count[slot]) begin
            fail($sformatf(
                 "lane %0d record read %0d beyond the %0d stored", lane, addr, slot_count[slot]));
          end
          data.rec = rec_mem[slot][addr];
        end
      end
      if (rst_n && ps_req_valid[lane] && ps_req_ready[lane]) begin
        longint due;
        due = cycle + LATENCY - 1;
        if (answer_due[lane].size() > 0 && answer_due[lane][$] >= due)
          due = answer_due[lane][$] + 1;
        if (pct_hit(scene.store_wait_pct) != 0) begin
          due += $urandom_range(3, 1);
          late_answers++;
          if (primed && job_valid && u_dut.lane_job_ready == '0) full_late_answers++;
        end
        answer_data[lane].push_back(data);
        answer_pair[lane].push_back(pair);
        answer_due[lane].push_back(due);
      end
      if (!rst_n) begin
        answer_data[lane].delete();
        answer_pair[lane].delete();
        answer_due[lane].delete();
      end

      // Drive junk on the pair between answers, which the lane must not take
      rsp_valid_r[lane] <= 1'b0;
      rsp_pair_r[lane]  <= head_t'($bits(head_t)'($urandom()));
      if (answer_due[lane].size() > 0 && answer_due[lane][0] <= cycle) begin
        void'(answer_due[lane].pop_front());
        rsp_data_r[lane]  <= answer_data[lane].pop_front();
        rsp_pair_r[lane]  <= answer_pair[lane].pop_front();
        rsp_valid_r[lane] <= 1'b1;
      end
      offer_ready_r[lane] <= 1'(pct_hit(scene.store_ready_pct));
      if (rst_n && ps_req_valid[lane]) begin
        busy_cycles[lane]++;
      end
    end
    conflict_turn_r <= (conflict_turn_r + 1) % PS_LANES;
    if (rst_n && primed && job_valid && !job_ready) begin
      if (u_dut.lane_job_ready == '0) full_cycles++;
      else reopen_cycles++;
    end
    if (rst_n && (ps_req_valid & offer_ready_r & ~ps_req_ready) != '0) begin
      conflict_cycles++;
    end
  end

  assign ps_rsp_valid = rsp_valid_r;
  assign ps_rsp       = rsp_data_r;
  assign ps_rsp_pair  = rsp_pair_r;

  // Check that a read follows the answer it depends on in the next cycle
  function automatic void time_read(input int port, input string what);
    longint gap;
    gap = cycle - watch[port].answered;
    timed_reads++;
    if (gap != 1) begin
      late_reads++;
      fail($sformatf(
           "port %0d %s read %0d sent %0d cycles after the answer it follows, want 1",
           port,
           what,
           watch[port].addr,
           gap
           ));
    end
  endfunction

  // Take an answer into the walk of its port
  function automatic void watch_answer(input int port, input ps_rsp_t data, input head_t pair);
    int bx;
    if (!watch[port].waiting) begin
      fail($sformatf("port %0d answer with no read of its walk unanswered", port));
      return;
    end
    watch[port].waiting  = 1'b0;
    watch[port].answered = cycle;
    if (watch[port].op == PS_HEAD) begin
      bx                      = watch[port].addr & ((1 << BINX_W) - 1);
      watch[port].pair_valid  = (bx % PS_HEADS_PER_WORD != PS_HEADS_PER_WORD - 1);
      watch[port].pair        = pair;
      watch[port].next_record = data.head.nonempty ? int'(data.head.index) : -1;
    end else begin
      watch[port].next_record = (int'(data.rec.next) < watch[port].addr) ? int'(data.rec.next) : -1;
    end
  endfunction

  // Place a read in the walk of its port: the next record of a list, a record or skip taken
  // from the pair, the next head of its row or the first of the next row, or the first read of
  // a new walk
  function automatic void watch_read(input int port, input ps_req_t req);
    int addr;
    int hx;
    int hy;
    bit k1;
    bit fresh;
    addr  = int'(req.addr);
    hx    = addr & ((1 << BINX_W) - 1);
    hy    = addr >> BINX_W;
    k1    = (port < PS_LANES / 2);
    fresh = 1'b0;
    if (watch[port].waiting) begin
      fail($sformatf("port %0d read %0d sent while the read before it is unanswered", port, addr));
    end
    watch[port].op   = req.op;
    watch[port].addr = addr;

    if (!watch[port].open) begin
      fresh = 1'b1;
    end else if (watch[port].next_record >= 0) begin
      if (req.op == PS_REC && addr == watch[port].next_record) begin
        time_read(port, "record");
      end else begin
        fail($sformatf(
             "port %0d read %0d op %0d does not follow record %0d of its list",
             port,
             addr,
             req.op,
             watch[port].next_record
             ));
      end
    end else if (req.op == PS_REC) begin
      if (watch[port].pair_valid && watch[port].pair.nonempty
          && addr == int'(watch[port].pair.index)) begin
        pair_records++;
        time_read(port, "pair record");
        watch[port].bx         = watch[port].bx + 1;
        watch[port].pair_valid = 1'b0;
      end else begin
        fail($sformatf("port %0d record read %0d follows no answer of its walk", port, addr));
      end
    end else if (hy == watch[port].by && hx > watch[port].bx) begin
      if (watch[port].head_by == hy && watch[port].head_bx == hx - 1
          && (hx - 1) % PS_HEADS_PER_WORD != PS_HEADS_PER_WORD - 1) begin
        pair_rereads++;
        fail($sformatf(
             "port %0d head read of bin (%0d, %0d) right after that of bin (%0d, %0d), whose answer carried it",
             port,
             hx,
             hy,
             hx - 1,
             hy
             ));
      end
      if (hx == watch[port].bx + 2 && watch[port].pair_valid && !watch[port].pair.nonempty) begin
        pair_skips++;
      end else if (hx != watch[port].bx + 1) begin
        fail($sformatf(
             "port %0d head read of bin (%0d, %0d) skips a bin after bin (%0d, %0d)",
             port,
             hx,
             hy,
             watch[port].bx,
             hy
             ));
      end
      if (watch[port].bx % PS_HEADS_PER_WORD == PS_HEADS_PER_WORD - 1) word_end_heads++;
      time_read(port, "head");
    end else if (hy > watch[port].by && !k1 && hy == watch[port].by + 1
                 && hx == watch[port].first_bx) begin
      row_chains++;
      time_read(port, "next row head");
    end else if (hy > watch[port].by && k1) begin
      // Leave the first head of a row of a frame-(k+1) walk untimed, because the lane clips
      // that row to the circle in an arithmetic step before it reads
      row_starts++;
      if (row_start_gap_min < 0 || cycle - watch[port].answered < row_start_gap_min) begin
        row_start_gap_min = cycle - watch[port].answered;
      end
      if (cycle - watch[port].answered > row_start_gap_max) begin
        row_start_gap_max = cycle - watch[port].answered;
      end
    end else if (k1) begin
      fail($sformatf(
           "port %0d head read of bin (%0d, %0d) goes back from bin (%0d, %0d) in one walk",
           port,
           hx,
           hy,
           watch[port].bx,
           watch[port].by
           ));
    end else begin
      fresh = 1'b1;
    end

    // Open a walk at its first head, or move to the bin just read
    if (fresh) begin
      watched_walks++;
      if (req.op != PS_HEAD) begin
        fail($sformatf("port %0d walk starts with record read %0d", port, addr));
      end
      watch[port].open     = 1'b1;
      watch[port].first_bx = hx;
    end
    if (req.op == PS_HEAD) begin
      watch[port].bx      = hx;
      watch[port].by      = hy;
      watch[port].head_bx = hx;
      watch[port].head_by = hy;
    end
    watch[port].pair_valid = (req.op == PS_REC) && watch[port].pair_valid;
    watch[port].waiting    = 1'b1;
  endfunction

  // Follow the walks of a job in flight alone, restarting them at each new job
  always @(posedge clk) begin
    if (!rst_n || !scene.serial) begin
      for (int port = 0; port < PS_LANES; port++) begin
        watch[port].open    = 1'b0;
        watch[port].waiting = 1'b0;
      end
    end else begin
      if (!abort && job_valid && job_ready) begin
        for (int port = 0; port < PS_LANES; port++) begin
          if (watch[port].waiting) fail($sformatf("job taken with port %0d read unanswered", port));
          watch[port].open    = 1'b0;
          watch[port].waiting = 1'b0;
        end
      end
      for (int port = 0; port < PS_LANES; port++) begin
        if (rsp_valid_r[port]) watch_answer(port, rsp_data_r[port], rsp_pair_r[port]);
        if (ps_req_valid[port] && ps_req_ready[port]) watch_read(port, ps_req[port]);
      end
    end
  end

  // Offer queued jobs
  always @(posedge clk) begin
    bit offer;
    cycle        <= cycle + 1;
    reset_cycles <= rst_n ? 0 : reset_cycles + 1;
    if (!rst_n && reset_cycles > 0 && job_ready) begin
      fail("job port ready in reset");
    end
    // A job taken in an abort cycle is dropped inside the unit
    if (rst_n && !abort && job_valid && job_ready) begin
      jobs_accepted++;
      primed = 1'b1;
      if (first_job_cycle < 0) first_job_cycle = cycle;
      if (job.kind == JOB_ESTABLISHED) begin
        claim_exp[int'(job.track)] = expect_established(job);
      end else begin
        claim_exp[int'(job.track)] = expect_one_point(job);
      end
      job_valid <= 1'b0;
    end
    offer = !job_valid || (rst_n && job_ready);
    if (scene.serial && claim_exp.size() > 0) offer = 1'b0;
    if (abort) begin
      job_valid <= 1'b0;
    end else if (offer && !hold_jobs && job_queue.size() > 0 && pct_hit(scene.job_pct) != 0) begin
      job       <= job_queue.pop_front();
      job_valid <= 1'b1;
    end
  end

  // Check every result against the reference
  always @(posedge clk) begin
    claim_ready <= 1'(pct_hit(scene.out_ready_pct));
    abort_last  <= abort;
    if (rst_n && abort_last && claim_valid) begin
      fail("claim offered in the cycle after an abort");
    end

    // The receiver drops a claim taken in an abort cycle
    if (rst_n && !abort && claim_valid && claim_ready) begin
      claims_seen++;
      last_result_cycle = cycle;
      if (!claim_exp.exists(int'(claim.track))) begin
        fail($sformatf("claim for track %0d, which has no job in flight", claim.track));
      end else begin
        claim_exp_t want;
        want = claim_exp[int'(claim.track)];
        claim_exp.delete(int'(claim.track));
        kind_seen[want.kind]++;
        if (want.has_cand) claims_with_cand++;
        if (claim.round != want.round || claim.rank != want.rank || claim.has_cand != want.has_cand
            || (want.has_cand && (claim.particle != want.particle || claim.key != want.key))) begin
          fail($sformatf(
               "%s track %0d rank %0d: got has_cand %0d particle %0d key 0x%0h, want %0d %0d 0x%0h",
               (want.kind == JOB_ONE_POINT) ? "one-point" : "established",
               claim.track,
               claim.rank,
               claim.has_cand,
               claim.particle,
               claim.key,
               want.has_cand,
               want.particle,
               want.key
               ));
        end
        if (intent.exists(int'(claim.track))) begin
          if ((intent[int'(claim.track)] < 0) ? want.has_cand
              : (!want.has_cand || int'(want.particle) != intent[int'(claim.track)])) begin
            fail($sformatf(
                 "directed track %0d: reference gives %0d particle %0d, case wants %0d",
                 claim.track,
                 want.has_cand,
                 want.particle,
                 intent[int'(claim.track)]
                 ));
          end
        end
      end
    end
  end

  // Results must hold still under back-pressure
  logic   claim_held;
  claim_t claim_last;

  always @(posedge clk) begin
    if (rst_n && !abort && claim_held && (!claim_valid || claim != claim_last)) begin
      fail("claim changed or vanished while held back");
    end
    claim_held <= rst_n && !abort && claim_valid && !claim_ready;
    claim_last <= claim;
  end

  // A job in flight keeps the unit busy
  always @(negedge clk) begin
    if (rst_n && claim_exp.size() > 0 && idle) begin
      fail($sformatf("idle with %0d results outstanding", claim_exp.size()));
    end
  end

  // Report the verdict of the run and stop
  task automatic finish_run();
    if (errors == 0) begin
      $display("apv_search_tb: PASS");
    end else begin
      $display("apv_search_tb: FAIL, %0d errors", errors);
    end
    $finish;
  endtask

  // Run one scenario to the end
  task automatic run_scenario(input scenario_t setting);
    longint start_cycle;
    longint limit;
    longint span;
    longint all_reads;
    int     errors_before;
    int     dropped;
    scene = setting;
    void'($urandom(scene.seed));
    errors_before = errors;
    hold_jobs = 1'b1;
    $display(
        "[%0d] scenario %s: %0dx%0d, %0d particles, %0d established and %0d one-point jobs, max_cand %0d",
        cycle, scene.name, scene.width, scene.height, scene.particles + scene.extras,
        scene.tracks + scene.stray_tracks, scene.one_points + scene.stray_one_points,
        scene.max_cand);
    build_scene();
    $display(
        "[%0d] scenario %s: r1_sq %0d r2_sq %0d rb_sq %0d, frames of %0d/%0d particles, %0d jobs",
        cycle, scene.name, r1_sq, r2_sq, rb_sq, role_count[ROLE_K1], role_count[ROLE_K2],
        job_queue.size());
    jobs_accepted     = 0;
    claims_seen       = 0;
    claims_with_cand  = 0;
    kind_seen         = '{0, 0};
    first_job_cycle   = -1;
    last_result_cycle = -1;
    dropped           = 0;
    conflict_cycles   = 0;
    late_answers      = 0;
    full_cycles       = 0;
    full_late_answers = 0;
    reopen_cycles     = 0;
    primed            = 1'b0;
    junk_pairs        = 0;
    watched_walks     = 0;
    timed_reads       = 0;
    late_reads        = 0;
    pair_rereads      = 0;
    row_starts        = 0;
    row_start_gap_min = -1;
    row_start_gap_max = 0;
    row_chains        = 0;
    pair_records      = 0;
    pair_skips        = 0;
    word_end_heads    = 0;
    for (int lane = 0; lane < PS_LANES; lane++) begin
      reads[lane]       = 0;
      busy_cycles[lane] = 0;
    end
    read_kinds  = '{0, 0};
    start_cycle = cycle;
    limit       = 1000 * longint'(job_queue.size()) + 4000;

    // Offer the first job in the cycle that the new context appears, before its radii settle
    @(negedge clk);
    ctx = ctx_next;
    if (job_queue.size() > 0) begin
      job       = job_queue.pop_front();
      job_valid = 1'b1;
      #0;
      if (!job_ready) fail("job port not ready in the cycle the context changes");
    end
    @(negedge clk);
    hold_jobs = 1'b0;

    while (job_queue.size() > 0 || job_valid || claim_exp.size() > 0) begin
      @(posedge clk);
      if (scene.abort_at > 0 && cycle - start_cycle == scene.abort_at) begin
        bit claim_met;
        bit job_met;

        // Abort once a claim is waiting and a job is on offer, so that both meet it
        @(negedge clk);
        for (int spin = 0; spin < 2000 && !(claim_valid && job_valid && job_ready); spin++) begin
          @(negedge clk);
        end
        claim_met   = claim_valid;
        job_met     = job_valid && job_ready;
        abort       = 1'b1;
        claim_ready = 1'b1;
        @(negedge clk);
        abort     = 1'b0;
        hold_jobs = 1'b1;
        dropped   = claim_exp.size();
        claim_exp.delete();
        $display(
            "[%0d] scenario %s: abort dropped %0d jobs in flight, claim taken in the abort cycle %0d, job taken %0d",
            cycle, scene.name, dropped, claim_met, job_met);
        if (!claim_met || !job_met) fail("abort did not meet both a claim and a job");
        // Stale answers still come in, each no later than three cycles past its due cycle
        for (int spin = 0; spin < 4 * STORE_OUTSTANDING * (LATENCY + 3) && !idle; spin++) begin
          @(posedge clk);
        end
        if (!idle) fail("not idle after abort once the store has answered");
        hold_jobs = 1'b0;
      end
      if (scene.reset_at > 0 && cycle - start_cycle == scene.reset_at) begin
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        dropped = claim_exp.size();
        claim_exp.delete();
        rst_n <= 1'b1;
        $display("[%0d] scenario %s: reset dropped %0d jobs in flight", cycle, scene.name, dropped);
        @(posedge clk);
        if (!idle) fail("not idle in the first cycle after reset");
      end
      if (cycle - start_cycle > limit) begin
        fail($sformatf(
             "time-out with %0d queued and %0d claims outstanding",
             job_queue.size(),
             claim_exp.size()
             ));
        break;
      end
      if ((cycle - start_cycle) % 50000 == 0) begin
        $display("[%0d] scenario %s: %0d jobs accepted, %0d claims checked", cycle, scene.name,
                 jobs_accepted, claims_seen);
      end
    end

    repeat (4) @(posedge clk);
    if (!idle) fail("not idle after the last result");
    $display(
        "[%0d] scenario %s: %0d claims (%0d established, %0d one-point, %0d with a candidate), %0d errors",
        cycle, scene.name, claims_seen, kind_seen[JOB_ESTABLISHED], kind_seen[JOB_ONE_POINT],
        claims_with_cand, errors - errors_before);
    all_reads = 0;
    for (int port = 0; port < PS_LANES; port++) all_reads += reads[port];
    $display(
        "[%0d] scenario %s: reads head %0d rec %0d, port requests held %0d/%0d/%0d/%0d cycles, %0d conflict cycles, %0d late answers",
        cycle, scene.name, read_kinds[PS_HEAD], read_kinds[PS_REC], busy_cycles[0], busy_cycles[1],
        busy_cycles[2], busy_cycles[3], conflict_cycles, late_answers);
    if (scene.fill) begin
      $display(
          "[%0d] scenario %s: every context busy in %0d cycles, %0d late answers among them, port closed behind a freed context in %0d",
          cycle, scene.name, full_cycles, full_late_answers, reopen_cycles);
      if (full_cycles == 0) fail("no cycle had every context of both lanes busy");
      if (full_late_answers == 0) fail("no late store answer while every context was busy");
      if (reopen_cycles == 0) fail("no context freed while the job port was full");
    end
    if (scene.serial) begin
      $display(
          "[%0d] scenario %s: %0d walks, %0d reads timed from the answer they follow, %0d of them late, %0d head reads of a bin that came as a pair",
          cycle, scene.name, watched_walks, timed_reads, late_reads, pair_rereads);
      $display(
          "[%0d] scenario %s: %0d records and %0d skips taken from pairs, %0d heads read past a word end, %0d next rows chained, %0d pairs of junk past the last bin column",
          cycle, scene.name, pair_records, pair_skips, word_end_heads, row_chains, junk_pairs);
      $display(
          "[%0d] scenario %s: %0d row starts of frame-(k+1) walks left untimed, %0d to %0d cycles after their answers",
          cycle, scene.name, row_starts, row_start_gap_min, row_start_gap_max);
      if (late_reads > 0) begin
        fail($sformatf("%0d reads of a walk came late", late_reads));
      end
      if (pair_rereads > 0) begin
        fail($sformatf("%0d head reads of a bin that came as a pair", pair_rereads));
      end
      if (timed_reads == 0 || row_chains == 0) begin
        fail("no read timed from its answer, or no next row chained");
      end
      if (pair_records == 0 || pair_skips == 0) begin
        fail("no record or empty bin taken from a pair");
      end
      if (word_end_heads == 0 || junk_pairs == 0) begin
        fail("no head read past a word end, or no pair past the last bin column");
      end
    end
    if (scene.measure && first_job_cycle >= 0) begin
      span = last_result_cycle - first_job_cycle + 1;
      $display(
          "[%0d] scenario %s: MEASURE %0d jobs in %0d cycles, %.2f cycles per job, %.2f reads per job (k+1 %0d, k+2 %0d)",
          cycle, scene.name, claims_seen, span, real'(span) / real'(claims_seen),
          real'(all_reads) / real'(claims_seen), reads[0] + reads[1], reads[2] + reads[3]);
    end
  endtask

  function automatic scenario_t base_scenario(input string name, input int unsigned seed);
    scenario_t s;
    s.name             = name;
    s.seed             = seed;
    s.width            = 160;
    s.height           = 96;
    s.r1               = 7'h14;
    s.r2               = 7'h0A;
    s.rb               = 7'h22;
    s.max_cand         = 4;
    s.particles        = 120;
    s.extras           = 30;
    s.max_disp         = 320;
    s.noise            = 40;
    s.tracks           = 120;
    s.stray_tracks     = 40;
    s.one_points       = 60;
    s.stray_one_points = 20;
    s.rank_pct         = 25;
    s.fixed_rank       = -1;
    s.edge_pct         = 20;
    s.twin_pct         = 5;
    s.store_ready_pct  = 70;
    s.store_wait_pct   = 0;
    s.out_ready_pct    = 60;
    s.job_pct          = 80;
    s.exact_pct        = 15;
    s.abort_at         = 0;
    s.reset_at         = 0;
    s.empty_k2         = 1'b0;
    s.rotating         = 1'b0;
    s.directed         = 1'b0;
    s.measure          = 1'b0;
    s.fill             = 1'b0;
    s.serial           = 1'b0;
    s.walk_layout      = 1'b0;
    return s;
  endfunction

  // Full frame at the linking-time density: 0.00625 particles per pixel, rotation up to 20 pixels
  function automatic scenario_t density_scenario(input string name, input int unsigned seed);
    scenario_t s;
    s                  = base_scenario(name, seed);
    s.width            = 1280;
    s.height           = 1024;
    s.particles        = 8192;
    s.extras           = 0;
    s.max_disp         = 640;
    s.noise            = 0;
    s.rotating         = 1'b1;
    s.tracks           = 0;
    s.stray_tracks     = 0;
    s.one_points       = 0;
    s.stray_one_points = 0;
    s.fixed_rank       = 0;
    s.edge_pct         = 0;
    s.twin_pct         = 0;
    s.exact_pct        = 0;
    s.store_ready_pct  = 100;
    s.out_ready_pct    = 100;
    s.job_pct          = 100;
    s.measure          = 1'b1;
    return s;
  endfunction

  initial begin
    scenario_t s;
    string     run;
    if (!$value$plusargs("run=%s", run)) run = "main";
    errors          = 0;
    cycle           = 0;
    reset_cycles    = 0;
    rst_n           = 1'b0;
    abort           = 1'b0;
    abort_last      = 1'b0;
    hold_jobs       = 1'b1;
    job_valid       = 1'b0;
    job             = '0;
    ctx             = '0;
    claim_ready     = 1'b0;
    conflict_turn_r = 0;
    scene           = base_scenario("reset", 32'd1);
    $display("apv_search_tb: run %s, %0d contexts per lane, store latency %0d", run, CONTEXTS,
             LATENCY);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Fill every context of both lanes with one-point jobs while the store answers late
    if (run == "busy_late") begin
      s                  = base_scenario("busy_late", 32'h0B5F);
      s.rb               = 7'h24;
      s.particles        = 400;
      s.max_disp         = 200;
      s.noise            = 60;
      s.r2               = 7'h0F;
      s.tracks           = 0;
      s.stray_tracks     = 0;
      s.one_points       = 300;
      s.stray_one_points = 60;
      s.rank_pct         = 30;
      s.store_ready_pct  = 100;
      s.store_wait_pct   = 60;
      s.out_ready_pct    = 25;
      s.job_pct          = 100;
      s.fill             = 1'b1;
      run_scenario(s);
      finish_run();
    end else if (run != "main") begin
      $display("apv_search_tb: FAIL, unknown run %s", run);
      $finish;
    end

    // Hand-placed one-point cases at rb = 24 pixels, for every max_cand
    for (int cap = 1; cap <= 4; cap++) begin
      s = base_scenario($sformatf("one_point_directed_cap%0d", cap), 32'h0D1 + cap);
      s.width = 320;
      s.height = 256;
      s.rb = 7'h24;
      s.max_cand = cap;
      s.particles = 0;
      s.extras = 0;
      s.tracks = 0;
      s.stray_tracks = 0;
      s.one_points = 0;
      s.stray_one_points = 0;
      s.directed = 1'b1;
      run_scenario(s);
    end

    // One job at a time on a known bin layout, with every walk read timed from its answer
    s                  = base_scenario("walk_timing", 32'h3A1C);
    s.width            = 200;
    s.height           = 160;
    s.r1               = 7'h17;
    s.r2               = 7'h17;
    s.rb               = 7'h24;
    s.max_cand         = 1;
    s.particles        = 0;
    s.extras           = 0;
    s.tracks           = 0;
    s.stray_tracks     = 0;
    s.one_points       = 0;
    s.stray_one_points = 0;
    s.edge_pct         = 0;
    s.twin_pct         = 0;
    s.exact_pct        = 0;
    s.store_ready_pct  = 100;
    s.out_ready_pct    = 100;
    s.job_pct          = 100;
    s.serial           = 1'b1;
    s.walk_layout      = 1'b1;
    run_scenario(s);

    // Both kinds mixed, bin edges, twins and border tracks
    s           = base_scenario("mixed_edges", 32'h0ED6E5);
    s.r1        = 7'h17;
    s.edge_pct  = 35;
    s.twin_pct  = 10;
    s.particles = 160;
    run_scenario(s);

    // Crowded one-point searches at rb = 24 pixels, where the cap of 8 near particles binds
    s                  = base_scenario("one_point_crowded", 32'h0C7A);
    s.rb               = 7'h24;
    s.particles        = 400;
    s.max_disp         = 200;
    s.noise            = 60;
    s.r2               = 7'h0F;
    s.tracks           = 0;
    s.stray_tracks     = 0;
    s.one_points       = 200;
    s.stray_one_points = 60;
    s.rank_pct         = 50;
    run_scenario(s);

    // One candidate per track
    s          = base_scenario("max_cand_1", 32'h0C1);
    s.max_cand = 1;
    s.r1       = 7'h17;
    run_scenario(s);

    // Two and three candidates, frame not a whole number of bins
    s              = base_scenario("odd_frame_cap2", 32'h0DDF);
    s.width        = 100;
    s.height       = 72;
    s.particles    = 90;
    s.stray_tracks = 80;
    s.r1           = 7'h17;
    s.max_cand     = 2;
    run_scenario(s);

    s          = base_scenario("cap3", 32'h0CA3);
    s.max_cand = 3;
    s.rb       = 7'h24;
    run_scenario(s);

    // Tiny radii, including a zero squared radius for r2
    s          = base_scenario("tiny_radii", 32'h0717);
    s.r1       = 7'h0A;
    s.r2       = 7'h40;
    s.rb       = 7'h12;
    s.max_cand = 2;
    s.twin_pct = 20;
    s.noise    = 0;
    run_scenario(s);

    // Full back-pressure mix and an abort in mid-flight, with answers held back
    s                 = base_scenario("abort_midway", 32'h0AB0);
    s.store_ready_pct = 40;
    s.store_wait_pct  = 30;
    s.out_ready_pct   = 30;
    s.abort_at        = 300;
    run_scenario(s);

    // Answers later than the read latency, in bursts that fill the read queue
    s                 = base_scenario("store_waits", 32'h0A17);
    s.store_ready_pct = 90;
    s.store_wait_pct  = 40;
    s.rb              = 7'h24;
    run_scenario(s);

    // Reset in mid-traffic, then a job in the first cycle after it
    s                 = base_scenario("reset_midway", 32'h0E5E7);
    s.store_ready_pct = 60;
    s.reset_at        = 500;
    run_scenario(s);

    // Frame k+2 stands in empty at the end of a run
    s          = base_scenario("empty_k2", 32'h0E2);
    s.empty_k2 = 1'b1;
    run_scenario(s);

    // Work again straight after the abort
    s = base_scenario("after_abort", 32'h0AF7);
    run_scenario(s);

    // Random scenes with heavy store back-pressure
    for (int n = 0; n < 3; n++) begin
      s                 = base_scenario($sformatf("random_%0d", n), 32'h5EED0 + n);
      s.max_cand        = 1 + n;
      s.store_ready_pct = 35 + 20 * n;
      s.store_wait_pct  = 10 * n;
      s.out_ready_pct   = 50;
      s.rank_pct        = 40;
      s.rb              = 7'h20 + 7'(2 * n);
      run_scenario(s);
    end

    // Start of a run: 8,192 one-point tracks at rank 0
    s            = density_scenario("density_one_point", 32'h0DE7);
    s.one_points = 8192;
    run_scenario(s);

    // Re-searches after an eviction
    s            = density_scenario("density_one_point_rank1", 32'h0DE8);
    s.one_points = 2048;
    s.fixed_rank = 1;
    run_scenario(s);

    // Start of a run at the largest legal radii
    s            = density_scenario("density_one_point_widest", 32'h0DE9);
    s.r1         = 7'h17;
    s.r2         = 7'h17;
    s.rb         = 7'h24;
    s.one_points = 8192;
    run_scenario(s);

    // Steady linking: 8,192 established tracks
    s        = density_scenario("density_established", 32'h0DE5);
    s.tracks = 8192;
    s.noise  = 16;
    run_scenario(s);

    // Both kinds with the store port free three cycles in four
    s                 = density_scenario("density_contended", 32'h0DE6);
    s.tracks          = 2048;
    s.one_points      = 512;
    s.fixed_rank      = -1;
    s.store_ready_pct = 75;
    s.out_ready_pct   = 80;
    s.measure         = 1'b0;
    run_scenario(s);

    finish_run();
  end

endmodule
