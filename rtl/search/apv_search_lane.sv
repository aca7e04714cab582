// Search lane

module apv_search_lane
  import apv_pkg::*;
  import apv_search_pkg::*;
#(
    parameter int unsigned CONTEXTS = SEARCH_CONTEXTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Linking context and derived radii
    input  link_ctx_t                    i_ctx,
    input  logic      [    RADIUS_W-1:0] i_radius1,
    input  logic      [    RADIUS_W-1:0] i_radius2,
    input  logic      [    RADIUS_W-1:0] i_radius_near,
    input  logic      [  DIAGONAL_W-1:0] i_diagonal1,
    input  logic      [  DIAGONAL_W-1:0] i_diagonal_near,
    input  logic      [      BINX_W-1:0] i_bins_x_last,
    input  logic      [      BINY_W-1:0] i_bins_y_last,
    input  logic      [CAND_COUNT_W-1:0] i_track_cap,
    input  logic                         i_derived_ok,
    input  logic                         i_abort,
    output logic                         o_idle,

    // Jobs
    input  logic i_job_valid,
    output logic o_job_ready,
    output logic o_job_spare,
    input  job_t i_job,

    // Results
    output logic   o_claim_valid,
    input  logic   i_claim_ready,
    output claim_t o_claim,

    // Store ports, one for frame k+1 and one for frame k+2
    output logic    [LANE_PORTS-1:0] o_ps_req_valid,
    input  logic    [LANE_PORTS-1:0] i_ps_req_ready,
    output ps_req_t [LANE_PORTS-1:0] o_ps_req,
    input  logic    [LANE_PORTS-1:0] i_ps_rsp_valid,
    input  ps_rsp_t [LANE_PORTS-1:0] i_ps_rsp,
    input  head_t   [LANE_PORTS-1:0] i_ps_rsp_pair
);

  localparam int unsigned INDEX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1;

  localparam int unsigned RESERVE_W = $clog2(RECORD_QUEUE_DEPTH + 1);
  localparam int unsigned FREE_W = $clog2(CONTEXTS + 1);

  // The store answers each port in order and holds at most this many reads unanswered
  localparam int unsigned PENDING_ENTRIES = PS_READS_IN_FLIGHT;

  // Walk state and candidate lists, packed so that synthesis keeps them in flops rather than
  // inferring memories wider than the flow takes
  walk_t       [  CONTEXTS-1:0]                      walk_r;
  walk_t       [  CONTEXTS-1:0]                      walk_nxt;
  cand_t       [  CONTEXTS-1:0][         CAND_N-1:0] cand_r;
  logic        [  CONTEXTS-1:0][         CAND_N-1:0] matched_r;

  // Contexts by what they wait for
  logic        [  CONTEXTS-1:0]                      free_mask;
  logic        [  CONTEXTS-1:0]                      compute_request;
  logic        [  CONTEXTS-1:0]                      finish_request;
  logic                                              free_valid;
  logic                                              job_ready_r;
  logic                                              job_spare_r;
  logic        [  CONTEXTS-1:0]                      free_nxt;
  logic        [    FREE_W-1:0]                      free_count_nxt;
  logic        [   INDEX_W-1:0]                      free_index;
  logic                                              accept;

  // Store requests, one issue arbiter and one request register per port
  logic        [LANE_PORTS-1:0][       CONTEXTS-1:0] issue_request;
  logic        [LANE_PORTS-1:0]                      issue_valid;
  logic        [LANE_PORTS-1:0][        INDEX_W-1:0] issue_index;
  logic        [LANE_PORTS-1:0]                      issue_take;
  logic        [LANE_PORTS-1:0]                      issue_record;
  ps_req_t     [LANE_PORTS-1:0]                      request;
  logic        [LANE_PORTS-1:0]                      request_valid_r;
  ps_req_t     [LANE_PORTS-1:0]                      request_r;
  logic        [LANE_PORTS-1:0][          CTX_W-1:0] request_ctx_r;
  logic        [LANE_PORTS-1:0]                      request_room;
  logic        [LANE_PORTS-1:0]                      request_sent;
  logic        [ RESERVE_W-1:0]                      reserved_r;
  logic        [ RESERVE_W-1:0]                      reserved_nxt;
  logic                                              record_room;
  walk_t       [LANE_PORTS-1:0]                      responded;
  logic        [LANE_PORTS-1:0]                      chain_take;
  logic        [LANE_PORTS-1:0]                      chain_record;
  ps_req_t     [LANE_PORTS-1:0]                      chain_request;
  logic        [LANE_PORTS-1:0]                      yield_r;
  logic        [LANE_PORTS-1:0]                      port_waiting;

  // Responses
  pending_t    [LANE_PORTS-1:0][PENDING_ENTRIES-1:0] pending_r;
  pending_t    [LANE_PORTS-1:0][PENDING_ENTRIES-1:0] pending_nxt;
  pending_t    [LANE_PORTS-1:0]                      response;
  logic        [LANE_PORTS-1:0][        INDEX_W-1:0] response_index;
  logic        [LANE_PORTS-1:0]                      response_live;
  ps_op_e      [LANE_PORTS-1:0]                      response_op;
  logic        [LANE_PORTS-1:0]                      request_valid_nxt;
  logic                                              queue_valid_nxt;
  logic                                              rank_empty_nxt;
  logic                                              idle_nxt;
  logic                                              idle_r;

  // Arithmetic steps
  logic                                              compute_valid;
  logic        [  CONTEXTS-1:0]                      compute_open;
  logic                                              pick_valid;
  logic        [   INDEX_W-1:0]                      pick_index;
  logic                                              pick_valid_r;
  logic        [   INDEX_W-1:0]                      pick_index_r;
  walk_t                                             pick_walk_r;
  logic signed [  OFFSET_W-1:0]                      pick_x_r;
  logic signed [  OFFSET_W-1:0]                      pick_y_r;
  logic                                              pick_met_r;
  logic        [    PART_W-1:0]                      pick_particle_r;
  logic                                              keep;
  logic                                              finish_valid;
  logic        [   INDEX_W-1:0]                      finish_index;
  logic                                              finish_take;

  // Records and distances
  logic        [LANE_PORTS-1:0]                      record_push;
  record_t     [LANE_PORTS-1:0]                      record;
  logic                                              queue_valid;
  record_t                                           queue_head;
  logic        [   INDEX_W-1:0]                      queue_index;
  logic                                              queue_pop;
  logic        [  CONTEXTS-1:0]                      queue_busy;
  logic                                              sample_valid;
  sample_t                                           sample;
  logic signed [       Q_W-1:0]                      sample_qx;
  logic signed [       Q_W-1:0]                      sample_qy;
  logic                                              sample_hazard;
  logic                                              update_valid;
  update_t                                           update;
  logic        [   INDEX_W-1:0]                      update_index;
  logic        [  CONTEXTS-1:0]                      dist_busy;
  logic        [  CONTEXTS-1:0]                      busy;
  logic        [           2:1][            CTX_W:0] recent;
  logic                                              ahead_valid;
  logic        [     CTX_W-1:0]                      ahead_ctx;
  logic        [CAND_SEL_W-1:0]                      ahead_sel;
  logic        [   INDEX_W-1:0]                      ahead_index;
  keys_t                                             dist_keys_r;

  // Radii held at the lane edge
  logic        [  RADIUS_W-1:0]                      radius1_r;
  logic        [  RADIUS_W-1:0]                      radius2_r;
  logic        [  RADIUS_W-1:0]                      radius_near_r;
  logic        [DIAGONAL_W-1:0]                      diagonal1_r;
  logic        [DIAGONAL_W-1:0]                      diagonal_near_r;
  logic                                              derived_valid_r;

  // Frame number, geometry and max_cand are used above the lanes
  logic                                              unused_ctx;

  // Ranking
  logic                                              rank_ready;
  result_t                                           result;
  logic                                              rank_empty;

  assign unused_ctx = ^i_ctx;

  // Take the radii and the derived valid into flops at the lane edge, to keep these ports off
  // the step paths. A root cannot change in the cycle after derived_ok, which makes every copy
  // equal to its input whenever the valid flop is high.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      derived_valid_r <= 1'b0;
    end else begin
      derived_valid_r <= i_derived_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    radius1_r       <= i_radius1;
    radius2_r       <= i_radius2;
    radius_near_r   <= i_radius_near;
    diagonal1_r     <= i_diagonal1;
    diagonal_near_r <= i_diagonal_near;
  end

  // Find free, requesting, computing and finished contexts
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      free_mask[c] = (walk_r[c].state == CTX_FREE);
      compute_request[c] = (walk_r[c].state == CTX_SETUP) || (walk_r[c].state == CTX_BOX)
                        || (walk_r[c].state == CTX_CAND) || (walk_r[c].state == CTX_CAND_ADD)
                        || (walk_r[c].state == CTX_ROW)
                        || ((walk_r[c].state == CTX_DRAIN) && !busy[c]);
      finish_request[c] = (walk_r[c].state == CTX_FINISH);
      for (int port = 0; port < LANE_PORTS; port++) begin
        issue_request[port][c] = (walk_r[c].frame == walk_frame_e'(port))
            && ((walk_r[c].state == CTX_HEAD) || ((walk_r[c].state == CTX_REC) && record_room));
      end
    end
  end

  // Find the ports that some context waits for, with or without room for its record
  always_comb begin
    port_waiting = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      for (int port = 0; port < LANE_PORTS; port++) begin
        if ((walk_r[c].frame == walk_frame_e'(port))
            && ((walk_r[c].state == CTX_HEAD) || (walk_r[c].state == CTX_REC))) begin
          port_waiting[port] = 1'b1;
        end
      end
    end
  end

  // Take the lowest free context for a new job
  always_comb begin
    free_valid = 1'b0;
    free_index = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (free_mask[c]) begin
        free_valid = 1'b1;
        free_index = INDEX_W'(c);
      end
    end
  end

  assign accept = i_job_valid && free_valid;

  // Send the ready from a flop, set when some context will be free. The spare flag says that a
  // second one will be free too, so that the unit above can register its own ready. Only a new
  // job, a finished result and an abort change whether a context is free, so the count leaves
  // the store answers and the arithmetic step out of this path.
  always_comb begin
    free_count_nxt = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      free_nxt[c] = i_abort || (finish_take && finish_index == INDEX_W'(c))
          || (free_mask[c] && !(accept && free_index == INDEX_W'(c)));
      free_count_nxt = free_count_nxt + FREE_W'(free_nxt[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_ready_r <= 1'b1;
      job_spare_r <= (CONTEXTS > 1);
    end else begin
      job_ready_r <= (free_count_nxt != '0);
      job_spare_r <= (free_count_nxt > FREE_W'(1));
    end
  end

  assign o_job_ready = job_ready_r;
  assign o_job_spare = job_spare_r;

  // Reserve a queue place for every record read, so that two ports can never overfill it
  always_comb begin
    reserved_nxt = reserved_r - RESERVE_W'(queue_pop);
    for (int port = 0; port < LANE_PORTS; port++) begin
      reserved_nxt = reserved_nxt + RESERVE_W'(issue_take[port] && issue_record[port])
          + RESERVE_W'(chain_take[port] && chain_record[port]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      reserved_r <= '0;
    end else begin
      reserved_r <= reserved_nxt;
    end
  end

  assign record_room = (reserved_r <= RESERVE_W'(RECORD_QUEUE_DEPTH - LANE_PORTS));

  for (genvar port = 0; port < LANE_PORTS; port++) begin : g_port
    apv_search_arb #(
        .N(CONTEXTS)
    ) u_issue_arb (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_request(issue_request[port]),
        .i_advance(issue_take[port]),
        .o_valid  (issue_valid[port]),
        .o_index  (issue_index[port])
    );

    assign issue_take[port] = issue_valid[port] && request_room[port] && !chain_take[port]
        && !i_abort;
    assign issue_record[port] = (walk_r[issue_index[port]].state == CTX_REC);

    // Send the next read of a walk in the cycle its answer arrives, ahead of the arbiter. Once
    // that has held back a waiting context, the arbiter goes first until it has sent a read, so
    // no context waits on the answers of other walks for long.
    assign chain_record[port] = (responded[port].state == CTX_REC);
    assign chain_take[port] = response_live[port] && request_room[port] && !yield_r[port]
        && ((responded[port].state == CTX_HEAD) || (chain_record[port] && record_room));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_abort) begin
        yield_r[port] <= 1'b0;
      end else begin
        yield_r[port] <= port_waiting[port]
            && (chain_take[port] || (yield_r[port] && !issue_take[port]));
      end
    end

    always_comb begin
      chain_request[port]      = '0;
      chain_request[port].slot = (port == int'(WALK_K1)) ? i_ctx.slot_k1 : i_ctx.slot_k2;
      if (chain_record[port]) begin
        chain_request[port].op   = PS_REC;
        chain_request[port].addr = responded[port].index;
      end else begin
        chain_request[port].op   = PS_HEAD;
        chain_request[port].addr = {responded[port].by, responded[port].bx};
      end
    end

    // Form the store request of the granted context
    always_comb begin
      request[port]      = '0;
      request[port].slot = (port == int'(WALK_K1)) ? i_ctx.slot_k1 : i_ctx.slot_k2;
      if (issue_record[port]) begin
        request[port].op   = PS_REC;
        request[port].addr = walk_r[issue_index[port]].index;
      end else begin
        request[port].op   = PS_HEAD;
        request[port].addr = {walk_r[issue_index[port]].by, walk_r[issue_index[port]].bx};
      end
    end

    // Send the request from a register with a skid entry behind it. The issue arbiter sees
    // only the skid flag, so the store's ready ends at these registers.
    assign request_sent[port] = request_valid_r[port] && i_ps_req_ready[port];

    apv_skid #(
        .WIDTH($bits(ps_req_t) + CTX_W)
    ) u_request_skid (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_abort),
        .o_room(request_room[port]),
        .i_take(issue_take[port] || chain_take[port]),
        .i_data (chain_take[port] ? {chain_request[port], CTX_W'(response_index[port])}
                                  : {request[port], CTX_W'(issue_index[port])}),
        .o_valid(request_valid_r[port]),
        .o_data({request_r[port], request_ctx_r[port]}),
        .i_ready(i_ps_req_ready[port])
    );

    assign o_ps_req_valid[port] = request_valid_r[port];
    assign o_ps_req[port] = request_r[port];

    // Queue sent requests in order, the oldest at entry 0, and retire one per answer. The
    // answer can come later than the read latency when the store held the request back.
    always_comb begin
      logic placed;
      pending_nxt[port] = pending_r[port];
      if (i_ps_rsp_valid[port]) begin
        for (int entry = 0; entry < PENDING_ENTRIES - 1; entry++) begin
          pending_nxt[port][entry] = pending_r[port][entry+1];
        end
        pending_nxt[port][PENDING_ENTRIES-1] = '0;
      end

      // Append behind the last waiting entry
      placed = 1'b0;
      for (int entry = 0; entry < PENDING_ENTRIES; entry++) begin
        if (request_sent[port] && !placed && !pending_nxt[port][entry].valid) begin
          pending_nxt[port][entry].valid = 1'b1;
          pending_nxt[port][entry].stale = 1'b0;
          pending_nxt[port][entry].ctx   = request_ctx_r[port];
          pending_nxt[port][entry].op    = request_r[port].op;
          placed = 1'b1;
        end
      end

      // Mark every read of an aborted job, so that its answer is dropped
      if (i_abort) begin
        for (int entry = 0; entry < PENDING_ENTRIES; entry++) begin
          pending_nxt[port][entry].stale = pending_nxt[port][entry].valid;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pending_r[port] <= '0;
      end else begin
        pending_r[port] <= pending_nxt[port];
      end
    end

    assign response[port]       = pending_r[port][0];
    assign response_live[port]  = i_ps_rsp_valid[port] && !response[port].stale && !i_abort;
    assign response_index[port] = response[port].ctx[INDEX_W-1:0];
    assign response_op[port]    = response[port].op;

    // Queue each record read for the distance pipeline, placed by the bin of its walk
    assign record_push[port]    = response_live[port] && (response[port].op == PS_REC);

    always_comb begin
      record[port] = '0;
      record[port].ctx = response[port].ctx;
      record[port].index = walk_r[response_index[port]].index;
      record[port].x = {walk_r[response_index[port]].bx, i_ps_rsp[port].rec.xoff};
      record[port].y = {
        {(POS_W - BINY_W - OFF_W) {1'b0}}, walk_r[response_index[port]].by, i_ps_rsp[port].rec.yoff
      };
    end
  end

  apv_search_queue #(
      .DEPTH   (RECORD_QUEUE_DEPTH),
      .CONTEXTS(CONTEXTS),
      .PUSHES  (LANE_PORTS)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_abort),
      .i_push     (record_push),
      .i_record   (record),
      .o_valid    (queue_valid),
      .o_head     (queue_head),
      .i_pop      (queue_pop),
      .o_busy     (queue_busy),
      .o_valid_nxt(queue_valid_nxt)
  );

  // Hold back a record whose context entered the pipeline in either of the last two cycles,
  // because its list keys are read three stages ahead of the update they must see
  always_comb begin
    sample_hazard = 1'b0;
    for (int age = 1; age <= 2; age++) begin
      if (recent[age][CTX_W] && recent[age][CTX_W-1:0] == queue_head.ctx) begin
        sample_hazard = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      recent <= '0;
    end else begin
      recent[1] <= {queue_pop, queue_head.ctx};
      recent[2] <= recent[1];
    end
  end

  assign queue_pop    = queue_valid && !sample_hazard && !i_abort;
  assign queue_index  = queue_head.ctx[INDEX_W-1:0];
  assign sample_valid = queue_pop;
  assign busy         = dist_busy | queue_busy;

  // Read the walk fields of the record's context, which hold still until its records are done
  always_comb begin
    sample = '0;
    sample.ctx = queue_head.ctx;
    sample.kind = walk_r[queue_index].kind;
    sample.phase = walk_r[queue_index].phase;
    sample.sel = walk_r[queue_index].sel;
    sample.slot  = (walk_r[queue_index].kind == JOB_ESTABLISHED) ?
        walk_r[queue_index].sel[TRACK_SEL_W-1:0] : walk_r[queue_index].kept[TRACK_SEL_W-1:0];
    sample.index = queue_head.index;
    sample_qx = walk_r[queue_index].qx;
    sample_qy = walk_r[queue_index].qy;
  end

  // Pick the next arithmetic step a cycle ahead to keep the arbiter out of the adder path. No
  // step is picked until the radii and the candidate cap of the context are settled.
  always_comb begin
    compute_open = derived_valid_r ? compute_request : '0;
    if (pick_valid_r) begin
      compute_open[pick_index_r] = 1'b0;
    end
  end

  apv_search_arb #(
      .N(CONTEXTS)
  ) u_compute_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(compute_open),
      .i_advance(pick_valid),
      .o_valid  (pick_valid),
      .o_index  (pick_index)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else begin
      pick_valid_r <= pick_valid && !i_abort;
    end
  end

  // Copy the picked walk and its current near particle for the step to read. Nothing else
  // writes these fields while the context waits for an arithmetic step.
  always_ff @(posedge i_clk) begin
    pick_index_r <= pick_index;
    if (pick_valid) begin
      pick_walk_r <= walk_r[pick_index];
      pick_x_r    <= cand_r[pick_index][walk_r[pick_index].sel].dx;
      pick_y_r    <= cand_r[pick_index][walk_r[pick_index].sel].dy;
      pick_met_r  <= matched_r[pick_index][walk_r[pick_index].sel];
      pick_particle_r <= cand_r[pick_index][walk_r[pick_index].sel].index;
    end
  end

  assign compute_valid = pick_valid_r && compute_request[pick_index_r];

  apv_search_arb #(
      .N(CONTEXTS)
  ) u_finish_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(finish_request),
      .i_advance(finish_take),
      .o_valid  (finish_valid),
      .o_index  (finish_index)
  );

  apv_search_dist #(
      .CONTEXTS(CONTEXTS)
  ) u_dist (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_abort),
      .i_r1_sq       (i_ctx.r1_sq),
      .i_r2_sq       (i_ctx.r2_sq),
      .i_rb_sq       (i_ctx.rb_sq),
      .i_track_cap   (i_track_cap),
      .i_valid       (sample_valid),
      .i_sample      (sample),
      .i_x           (queue_head.x),
      .i_y           (queue_head.y),
      .i_qx          (sample_qx),
      .i_qy          (sample_qy),
      .o_ahead_valid (ahead_valid),
      .o_ahead_ctx   (ahead_ctx),
      .o_ahead_sel   (ahead_sel),
      .i_keys        (dist_keys_r),
      .o_update_valid(update_valid),
      .o_update      (update),
      .o_busy        (dist_busy)
  );

  // Read the candidate keys of the next update from a register. The queue holds back a record
  // whose context entered in the last two cycles, so its keys cannot change before the update.
  assign ahead_index = ahead_ctx[INDEX_W-1:0];

  always_ff @(posedge i_clk) begin
    if (ahead_valid) begin
      dist_keys_r.count <= walk_r[ahead_index].count;
      for (int slot = 0; slot < CAND_N; slot++) begin
        dist_keys_r.distance[slot] <= cand_r[ahead_index][slot].distance;
        dist_keys_r.index[slot]    <= cand_r[ahead_index][slot].index;
      end
      dist_keys_r.matched <= matched_r[ahead_index][ahead_sel];
    end
  end

  // Move a confirmed near particle of a one-point job to its place among the kept ones. The
  // places up to the near particle being checked are done with, so nothing is lost.
  assign keep = compute_valid && pick_walk_r.state == CTX_DRAIN && pick_walk_r.phase == PHASE_COST
             && pick_walk_r.kind == JOB_ONE_POINT && pick_met_r;

  // Insert a near particle in order, or keep a better continuation
  assign update_index = update.ctx[INDEX_W-1:0];

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (update_valid && update.insert && update_index == INDEX_W'(c)) begin
        for (int slot = CAND_N - 1; slot >= 1; slot--) begin
          if (slot > int'(update.position)) begin
            cand_r[c][slot] <= cand_r[c][slot-1];
          end
        end
        for (int slot = 0; slot < CAND_N; slot++) begin
          if (slot == int'(update.position)) begin
            cand_r[c][slot] <= update.fresh;
          end
        end
      end
      for (int slot = 0; slot < TRACK_CANDS; slot++) begin
        if (update_valid && update.match && update_index == INDEX_W'(c)
            && slot == int'(update.slot)) begin
          cand_r[c][slot].distance <= update.cost;
        end
        if (keep && pick_index_r == INDEX_W'(c) && slot == int'(pick_walk_r.kept)) begin
          cand_r[c][slot].index <= pick_particle_r;
        end
      end
    end
  end

  // Clear the continuation flags of a new job
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (accept && free_index == INDEX_W'(c)) begin
        matched_r[c] <= '0;
      end else begin
        for (int slot = 0; slot < CAND_N; slot++) begin
          if (update_valid && update.match && update_index == INDEX_W'(c)
              && slot == int'(update.sel)) begin
            matched_r[c][slot] <= 1'b1;
          end
        end
      end
    end
  end

  // Hand the chosen finished context to ranking. The first places of a list hold the best
  // continuation miss of each matched candidate, and a one-point job holds its kept particles
  // there in the order it confirmed them.
  always_comb begin
    result       = '0;
    result.track = walk_r[finish_index].track;
    result.round = walk_r[finish_index].round;
    result.rank  = walk_r[finish_index].rank;
    if (walk_r[finish_index].kind == JOB_ESTABLISHED) begin
      result.count = TRACK_COUNT_W'(walk_r[finish_index].count);
      for (int slot = 0; slot < TRACK_CANDS; slot++) begin
        result.order[slot] = {
          1'b0,
          !matched_r[finish_index][slot],
          cand_r[finish_index][slot].distance,
          cand_r[finish_index][slot].index
        };
      end
    end else begin
      result.count = walk_r[finish_index].kept;
      for (int slot = 0; slot < TRACK_CANDS; slot++) begin
        result.order[slot] = {
          2'b10, cand_r[finish_index][slot].distance, cand_r[finish_index][slot].index
        };
      end
    end
  end

  assign finish_take = finish_valid && rank_ready;

  apv_search_rank u_rank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_abort),
      .i_valid      (finish_valid),
      .o_ready      (rank_ready),
      .i_result     (result),
      .o_claim_valid(o_claim_valid),
      .i_claim_ready(i_claim_ready),
      .o_claim      (o_claim),
      .o_empty      (rank_empty),
      .o_empty_nxt  (rank_empty_nxt)
  );

  apv_search_step #(
      .CONTEXTS(CONTEXTS)
  ) u_step (
      .i_radius1      (radius1_r),
      .i_radius2      (radius2_r),
      .i_radius_near  (radius_near_r),
      .i_diagonal1    (diagonal1_r),
      .i_diagonal_near(diagonal_near_r),
      .i_bins_x_last  (i_bins_x_last),
      .i_bins_y_last  (i_bins_y_last),
      .i_track_cap    (i_track_cap),
      .i_empty_k1     (i_ctx.empty_k1),
      .i_empty_k2     (i_ctx.empty_k2),
      .i_abort        (i_abort),
      .i_walk_r       (walk_r),
      .i_accept       (accept),
      .i_accept_index (free_index),
      .i_job          (i_job),
      .i_issue_take   (issue_take),
      .i_issue_index  (issue_index),
      .i_chain_take   (chain_take),
      .i_response_live(response_live),
      .i_response_ctx (response_index),
      .i_response_op  (response_op),
      .i_ps_rsp       (i_ps_rsp),
      .i_ps_rsp_pair  (i_ps_rsp_pair),
      .i_compute_valid(compute_valid),
      .i_compute_index(pick_index_r),
      .i_compute_walk (pick_walk_r),
      .i_compute_x    (pick_x_r),
      .i_compute_y    (pick_y_r),
      .i_compute_met  (pick_met_r),
      .i_update_valid (update_valid && update.insert),
      .i_update_index (update_index),
      .i_update_count (update.count),
      .i_finish_take  (finish_take),
      .i_finish_index (finish_index),
      .o_responded    (responded),
      .o_walk_nxt     (walk_nxt)
  );

  // Reset only the walk state, the other fields are written before use
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      walk_r[c] <= walk_nxt[c];
      if (!i_rst_n) begin
        walk_r[c].state <= CTX_FREE;
      end
    end
  end

  // Follow the request registers into the next cycle, the way the skid entry fills them
  for (genvar port = 0; port < LANE_PORTS; port++) begin : g_request_next
    assign request_valid_nxt[port] = !i_abort && (issue_take[port] || chain_take[port]
        || (request_valid_r[port] && (!i_ps_req_ready[port] || !request_room[port])));
  end

  // Register the idle from the next state so that it leaves from a flop in the same cycle. It
  // stays low until stale responses have drained, because a new job must not meet them.
  always_comb begin
    idle_nxt = (request_valid_nxt == '0) && !queue_valid_nxt && rank_empty_nxt;
    if (free_nxt != '1) begin
      idle_nxt = 1'b0;
    end
    for (int port = 0; port < LANE_PORTS; port++) begin
      if (pending_nxt[port][0].valid) begin
        idle_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b1;
    end else begin
      idle_r <= idle_nxt;
    end
  end

  assign o_idle = idle_r;

`ifndef SYNTHESIS
  logic [CONTEXTS-1:0] waiting;
  logic                pending_any;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      waiting[c] = (walk_r[c].state == CTX_HEAD_WAIT) || (walk_r[c].state == CTX_REC_WAIT);
    end
  end

  always_comb begin
    pending_any = 1'b0;
    for (int port = 0; port < LANE_PORTS; port++) begin
      pending_any = pending_any || pending_r[port][0].valid;
    end
  end

  for (genvar port = 0; port < LANE_PORTS; port++) begin : g_port_check
    a_response_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ps_rsp_valid[port] |-> response[port].valid)
    else $error("apv_search_lane store response without a request");

    a_pending_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        request_sent[port] |-> !pending_r[port][PENDING_ENTRIES-1].valid || i_ps_rsp_valid[port])
    else $error("apv_search_lane more store reads unanswered than the store allows");

    logic [PENDING_ENTRIES-1:0] pending_valid;

    for (genvar entry = 0; entry < PENDING_ENTRIES; entry++) begin : g_entry
      assign pending_valid[entry] = pending_r[port][entry].valid;
    end

    a_pending_packed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (pending_valid & (pending_valid + 1'b1)) == '0)
    else $error("apv_search_lane gap in the store read queue");

    a_response_owner_waits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        response_live[port] |-> waiting[response_index[port]]
        && walk_r[response_index[port]].frame == walk_frame_e'(port))
    else $error("apv_search_lane response for a context that is not waiting on this port");

    a_sender_waits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        request_sent[port] && !i_abort |-> waiting[request_ctx_r[port][INDEX_W-1:0]])
    else $error("apv_search_lane request sent for a context that is not waiting");

    a_request_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ps_req_valid[port] && !i_ps_req_ready[port] && !i_abort |=> o_ps_req_valid[port]
        && $stable(
        o_ps_req[port]
    ))
    else $error("apv_search_lane store request changed before it was taken");

    a_context_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ps_rsp_valid[port]
        |-> {1'b0, response[port].ctx} < (CTX_W + 1)'(CONTEXTS))
    else $error("apv_search_lane response tag out of range");
  end

  a_two_responses_two_contexts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      response_live[0] && response_live[1] |-> response_index[0] != response_index[1])
  else $error("apv_search_lane two responses for one context in a cycle");

  a_reserve_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reserved_r <= RESERVE_W'(RECORD_QUEUE_DEPTH))
  else $error("apv_search_lane more record reads reserved than queue places");

  a_idle_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_idle == ((&free_mask) && (request_valid_r == '0) && !pending_any && !queue_valid
      && rank_empty))
  else $error("apv_search_lane idle flop out of step with the lane state");

  a_spare_from_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_spare == ($countones(
      free_mask
  ) > 1))
  else $error("apv_search_lane spare flop disagrees with the free contexts");

  a_ready_from_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_ready == free_valid)
  else $error("apv_search_lane ready flop disagrees with the free contexts");

  a_job_lands_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> walk_r[free_index].state == CTX_FREE)
  else $error("apv_search_lane job written over a busy context");

  // A row step reads and writes only walk fields, so it may overlap distances in flight
  a_compute_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      compute_valid && pick_walk_r.state != CTX_ROW |-> !busy[pick_index_r])
  else $error("apv_search_lane arithmetic step on a context with distances in flight");

  a_pick_still_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid_r |-> compute_request[pick_index_r])
  else $error("apv_search_lane picked context left its arithmetic state");

  a_response_not_computed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      compute_valid |-> !(response_live[0] && response_index[0] == pick_index_r)
      && !(response_live[1] && response_index[1] == pick_index_r))
  else $error("apv_search_lane response and arithmetic step on one context");

  a_update_not_computed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      update_valid && compute_valid && pick_walk_r.state != CTX_ROW |-> update_index != pick_index_r)
  else $error("apv_search_lane list update and arithmetic step on one context");

  a_cost_on_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      update_valid && update.match && walk_r[update_index].kind == JOB_ESTABLISHED
      |-> update.sel < CAND_SEL_W'(TRACK_CANDS))
  else $error("apv_search_lane continuation cost beyond the track candidates");

  a_row_near_centre :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      compute_valid && pick_walk_r.state == CTX_ROW
      |-> pick_walk_r.row >= -3'sd2 && pick_walk_r.row <= 3'sd2)
  else $error("apv_search_lane row more than two bins from the centre row");

  a_kept_below_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      finish_valid |-> CAND_COUNT_W'(walk_r[finish_index].kept) <= i_track_cap)
  else $error("apv_search_lane more one-point candidates kept than max_cand");

  // Record independently of the yield flag which ports owe a waiting context its turn
  logic [LANE_PORTS-1:0] owed_r;

  for (genvar port = 0; port < LANE_PORTS; port++) begin : g_chain_check
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_abort) begin
        owed_r[port] <= 1'b0;
      end else if (issue_take[port]) begin
        owed_r[port] <= 1'b0;
      end else if (chain_take[port] && port_waiting[port]) begin
        owed_r[port] <= 1'b1;
      end
    end

    a_waiting_go_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r[port] |-> !chain_take[port])
    else $error("apv_search_lane chained read sent ahead of a context held back before");

    a_chain_continues_walk :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        chain_take[port] |-> walk_r[response_index[port]].frame == walk_frame_e'(port)
        && (responded[port].state == CTX_HEAD || responded[port].state == CTX_REC))
    else $error("apv_search_lane chained read outside a walk of this port");
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_free_check
    a_free_next :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        free_nxt[c] == (walk_nxt[c].state == CTX_FREE))
    else $error("apv_search_lane free count disagrees with the next context state");
  end

  // Measure how far each bin answered to a collecting walk lies from the walk centre
  logic [LANE_PORTS-1:0][Q_W:0] bin_reach;
  logic [LANE_PORTS-1:0] collect_head;

  for (genvar port = 0; port < LANE_PORTS; port++) begin : g_walk_check
    always_comb begin
      logic signed [Q_W:0] centre_x;
      logic signed [Q_W:0] centre_y;
      logic signed [Q_W:0] lo_x;
      logic signed [Q_W:0] lo_y;
      logic signed [Q_W:0] gap_x;
      logic signed [Q_W:0] gap_y;
      centre_x = (Q_W + 1)'(walk_r[response_index[port]].qx);
      centre_y = (Q_W + 1)'(walk_r[response_index[port]].qy);
      lo_x = $signed((Q_W + 1)'(walk_r[response_index[port]].bx) << OFF_W);
      lo_y = $signed((Q_W + 1)'(walk_r[response_index[port]].by) << OFF_W);
      gap_x = '0;
      gap_y = '0;
      if (centre_x < lo_x) gap_x = lo_x - centre_x;
      else if (centre_x > lo_x + (Q_W + 1)'(511)) gap_x = centre_x - lo_x - (Q_W + 1)'(511);
      if (centre_y < lo_y) gap_y = lo_y - centre_y;
      else if (centre_y > lo_y + (Q_W + 1)'(511)) gap_y = centre_y - lo_y - (Q_W + 1)'(511);
      bin_reach[port] = gap_x + gap_y;
      collect_head[port] = response_live[port] && response_op[port] == PS_HEAD
          && walk_r[response_index[port]].phase == PHASE_COLLECT;
    end

    // A collecting walk reads only bins that hold a point with |dx| + |dy| <= sqrt(2 r^2)
    a_collect_bin_in_reach :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        collect_head[port] |-> bin_reach[port] <= (Q_W + 1)'(
        (walk_r[response_index[port]].kind == JOB_ESTABLISHED) ? diagonal1_r : diagonal_near_r))
    else $error("apv_search_lane collecting walk read a bin beyond its clipping diamond");

    // Keep the wait state of a context in step with the kind of read it waits for
    a_wait_state_matches_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        response_live[port] |-> (walk_r[response_index[port]].state == CTX_HEAD_WAIT)
        == (response_op[port] == PS_HEAD))
    else $error("apv_search_lane context waits in the state of the other kind of read");
  end

  a_abort_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> &free_mask)
  else $error("apv_search_lane abort left a context busy");

  a_radii_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      derived_valid_r |-> radius1_r == i_radius1 && radius2_r == i_radius2
      && radius_near_r == i_radius_near && diagonal1_r == i_diagonal1
      && diagonal_near_r == i_diagonal_near)
  else $error("apv_search_lane registered radii differ from the inputs while valid");

  a_step_on_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) compute_valid |-> derived_valid_r)
  else $error("apv_search_lane arithmetic step before the radii settled");

  a_contexts_fit :
  assert property (@(posedge i_clk) CONTEXTS <= (1 << CTX_W))
  else $error("apv_search_lane more contexts than the context tag holds");
`endif

endmodule
