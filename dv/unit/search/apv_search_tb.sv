// Search unit testbench

module apv_search_tb #(
    parameter int unsigned CONTEXTS = apv_search_pkg::SEARCH_CONTEXTS
);

  import apv_pkg::*;

  localparam int unsigned PS_LANES = 2;
  localparam int unsigned STORE_WORDS = 8192;
  localparam int unsigned ROLES = 3;
  localparam int unsigned ROLE_K = 0;
  localparam int unsigned ROLE_K1 = 1;
  localparam int unsigned ROLE_K2 = 2;
  localparam int unsigned NO_MATCH = 65536;
  localparam int unsigned BIRTH_TAGS = 1 << JOB_TAG_W;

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
    int          births;
    int          edge_pct;
    int          twin_pct;
    int          linked_pct;
    int          store_ready_pct;
    int          out_ready_pct;
    int          job_pct;
    int          exact_pct;
    int          abort_at;
    int          reset_at;
    bit          empty_k2;
    bit          measure;
  } scenario_t;

  // Expected track result
  typedef struct {
    bit                 has_cand;
    logic [PART_W-1:0]  particle;
    logic [KEY_W-1:0]   key;
    logic [ROUND_W-1:0] round;
    logic [RANK_W-1:0]  rank;
  } claim_exp_t;

  logic                      clk;
  logic                      rst_n;

  link_ctx_t                 ctx;
  logic                      abort;
  logic                      idle;
  logic                      job_valid;
  logic                      job_ready;
  job_t                      job;
  logic                      claim_valid;
  logic                      claim_ready;
  claim_t                    claim;
  logic                      birth_valid;
  logic                      birth_ready;
  birth_t                    birth;

  logic       [PS_LANES-1:0] ps_req_valid;
  logic       [PS_LANES-1:0] ps_req_ready;
  ps_req_t    [PS_LANES-1:0] ps_req;
  logic       [PS_LANES-1:0] ps_rsp_valid;
  ps_rsp_t    [PS_LANES-1:0] ps_rsp;

  // Store contents, every slot and word
  head_t                     head_mem          [      SLOTS] [STORE_WORDS];
  prec_t                     rec_mem           [      SLOTS] [STORE_WORDS];
  bit                        linked_mem        [      SLOTS] [STORE_WORDS];
  int                        slot_count        [      SLOTS];

  // Particles of frames k, k+1 and k+2 as the model sees them
  int                        role_slot         [      ROLES];
  int                        role_count        [      ROLES];
  int                        part_x            [      ROLES] [STORE_WORDS];
  int                        part_y            [      ROLES] [STORE_WORDS];
  int                        part_amp          [      ROLES] [STORE_WORDS];
  bit                        part_sat          [      ROLES] [STORE_WORDS];
  bit                        part_fallback     [      ROLES] [STORE_WORDS];
  bit                        part_linked       [STORE_WORDS];

  // Radii and limits of the running scenario
  scenario_t                 scene;
  longint                    r1_sq;
  longint                    r2_sq;
  longint                    rb_sq;
  int                        bins_x;
  int                        bins_y;

  // Job queue and expectations
  job_t                      job_queue         [          $];
  claim_exp_t                claim_exp         [int];
  birth_t                    birth_exp         [int];
  bit                        tag_busy          [ BIRTH_TAGS];
  int                        jobs_accepted;
  int                        claims_seen;
  int                        births_seen;
  int                        births_found;
  int                        claims_with_cand;
  int                        errors;
  bit                        hold_jobs;
  longint                    cycle;
  int                        reset_cycles;
  longint                    first_job_cycle;
  longint                    last_result_cycle;
  longint                    reads             [   PS_LANES];
  longint                    read_kinds        [          4];
  longint                    busy_cycles       [   PS_LANES];

  // Store port pipelines
  logic       [PS_LANES-1:0] stage0_valid;
  ps_rsp_t    [PS_LANES-1:0] stage0_data;
  logic       [PS_LANES-1:0] stage1_valid;
  ps_rsp_t    [PS_LANES-1:0] stage1_data;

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
      .o_birth_valid (birth_valid),
      .i_birth_ready (birth_ready),
      .o_birth       (birth),
      .o_ps_req_valid(ps_req_valid),
      .i_ps_req_ready(ps_req_ready),
      .o_ps_req      (ps_req),
      .i_ps_rsp_valid(ps_rsp_valid),
      .i_ps_rsp      (ps_rsp)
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

  // Nearest frame-(k+2) particle within r2 of a point, -1 when none
  function automatic longint nearest_k2(input longint qx, input longint qy);
    longint best;
    longint d;
    best = -1;
    if (scene.empty_k2) return best;
    for (int j = 0; j < role_count[ROLE_K2]; j++) begin
      d = dist2(part_x[ROLE_K2][j], part_y[ROLE_K2][j], qx, qy);
      if (d <= r2_sq && (best < 0 || d < best)) begin
        best = d;
      end
    end
    return best;
  endfunction

  // Expected claim of a track job, from the ranked list
  function automatic claim_exp_t expect_track(input job_t query);
    claim_exp_t result;
    longint     q1x;
    longint     q1y;
    longint     d;
    longint     kept_d [$];
    int         kept_i [$];
    longint     keys   [$];
    int         order  [$];
    int         place;
    longint     cost;
    longint     q2x;
    longint     q2y;
    q1x = longint'(query.px) + longint'(query.vx);
    q1y = longint'(query.py) + longint'(query.vy);

    for (int i = 0; i < role_count[ROLE_K1]; i++) begin
      d = dist2(part_x[ROLE_K1][i], part_y[ROLE_K1][i], q1x, q1y);
      if (d <= r1_sq) begin
        place = 0;
        while (place < kept_d.size() && pair_less(
            kept_d[place], kept_i[place], d, i
        )) begin
          place++;
        end
        kept_d.insert(place, d);
        kept_i.insert(place, i);
        if (kept_d.size() > scene.max_cand) begin
          void'(kept_d.pop_back());
          void'(kept_i.pop_back());
        end
      end
    end

    for (int n = 0; n < kept_i.size(); n++) begin
      q2x  = 3 * longint'(part_x[ROLE_K1][kept_i[n]]) - 2 * longint'(query.px) - longint'(query.vx);
      q2y  = 3 * longint'(part_y[ROLE_K1][kept_i[n]]) - 2 * longint'(query.py) - longint'(query.vy);
      cost = nearest_k2(q2x, q2y);
      keys.push_back((cost >= 0) ? cost : NO_MATCH + kept_d[n]);
    end

    for (int n = 0; n < kept_i.size(); n++) begin
      place = 0;
      while (place < order.size() && pair_less(
          keys[order[place]], kept_i[order[place]], keys[n], kept_i[n]
      )) begin
        place++;
      end
      order.insert(place, n);
    end

    result.round    = query.round;
    result.rank     = query.rank;
    result.has_cand = (int'(query.rank) < order.size());
    result.particle = '0;
    result.key      = '0;
    if (result.has_cand) begin
      result.particle = PART_W'(kept_i[order[query.rank]]);
      result.key      = KEY_W'(keys[order[query.rank]]);
    end
    return result;
  endfunction

  // Expected birth: nearest free frame-k orphan whose continuation is met in frame k+2
  function automatic birth_t expect_birth(input job_t query);
    birth_t result;
    longint best_d;
    int     best_i;
    longint d;
    longint cx;
    longint cy;
    cx     = longint'(query.px);
    cy     = longint'(query.py);
    best_d = -1;
    best_i = 0;
    for (int o = 0; o < role_count[ROLE_K]; o++) begin
      if (part_linked[o]) continue;
      d = dist2(part_x[ROLE_K][o], part_y[ROLE_K][o], cx, cy);
      if (d > rb_sq) continue;
      if (best_d >= 0 && !pair_less(d, o, best_d, best_i)) continue;
      if (nearest_k2(2 * cx - part_x[ROLE_K][o], 2 * cy - part_y[ROLE_K][o]) >= 0) begin
        best_d = d;
        best_i = o;
      end
    end
    result       = '0;
    result.tag   = query.tag;
    result.found = (best_d >= 0);
    if (result.found) begin
      result.orphan   = PART_W'(best_i);
      result.ox       = POS_W'(part_x[ROLE_K][best_i]);
      result.oy       = POS_W'(part_y[ROLE_K][best_i]);
      result.amp      = AMP_W'(part_amp[ROLE_K][best_i]);
      result.sat      = part_sat[ROLE_K][best_i];
      result.fallback = part_fallback[ROLE_K][best_i];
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

  // Fill a slot with random words, then write one frame of bin lists into it
  task automatic write_slot(input int slot, input int role, input int count);
    int addr;
    int bx;
    int by;
    for (int w = 0; w < STORE_WORDS; w++) begin
      head_mem[slot][w]   = head_t'($bits(head_t)'($urandom()));
      rec_mem[slot][w]    = prec_t'($bits(prec_t)'({$urandom(), $urandom()}));
      linked_mem[slot][w] = 1'($urandom());
    end
    for (by = 0; by < bins_y; by++) begin
      for (bx = 0; bx < bins_x; bx++) begin
        head_mem[slot][(by<<BINX_W)|bx].nonempty = 1'b0;
      end
    end
    for (int i = 0; i < count; i++) begin
      bx                        = part_x[role][i] >> OFF_W;
      by                        = part_y[role][i] >> OFF_W;
      addr                      = (by << BINX_W) | bx;
      rec_mem[slot][i].xoff     = OFF_W'(part_x[role][i]);
      rec_mem[slot][i].yoff     = OFF_W'(part_y[role][i]);
      rec_mem[slot][i].amp      = AMP_W'(part_amp[role][i]);
      rec_mem[slot][i].sat      = part_sat[role][i];
      rec_mem[slot][i].fallback = part_fallback[role][i];
      if (head_mem[slot][addr].nonempty) begin
        rec_mem[slot][i].next = head_mem[slot][addr].index;
      end else begin
        rec_mem[slot][i].next = PART_W'($urandom_range(STORE_WORDS - 1, i));
      end
      head_mem[slot][addr].nonempty = 1'b1;
      head_mem[slot][addr].index    = PART_W'(i);
      if (role == ROLE_K) begin
        linked_mem[slot][i] = part_linked[i];
      end
    end
    slot_count[slot] = count;
  endtask

  // Shuffle one frame so that index order differs from the motion order
  task automatic shuffle_role(input int role);
    int j;
    int t;
    bit b;
    for (int i = role_count[role] - 1; i > 0; i--) begin
      j = $urandom_range(i, 0);
      t = part_x[role][i];
      part_x[role][i] = part_x[role][j];
      part_x[role][j] = t;
      t = part_y[role][i];
      part_y[role][i] = part_y[role][j];
      part_y[role][j] = t;
      t = part_amp[role][i];
      part_amp[role][i] = part_amp[role][j];
      part_amp[role][j] = t;
      b = part_sat[role][i];
      part_sat[role][i] = part_sat[role][j];
      part_sat[role][j] = b;
      b = part_fallback[role][i];
      part_fallback[role][i] = part_fallback[role][j];
      part_fallback[role][j] = b;
    end
  endtask

  function automatic int int_sqrt(input longint value);
    int root;
    root = 0;
    while (longint'(root + 1) * longint'(root + 1) <= value) root++;
    return root;
  endfunction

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

  // Add a particle to a frame when it lies inside
  function automatic void add_particle(input int role, input int x, input int y, input int x_limit,
                                       input int y_limit);
    int n;
    n = role_count[role];
    if (x < 0 || x > x_limit || y < 0 || y > y_limit || n >= STORE_WORDS) return;
    part_x[role][n] = x;
    part_y[role][n] = y;
    part_amp[role][n] = $urandom_range(1023, 0);
    part_sat[role][n] = 1'($urandom_range(9, 0) == 0);
    part_fallback[role][n] = 1'($urandom_range(9, 0) == 0);
    if (role == ROLE_K) part_linked[n] = 1'b0;
    role_count[role] = n + 1;
  endfunction

  // Put a candidate exactly on r1 and its continuation exactly on r2
  function automatic void exact_track(inout job_t query, input int x_limit, input int y_limit);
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
    add_particle(ROLE_K2, 3 * part_x[ROLE_K1][c] - 2 * px - vx + dx,
                 3 * part_y[ROLE_K1][c] - 2 * py - vy + dy, x_limit, y_limit);
  endfunction

  // Put a free orphan exactly on rb with its continuation exactly on r2
  function automatic void exact_birth(input job_t query, input int x_limit, input int y_limit);
    int dx;
    int dy;
    int ox;
    int oy;
    axis_step(int_sqrt(rb_sq), dx, dy);
    ox = int'(query.px) + dx;
    oy = int'(query.py) + dy;
    add_particle(ROLE_K, ox, oy, x_limit, y_limit);
    axis_step(int_sqrt(r2_sq), dx, dy);
    add_particle(ROLE_K2, 2 * int'(query.px) - ox + dx, 2 * int'(query.py) - oy + dy, x_limit,
                 y_limit);
  endfunction

  // Build three frames of moving particles and the job list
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

    // Motion of every true particle
    for (int i = 0; i < n; i++) begin
      ax[i] = $urandom_range(x_limit, 0);
      ay[i] = $urandom_range(y_limit, 0);
      ux[i] = $urandom_range(2 * scene.max_disp, 0) - scene.max_disp;
      uy[i] = $urandom_range(2 * scene.max_disp, 0) - scene.max_disp;
    end

    // Frames k, k+1 and k+2, with twins and extra strays
    for (int role = 0; role < ROLES; role++) begin
      role_count[role] = 0;
      for (int i = 0; i < n + scene.extras && role_count[role] < STORE_WORDS; i++) begin
        int x;
        int y;
        if (i < n) begin
          x = ax[i] + role * ux[i] +
              ((role == ROLE_K2) ? $urandom_range(2 * scene.noise, 0) - scene.noise : 0);
          y = ay[i] + role * uy[i] +
              ((role == ROLE_K2) ? $urandom_range(2 * scene.noise, 0) - scene.noise : 0);
        end else begin
          x = $urandom_range(x_limit, 0);
          y = $urandom_range(y_limit, 0);
        end
        if (role_count[role] > 0 && pct_hit(scene.twin_pct) != 0) begin
          j = $urandom_range(role_count[role] - 1, 0);
          x = part_x[role][j];
          y = part_y[role][j];
        end
        part_x[role][role_count[role]] = place_axis(x, x_limit);
        part_y[role][role_count[role]] = place_axis(y, y_limit);
        part_amp[role][role_count[role]] = $urandom_range(1023, 0);
        part_sat[role][role_count[role]] = 1'($urandom_range(9, 0) == 0);
        part_fallback[role][role_count[role]] = 1'($urandom_range(9, 0) == 0);
        role_count[role]++;
      end
      shuffle_role(role);
    end
    for (int i = 0; i < role_count[ROLE_K]; i++) begin
      part_linked[i] = 1'(pct_hit(scene.linked_pct));
    end

    // Track jobs follow true particles, strays point anywhere including out of the frame
    job_queue.delete();
    for (int t_index = 0; t_index < scene.tracks + scene.stray_tracks; t_index++) begin
      query       = '0;
      query.kind  = JOB_TRACK;
      query.track = TRK_W'(t_index);
      query.round = ROUND_W'($urandom_range(2, 0));
      query.rank  = RANK_W'(($urandom_range(3, 0) == 0) ? $urandom_range(3, 0) : 0);
      if (t_index < scene.tracks) begin
        j = t_index % n;
        query.px = POS_W'(clamp(ax[j], 0, x_limit));
        query.py = POS_W'(clamp(ay[j], 0, y_limit));
        query.vx =
            VEL_W'(clamp(ux[j] + $urandom_range(2 * scene.noise, 0) - scene.noise, -1023, 1023));
        query.vy =
            VEL_W'(clamp(uy[j] + $urandom_range(2 * scene.noise, 0) - scene.noise, -1023, 1023));
        if (pct_hit(scene.exact_pct) != 0) begin
          exact_track(query, x_limit, y_limit);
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

    // Birth queries at frame-(k+1) particles, mixed in at random places
    for (int b = 0; b < scene.births; b++) begin
      query          = '0;
      query.kind     = JOB_BIRTH;
      j              = $urandom_range(role_count[ROLE_K1] - 1, 0);
      query.particle = PART_W'(j);
      query.px       = POS_W'(part_x[ROLE_K1][j]);
      query.py       = POS_W'(part_y[ROLE_K1][j]);
      if (pct_hit(scene.exact_pct) != 0) begin
        exact_birth(query, x_limit, y_limit);
      end
      job_queue.insert($urandom_range(job_queue.size(), 0), query);
    end

    // Slots in a random order, the spare one holding a frame of its own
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
    end
    write_slot(slots[3], ROLE_K1, role_count[ROLE_K1] / 2);

    ctx          = '0;
    ctx.frame_k  = FRAME_W'($urandom());
    ctx.slot_k   = SLOT_W'(role_slot[ROLE_K]);
    ctx.slot_k1  = SLOT_W'(role_slot[ROLE_K1]);
    ctx.slot_k2  = SLOT_W'(role_slot[ROLE_K2]);
    ctx.width    = DIM_W'(scene.width);
    ctx.height   = DIM_W'(scene.height);
    ctx.r1_sq    = DIST_W'(r1_sq);
    ctx.r2_sq    = DIST_W'(r2_sq);
    ctx.rb_sq    = BIRTH_DIST_W'(rb_sq);
    ctx.max_cand = 3'(scene.max_cand);
    ctx.empty_k2 = scene.empty_k2;
  endtask

  // Answer store requests two cycles after acceptance
  always @(posedge clk) begin
    for (int lane = 0; lane < PS_LANES; lane++) begin
      ps_rsp_t data;
      data = ps_rsp_t'($bits(ps_rsp_t)'({$urandom(), $urandom()}));
      if (rst_n && ps_req_valid[lane] && ps_req_ready[lane]) begin
        int slot;
        int addr;
        slot = int'(ps_req[lane].slot);
        addr = int'(ps_req[lane].addr);
        reads[lane]++;
        read_kinds[ps_req[lane].op]++;
        if (slot != role_slot[ROLE_K] && slot != role_slot[ROLE_K1] && slot != role_slot[ROLE_K2]) begin
          fail($sformatf("lane %0d read slot %0d, which holds no frame of this linking", lane, slot
               ));
        end
        if (scene.empty_k2 && slot == role_slot[ROLE_K2]) begin
          fail($sformatf("lane %0d read frame k+2, which stands in empty", lane));
        end
        unique case (ps_req[lane].op)
          PS_HEAD: begin
            if ((addr & ((1 << BINX_W) - 1)) >= bins_x || (addr >> BINX_W) >= bins_y) begin
              fail($sformatf(
                   "lane %0d head read of bin (%0d, %0d) outside the frame",
                   lane,
                   addr & ((1 << BINX_W) - 1),
                   addr >> BINX_W
                   ));
            end
            data.head = head_mem[slot][addr];
          end
          PS_REC: begin
            if (addr >= slot_count[slot]) begin
              fail($sformatf(
                   "lane %0d record read %0d beyond the %0d stored", lane, addr, slot_count[slot]));
            end
            data.rec = rec_mem[slot][addr];
          end
          PS_LINKED: begin
            if (slot != role_slot[ROLE_K] || addr >= slot_count[slot]) begin
              fail($sformatf("lane %0d linked read slot %0d index %0d", lane, slot, addr));
            end
            data.linked = linked_mem[slot][addr];
          end
          default: fail($sformatf("lane %0d sent a write request", lane));
        endcase
      end
      stage0_valid[lane] <= rst_n && ps_req_valid[lane] && ps_req_ready[lane];
      stage0_data[lane]  <= data;
      stage1_valid[lane] <= rst_n && stage0_valid[lane];
      stage1_data[lane]  <= stage0_data[lane];
      ps_req_ready[lane] <= 1'(pct_hit(scene.store_ready_pct));
      if (rst_n && ps_req_valid[lane]) begin
        busy_cycles[lane]++;
      end
    end
  end

  assign ps_rsp_valid = stage1_valid;
  assign ps_rsp       = stage1_data;

  // Offer queued jobs, each birth with a free tag
  always @(posedge clk) begin
    bit offer;
    cycle        <= cycle + 1;
    reset_cycles <= rst_n ? 0 : reset_cycles + 1;
    if (!rst_n && reset_cycles > 0 && job_ready) begin
      fail("job port ready in reset");
    end
    if (rst_n && job_valid && job_ready) begin
      jobs_accepted++;
      if (first_job_cycle < 0) first_job_cycle = cycle;
      if (job.kind == JOB_TRACK) begin
        claim_exp[int'(job.track)] = expect_track(job);
      end else begin
        birth_exp[int'(job.tag)] = expect_birth(job);
      end
      job_valid <= 1'b0;
    end
    offer = !job_valid || (rst_n && job_ready);
    if (abort) begin
      job_valid <= 1'b0;
    end else if (offer && !hold_jobs && job_queue.size() > 0 && pct_hit(scene.job_pct) != 0) begin
      job_t next;
      int   tag;
      next = job_queue[0];
      tag  = -1;
      if (next.kind == JOB_BIRTH) begin
        for (int t = 0; t < BIRTH_TAGS; t++) begin
          if (!tag_busy[t] && tag < 0) tag = t;
        end
      end
      if (next.kind == JOB_TRACK || tag >= 0) begin
        if (tag >= 0) begin
          next.tag      = JOB_TAG_W'(tag);
          tag_busy[tag] = 1'b1;
        end
        void'(job_queue.pop_front());
        job       <= next;
        job_valid <= 1'b1;
      end
    end
  end

  // Check every result against the model
  always @(posedge clk) begin
    claim_ready <= 1'(pct_hit(scene.out_ready_pct));
    birth_ready <= 1'(pct_hit(scene.out_ready_pct));
    if (rst_n && claim_valid && claim_ready) begin
      claims_seen++;
      last_result_cycle = cycle;
      if (!claim_exp.exists(int'(claim.track))) begin
        fail($sformatf("claim for track %0d, which has no job in flight", claim.track));
      end else begin
        claim_exp_t want;
        want = claim_exp[int'(claim.track)];
        claim_exp.delete(int'(claim.track));
        if (want.has_cand) claims_with_cand++;
        if (claim.round != want.round || claim.rank != want.rank || claim.has_cand != want.has_cand
            || (want.has_cand && (claim.particle != want.particle || claim.key != want.key))) begin
          fail($sformatf(
               "track %0d rank %0d: got has_cand %0d particle %0d key %0d, want %0d %0d %0d",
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
      end
    end
    if (rst_n && birth_valid && birth_ready) begin
      births_seen++;
      last_result_cycle = cycle;
      if (!birth_exp.exists(int'(birth.tag))) begin
        fail($sformatf("birth with tag %0d, which has no job in flight", birth.tag));
      end else begin
        birth_t want;
        want = birth_exp[int'(birth.tag)];
        birth_exp.delete(int'(birth.tag));
        tag_busy[birth.tag] = 1'b0;
        if (want.found) births_found++;
        if (birth.found != want.found || (want.found && birth != want)) begin
          fail($sformatf(
               "birth tag %0d: got found %0d orphan %0d (%0d, %0d), want %0d %0d (%0d, %0d)",
               birth.tag,
               birth.found,
               birth.orphan,
               birth.ox,
               birth.oy,
               want.found,
               want.orphan,
               want.ox,
               want.oy
               ));
        end
      end
    end
  end

  // Results must hold still under back-pressure
  logic   claim_held;
  claim_t claim_last;
  logic   birth_held;
  birth_t birth_last;

  always @(posedge clk) begin
    if (rst_n && !abort && claim_held && (!claim_valid || claim != claim_last)) begin
      fail("claim changed or vanished while held back");
    end
    if (rst_n && !abort && birth_held && (!birth_valid || birth != birth_last)) begin
      fail("birth changed or vanished while held back");
    end
    claim_held <= rst_n && claim_valid && !claim_ready;
    claim_last <= claim;
    birth_held <= rst_n && birth_valid && !birth_ready;
    birth_last <= birth;
  end

  // A job in flight keeps the unit busy
  always @(negedge clk) begin
    if (rst_n && (claim_exp.size() + birth_exp.size()) > 0 && idle) begin
      fail($sformatf("idle with %0d results outstanding", claim_exp.size() + birth_exp.size()));
    end
  end

  // Run one scenario to the end
  task automatic run_scenario(input scenario_t setting);
    longint start_cycle;
    longint limit;
    int     errors_before;
    int     dropped;
    scene = setting;
    void'($urandom(scene.seed));
    errors_before = errors;
    $display("[%0d] scenario %s: %0dx%0d, %0d particles, %0d tracks, %0d births, max_cand %0d",
             cycle, scene.name, scene.width, scene.height, scene.particles + scene.extras,
             scene.tracks + scene.stray_tracks, scene.births, scene.max_cand);
    build_scene();
    $display("[%0d] scenario %s: r1_sq %0d r2_sq %0d rb_sq %0d, frames of %0d/%0d/%0d particles",
             cycle, scene.name, r1_sq, r2_sq, rb_sq, role_count[0], role_count[1], role_count[2]);
    jobs_accepted     = 0;
    claims_seen       = 0;
    births_seen       = 0;
    births_found      = 0;
    claims_with_cand  = 0;
    first_job_cycle   = -1;
    last_result_cycle = -1;
    dropped           = 0;
    for (int lane = 0; lane < PS_LANES; lane++) begin
      reads[lane]       = 0;
      busy_cycles[lane] = 0;
    end
    for (int k = 0; k < 4; k++) read_kinds[k] = 0;
    start_cycle = cycle;
    limit       = 400 * longint'(job_queue.size()) + 2000;
    hold_jobs   = 1'b0;

    while (job_queue.size() > 0 || job_valid || claim_exp.size() > 0 || birth_exp.size() > 0) begin
      @(posedge clk);
      if (scene.abort_at > 0 && cycle - start_cycle == scene.abort_at) begin
        abort <= 1'b1;
        @(posedge clk);
        abort <= 1'b0;
        hold_jobs = 1'b1;
        dropped   = claim_exp.size() + birth_exp.size();
        claim_exp.delete();
        birth_exp.delete();
        for (int t = 0; t < BIRTH_TAGS; t++) tag_busy[t] = 1'b0;
        $display("[%0d] scenario %s: abort dropped %0d jobs in flight", cycle, scene.name, dropped);
        repeat (4) @(posedge clk);
        if (!idle) fail("not idle four cycles after abort");
        hold_jobs = 1'b0;
      end
      if (scene.reset_at > 0 && cycle - start_cycle == scene.reset_at) begin
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        dropped = claim_exp.size() + birth_exp.size();
        claim_exp.delete();
        birth_exp.delete();
        for (int t = 0; t < BIRTH_TAGS; t++) tag_busy[t] = 1'b0;
        if (job_valid && job.kind == JOB_BIRTH) tag_busy[job.tag] = 1'b1;
        rst_n <= 1'b1;
        $display("[%0d] scenario %s: reset dropped %0d jobs in flight", cycle, scene.name, dropped);
        @(posedge clk);
        if (!idle) fail("not idle in the first cycle after reset");
      end
      if (cycle - start_cycle > limit) begin
        fail($sformatf(
             "time-out with %0d queued, %0d claims and %0d births outstanding",
             job_queue.size(),
             claim_exp.size(),
             birth_exp.size()
             ));
        break;
      end
      if ((cycle - start_cycle) % 20000 == 0) begin
        $display("[%0d] scenario %s: %0d jobs accepted, %0d claims and %0d births checked", cycle,
                 scene.name, jobs_accepted, claims_seen, births_seen);
      end
    end

    repeat (4) @(posedge clk);
    if (!idle) fail("not idle after the last result");
    $display(
        "[%0d] scenario %s: %0d claims (%0d with a candidate), %0d births (%0d found), %0d errors",
        cycle, scene.name, claims_seen, claims_with_cand, births_seen, births_found,
        errors - errors_before);
    $display("[%0d] scenario %s: reads head %0d rec %0d linked %0d, lane busy %0d/%0d cycles",
             cycle, scene.name, read_kinds[PS_HEAD], read_kinds[PS_REC], read_kinds[PS_LINKED],
             busy_cycles[0], busy_cycles[1]);
    if (scene.measure && first_job_cycle >= 0) begin
      $display(
          "[%0d] scenario %s: MEASURE %0d jobs in %0d cycles, %.2f cycles per job, %.2f reads per job",
          cycle, scene.name, claims_seen + births_seen, last_result_cycle - first_job_cycle + 1,
          real'(last_result_cycle - first_job_cycle + 1) / real'(claims_seen + births_seen),
          real'(reads[0] + reads[1]) / real'(claims_seen + births_seen));
    end
  endtask

  function automatic scenario_t base_scenario(input string name, input int unsigned seed);
    scenario_t s;
    s.name            = name;
    s.seed            = seed;
    s.width           = 160;
    s.height          = 96;
    s.r1              = 7'h14;
    s.r2              = 7'h0A;
    s.rb              = 7'h22;
    s.max_cand        = 4;
    s.particles       = 120;
    s.extras          = 30;
    s.max_disp        = 320;
    s.noise           = 40;
    s.tracks          = 120;
    s.stray_tracks    = 40;
    s.births          = 60;
    s.edge_pct        = 20;
    s.twin_pct        = 5;
    s.linked_pct      = 30;
    s.store_ready_pct = 70;
    s.out_ready_pct   = 60;
    s.job_pct         = 80;
    s.exact_pct       = 15;
    s.abort_at        = 0;
    s.reset_at        = 0;
    s.empty_k2        = 1'b0;
    s.measure         = 1'b0;
    return s;
  endfunction

  initial begin
    scenario_t s;
    errors       = 0;
    cycle        = 0;
    reset_cycles = 0;
    rst_n        = 1'b0;
    abort        = 1'b0;
    hold_jobs    = 1'b1;
    job_valid    = 1'b0;
    job          = '0;
    ctx          = '0;
    claim_ready  = 1'b0;
    birth_ready  = 1'b0;
    scene        = base_scenario("reset", 32'd1);
    for (int t = 0; t < BIRTH_TAGS; t++) tag_busy[t] = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Dense small frame, r1 at 7.5 pixels, bin edges, twins and border tracks
    s           = base_scenario("edges_r1_7p5", 32'h0ED6E5);
    s.r1        = 7'h17;
    s.edge_pct  = 35;
    s.twin_pct  = 10;
    s.particles = 160;
    run_scenario(s);

    // One candidate per track
    s          = base_scenario("max_cand_1", 32'h0C1);
    s.max_cand = 1;
    s.r1       = 7'h17;
    run_scenario(s);

    // Frame not a whole number of bins, circles over every border
    s              = base_scenario("odd_frame", 32'h0DDF);
    s.width        = 100;
    s.height       = 72;
    s.particles    = 90;
    s.stray_tracks = 80;
    s.r1           = 7'h17;
    s.max_cand     = 3;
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

    // Crowded births that need more than one pass over the orphans
    s            = base_scenario("crowded_births", 32'h0B1A7);
    s.particles  = 300;
    s.linked_pct = 70;
    s.rb         = 7'h27;
    s.r2         = 7'h07;
    s.births     = 200;
    s.tracks     = 40;
    run_scenario(s);

    // Full back-pressure mix and an abort in mid-flight
    s                 = base_scenario("abort_midway", 32'h0AB0);
    s.store_ready_pct = 40;
    s.out_ready_pct   = 30;
    s.abort_at        = 300;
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

    // Realistic density on a full frame, store and outputs always ready
    s                 = base_scenario("density_full", 32'h0DE5);
    s.width           = 1280;
    s.height          = 1024;
    s.particles       = 8192;
    s.extras          = 0;
    s.max_disp        = 452;
    s.noise           = 16;
    s.tracks          = 8192;
    s.stray_tracks    = 0;
    s.births          = 0;
    s.edge_pct        = 0;
    s.twin_pct        = 0;
    s.exact_pct       = 0;
    s.store_ready_pct = 100;
    s.out_ready_pct   = 100;
    s.job_pct         = 100;
    s.measure         = 1'b1;
    run_scenario(s);

    // Same density with a store port free three cycles in four
    s.name            = "density_contended";
    s.seed            = 32'h0DE6;
    s.tracks          = 2048;
    s.births          = 256;
    s.store_ready_pct = 75;
    run_scenario(s);

    if (errors == 0) begin
      $display("apv_search_tb: PASS");
    end else begin
      $display("apv_search_tb: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
