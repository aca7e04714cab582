// Search context next state

module apv_search_step
  import apv_pkg::*;
  import apv_search_pkg::*;
#(
    parameter int unsigned CONTEXTS = SEARCH_CONTEXTS,
    parameter int unsigned INDEX_W  = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1
) (
    input logic [RADIUS_W-1:0] i_radius1,
    input logic [RADIUS_W-1:0] i_radius2,
    input logic [RADIUS_W-1:0] i_radius_birth,
    input logic [  BINX_W-1:0] i_bins_x_last,
    input logic [  BINY_W-1:0] i_bins_y_last,
    input logic                i_empty_k1,
    input logic                i_empty_k2,
    input logic                i_abort,
    input ctx_t                i_ctx_r       [CONTEXTS],

    // New job
    input logic               i_accept,
    input logic [INDEX_W-1:0] i_accept_index,
    input job_t               i_job,

    // Granted store request
    input logic               i_issue_take,
    input logic [INDEX_W-1:0] i_issue_index,

    // Store response
    input logic                  i_response_live,
    input logic    [INDEX_W-1:0] i_response_ctx,
    input ps_op_e                i_response_op,
    input ps_rsp_t               i_ps_rsp,

    // Shared arithmetic step
    input logic               i_compute_valid,
    input logic [INDEX_W-1:0] i_compute_index,
    input ctx_t               i_compute_ctx,

    // Candidate list change
    input logic    i_update_valid,
    input update_t i_update,

    // Result taken by ranking
    input logic               i_finish_take,
    input logic [INDEX_W-1:0] i_finish_index,

    output ctx_t o_ctx_nxt[CONTEXTS]
);

  localparam int unsigned BIN_PAD_X = BIN_COORD_W - BINX_W;
  localparam int unsigned BIN_PAD_Y = BIN_COORD_W - BINY_W;

  logic unused_particle;

  // Births find their particle by position and never use its index
  assign unused_particle = ^i_job.particle;

  // Give up on the current birth candidate and move to the next one
  function automatic ctx_t next_candidate(input ctx_t owner);
    ctx_t updated;
    updated = owner;
    if (CAND_COUNT_W'(owner.sel) + 1'b1 < owner.count) begin
      updated.sel   = owner.sel + 1'b1;
      updated.state = CTX_LINK;
    end else if (owner.count == CAND_COUNT_W'(CAND_N)) begin
      // Walk again for the orphans beyond the last one kept, because every kept one failed
      updated.floor_valid = 1'b1;
      updated.floor_dist  = owner.cand[CAND_N-1].distance;
      updated.floor_index = owner.cand[CAND_N-1].index;
      updated.count       = '0;
      updated.sel         = '0;
      updated.qx          = owner.base_x >>> 1;
      updated.qy          = owner.base_y >>> 1;
      updated.phase       = PHASE_COLLECT;
      updated.frame       = WALK_K;
      updated.state       = CTX_BOX;
    end else begin
      updated.found = 1'b0;
      updated.state = CTX_FINISH;
    end
    return updated;
  endfunction

  // Move to the next bin of the box, or end the walk
  function automatic ctx_t advance_bin(input ctx_t owner);
    ctx_t updated;
    updated = owner;
    if (owner.bx != owner.bx_hi) begin
      updated.bx    = owner.bx + 1'b1;
      updated.state = CTX_HEAD;
    end else if (owner.by != owner.by_hi) begin
      updated.bx    = owner.bx_lo;
      updated.by    = owner.by + 1'b1;
      updated.state = CTX_HEAD;
    end else begin
      updated.state = CTX_DRAIN;
    end
    return updated;
  endfunction

  // Clip the box of a circle to the bins of the frame
  function automatic ctx_t start_walk(input ctx_t owner, input logic [RADIUS_W-1:0] radius,
                                      input logic [BINX_W-1:0] x_last,
                                      input logic [BINY_W-1:0] y_last);
    ctx_t updated;
    logic signed [Q_W-1:0] lo_x;
    logic signed [Q_W-1:0] hi_x;
    logic signed [Q_W-1:0] lo_y;
    logic signed [Q_W-1:0] hi_y;
    logic [BIN_COORD_W-1:0] lo_bin_x;
    logic [BIN_COORD_W-1:0] hi_bin_x;
    logic [BIN_COORD_W-1:0] lo_bin_y;
    logic [BIN_COORD_W-1:0] hi_bin_y;
    logic empty;
    updated  = owner;
    lo_x     = owner.qx - $signed({{(Q_W - RADIUS_W) {1'b0}}, radius});
    hi_x     = owner.qx + $signed({{(Q_W - RADIUS_W) {1'b0}}, radius});
    lo_y     = owner.qy - $signed({{(Q_W - RADIUS_W) {1'b0}}, radius});
    hi_y     = owner.qy + $signed({{(Q_W - RADIUS_W) {1'b0}}, radius});
    lo_bin_x = lo_x[Q_W-1] ? '0 : lo_x[Q_W-1:OFF_W];
    hi_bin_x = hi_x[Q_W-1:OFF_W];
    lo_bin_y = lo_y[Q_W-1] ? '0 : lo_y[Q_W-1:OFF_W];
    hi_bin_y = hi_y[Q_W-1:OFF_W];
    if (hi_bin_x > {{BIN_PAD_X{1'b0}}, x_last}) begin
      hi_bin_x = {{BIN_PAD_X{1'b0}}, x_last};
    end
    if (hi_bin_y > {{BIN_PAD_Y{1'b0}}, y_last}) begin
      hi_bin_y = {{BIN_PAD_Y{1'b0}}, y_last};
    end
    empty = hi_x[Q_W-1] || hi_y[Q_W-1]
         || (lo_bin_x > {{BIN_PAD_X{1'b0}}, x_last})
         || (lo_bin_y > {{BIN_PAD_Y{1'b0}}, y_last});
    updated.bx_lo = lo_bin_x[BINX_W-1:0];
    updated.bx_hi = hi_bin_x[BINX_W-1:0];
    updated.by_hi = hi_bin_y[BINY_W-1:0];
    updated.bx = lo_bin_x[BINX_W-1:0];
    updated.by = lo_bin_y[BINY_W-1:0];
    updated.state = empty ? CTX_DRAIN : CTX_HEAD;
    return updated;
  endfunction

  always_comb begin
    ctx_t owner;
    ctx_t updated;
    logic stop;
    logic [RADIUS_W-1:0] radius;
    cand_t [CAND_N-1:0] shifted;
    logic [POS_W-1:0] chosen_x;
    logic [POS_W-1:0] chosen_y;
    logic chosen_matched;

    owner          = '0;
    updated        = '0;
    stop           = 1'b0;
    radius         = '0;
    shifted        = '0;
    chosen_x       = '0;
    chosen_y       = '0;
    chosen_matched = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      o_ctx_nxt[c] = i_ctx_r[c];
    end

    // Load a new job
    if (i_accept) begin
      updated                   = i_ctx_r[i_accept_index];
      updated.state             = CTX_SETUP;
      updated.kind              = i_job.kind;
      updated.tag               = i_job.tag;
      updated.track             = i_job.track;
      updated.round             = i_job.round;
      updated.rank              = i_job.rank;
      updated.qx                = $signed({{(Q_W - POS_W) {1'b0}}, i_job.px});
      updated.qy                = $signed({{(Q_W - POS_W) {1'b0}}, i_job.py});
      updated.base_x            = Q_W'(i_job.vx);
      updated.base_y            = Q_W'(i_job.vy);
      updated.phase             = PHASE_COLLECT;
      updated.frame             = (i_job.kind == JOB_TRACK) ? WALK_K1 : WALK_K;
      updated.floor_valid       = 1'b0;
      updated.count             = '0;
      updated.sel               = '0;
      updated.found             = 1'b0;
      o_ctx_nxt[i_accept_index] = updated;
    end

    // Wait for the granted request
    if (i_issue_take) begin
      unique case (i_ctx_r[i_issue_index].state)
        CTX_HEAD: o_ctx_nxt[i_issue_index].state = CTX_HEAD_WAIT;
        CTX_REC:  o_ctx_nxt[i_issue_index].state = CTX_REC_WAIT;
        default:  o_ctx_nxt[i_issue_index].state = CTX_LINK_WAIT;
      endcase
    end

    // Follow the bin list, or take the linked bit
    if (i_response_live) begin
      owner = i_ctx_r[i_response_ctx];
      updated = owner;
      // End a birth continuation walk at its first hit, one is enough
      stop    = (owner.kind == JOB_BIRTH) && (owner.phase == PHASE_COST)
             && owner.cand[owner.sel].matched;
      unique case (i_response_op)
        PS_HEAD: begin
          if (i_ps_rsp.head.nonempty && !stop) begin
            updated.index = i_ps_rsp.head.index;
            updated.state = CTX_REC;
          end else begin
            updated = advance_bin(owner);
          end
        end
        PS_REC: begin
          if (i_ps_rsp.rec.next < owner.index && !stop) begin
            updated.index = i_ps_rsp.rec.next;
            updated.state = CTX_REC;
          end else begin
            updated = advance_bin(owner);
          end
        end
        default: begin
          updated.state = i_ps_rsp.linked ? CTX_NEXT : CTX_CAND;
        end
      endcase
      if (stop && i_response_op != PS_LINKED) begin
        updated.state = CTX_DRAIN;
      end
      o_ctx_nxt[i_response_ctx].state = updated.state;
      o_ctx_nxt[i_response_ctx].index = updated.index;
      o_ctx_nxt[i_response_ctx].bx    = updated.bx;
      o_ctx_nxt[i_response_ctx].by    = updated.by;
    end

    // Insert a candidate, or keep a better continuation
    if (i_update_valid) begin
      shifted = i_ctx_r[i_update.ctx[INDEX_W-1:0]].cand;
      for (int slot = CAND_N - 1; slot >= 1; slot--) begin
        if (slot > int'(i_update.position)) begin
          shifted[slot] = shifted[slot-1];
        end
      end
      shifted[i_update.position] = i_update.fresh;
      if (i_update.insert) begin
        o_ctx_nxt[i_update.ctx[INDEX_W-1:0]].cand  = shifted;
        o_ctx_nxt[i_update.ctx[INDEX_W-1:0]].count = i_update.count;
      end
      if (i_update.match) begin
        o_ctx_nxt[i_update.ctx[INDEX_W-1:0]].cand[i_update.sel].matched = 1'b1;
        o_ctx_nxt[i_update.ctx[INDEX_W-1:0]].cand[i_update.sel].cost    = i_update.cost;
      end
    end

    // Run one arithmetic or decision step
    if (i_compute_valid) begin
      owner          = i_compute_ctx;
      updated        = owner;
      chosen_x       = owner.cand[owner.sel].x;
      chosen_y       = owner.cand[owner.sel].y;
      chosen_matched = owner.cand[owner.sel].matched;
      unique case (owner.state)
        CTX_SETUP: begin
          if (owner.kind == JOB_TRACK) begin
            updated.qx     = owner.qx + owner.base_x;
            updated.qy     = owner.qy + owner.base_y;
            updated.base_x = (owner.qx <<< 1) + owner.base_x;
            updated.base_y = (owner.qy <<< 1) + owner.base_y;
          end else begin
            updated.base_x = owner.qx <<< 1;
            updated.base_y = owner.qy <<< 1;
          end
          updated.state = CTX_BOX;
        end
        CTX_BOX: begin
          if (owner.phase == PHASE_COST) begin
            radius = i_radius2;
          end else if (owner.kind == JOB_TRACK) begin
            radius = i_radius1;
          end else begin
            radius = i_radius_birth;
          end
          updated = start_walk(owner, radius, i_bins_x_last, i_bins_y_last);
          // Skip the walk of a frame that stands in empty at the end of a run
          if ((owner.frame == WALK_K1 && i_empty_k1) || (owner.frame == WALK_K2 && i_empty_k2)) begin
            updated.state = CTX_DRAIN;
          end
        end
        CTX_DRAIN: begin
          if (owner.phase == PHASE_COLLECT) begin
            updated.sel = '0;
            if (owner.count == '0) begin
              updated.state = CTX_FINISH;
            end else if (owner.kind == JOB_TRACK) begin
              updated.state = CTX_CAND;
            end else begin
              updated.state = CTX_LINK;
            end
          end else if (owner.kind == JOB_TRACK) begin
            if (CAND_COUNT_W'(owner.sel) + 1'b1 >= owner.count) begin
              updated.state = CTX_FINISH;
            end else begin
              updated.sel   = owner.sel + 1'b1;
              updated.state = CTX_CAND;
            end
          end else if (chosen_matched) begin
            updated.found = 1'b1;
            updated.state = CTX_FINISH;
          end else begin
            updated = next_candidate(owner);
          end
        end
        CTX_NEXT: begin
          updated = next_candidate(owner);
        end
        CTX_CAND: begin
          if (owner.kind == JOB_TRACK) begin
            updated.qx    = $signed({{(Q_W - POS_W - 1) {1'b0}}, chosen_x, 1'b0}) - owner.base_x;
            updated.qy    = $signed({{(Q_W - POS_W - 1) {1'b0}}, chosen_y, 1'b0}) - owner.base_y;
            updated.state = CTX_CAND_ADD;
          end else begin
            updated.qx    = owner.base_x - $signed({{(Q_W - POS_W) {1'b0}}, chosen_x});
            updated.qy    = owner.base_y - $signed({{(Q_W - POS_W) {1'b0}}, chosen_y});
            updated.phase = PHASE_COST;
            updated.frame = WALK_K2;
            updated.state = CTX_BOX;
          end
        end
        default: begin
          updated.qx    = owner.qx + $signed({{(Q_W - POS_W) {1'b0}}, chosen_x});
          updated.qy    = owner.qy + $signed({{(Q_W - POS_W) {1'b0}}, chosen_y});
          updated.phase = PHASE_COST;
          updated.frame = WALK_K2;
          updated.state = CTX_BOX;
        end
      endcase
      // Write back only the fields a step can change
      o_ctx_nxt[i_compute_index].state = updated.state;
      o_ctx_nxt[i_compute_index].qx = updated.qx;
      o_ctx_nxt[i_compute_index].qy = updated.qy;
      o_ctx_nxt[i_compute_index].base_x = updated.base_x;
      o_ctx_nxt[i_compute_index].base_y = updated.base_y;
      o_ctx_nxt[i_compute_index].phase = updated.phase;
      o_ctx_nxt[i_compute_index].frame = updated.frame;
      o_ctx_nxt[i_compute_index].bx = updated.bx;
      o_ctx_nxt[i_compute_index].by = updated.by;
      o_ctx_nxt[i_compute_index].bx_lo = updated.bx_lo;
      o_ctx_nxt[i_compute_index].bx_hi = updated.bx_hi;
      o_ctx_nxt[i_compute_index].by_hi = updated.by_hi;
      o_ctx_nxt[i_compute_index].floor_valid = updated.floor_valid;
      o_ctx_nxt[i_compute_index].floor_dist = updated.floor_dist;
      o_ctx_nxt[i_compute_index].floor_index = updated.floor_index;
      o_ctx_nxt[i_compute_index].count = updated.count;
      o_ctx_nxt[i_compute_index].sel = updated.sel;
      o_ctx_nxt[i_compute_index].found = updated.found;
    end

    // Release a context once ranking has its result
    if (i_finish_take) begin
      o_ctx_nxt[i_finish_index].state = CTX_FREE;
    end

    // Drop every job at once
    if (i_abort) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        o_ctx_nxt[c].state = CTX_FREE;
      end
    end
  end

endmodule
