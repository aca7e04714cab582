// Search context next state

module apv_search_step
  import apv_pkg::*;
  import apv_search_pkg::*;
#(
    parameter int unsigned CONTEXTS = SEARCH_CONTEXTS,
    parameter int unsigned INDEX_W  = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1
) (
    input logic  [    RADIUS_W-1:0] i_radius1,
    input logic  [    RADIUS_W-1:0] i_radius2,
    input logic  [    RADIUS_W-1:0] i_radius_near,
    input logic  [  DIAGONAL_W-1:0] i_diagonal1,
    input logic  [  DIAGONAL_W-1:0] i_diagonal_near,
    input logic  [      BINX_W-1:0] i_bins_x_last,
    input logic  [      BINY_W-1:0] i_bins_y_last,
    input logic  [CAND_COUNT_W-1:0] i_track_cap,
    input logic                     i_empty_k1,
    input logic                     i_empty_k2,
    input logic                     i_abort,
    input walk_t [    CONTEXTS-1:0] i_walk_r,

    // New job
    input logic               i_accept,
    input logic [INDEX_W-1:0] i_accept_index,
    input job_t               i_job,

    // Granted store requests, one per port
    input logic [LANE_PORTS-1:0]              i_issue_take,
    input logic [LANE_PORTS-1:0][INDEX_W-1:0] i_issue_index,

    // Reads sent straight from an answer, one per port
    input logic [LANE_PORTS-1:0] i_chain_take,

    // Store responses, one per port and never two for one context
    input logic    [LANE_PORTS-1:0]              i_response_live,
    input logic    [LANE_PORTS-1:0][INDEX_W-1:0] i_response_ctx,
    input ps_op_e  [LANE_PORTS-1:0]              i_response_op,
    input ps_rsp_t [LANE_PORTS-1:0]              i_ps_rsp,
    input head_t   [LANE_PORTS-1:0]              i_ps_rsp_pair,

    // Shared arithmetic step on a copy of the picked context
    input logic                       i_compute_valid,
    input logic        [ INDEX_W-1:0] i_compute_index,
    input walk_t                      i_compute_walk,
    input logic signed [OFFSET_W-1:0] i_compute_x,
    input logic signed [OFFSET_W-1:0] i_compute_y,
    input logic                       i_compute_met,

    // Candidate list growth
    input logic                    i_update_valid,
    input logic [     INDEX_W-1:0] i_update_index,
    input logic [CAND_COUNT_W-1:0] i_update_count,

    // Result taken by ranking
    input logic               i_finish_take,
    input logic [INDEX_W-1:0] i_finish_index,

    output walk_t [LANE_PORTS-1:0] o_responded,
    output walk_t [  CONTEXTS-1:0] o_walk_nxt
);

  localparam int unsigned BIN_PAD_X = BIN_COORD_W - BINX_W;
  localparam int unsigned BIN_PAD_Y = BIN_COORD_W - BINY_W;

  // Move to the next bin of the box, or end the walk
  function automatic walk_t next_bin(input walk_t owner);
    walk_t updated;
    updated = owner;
    if (owner.bx != owner.bx_hi) begin
      updated.bx    = owner.bx + 1'b1;
      updated.state = CTX_HEAD;
    end else if (owner.by != owner.by_hi) begin
      updated.bx    = owner.bx_lo;
      updated.by    = owner.by + 1'b1;
      updated.row   = owner.row + 1'b1;
      updated.state = (owner.phase == PHASE_COLLECT) ? CTX_ROW : CTX_HEAD;
    end else begin
      updated.state = CTX_DRAIN;
    end
    return updated;
  endfunction

  // Take the head of the next bin of the row from the pair that came with the last head, and
  // move past that bin when it is empty
  function automatic walk_t advance_bin(input walk_t owner);
    walk_t updated;
    updated = next_bin(owner);
    if (owner.pair_valid && owner.bx != owner.bx_hi) begin
      if (owner.pair.nonempty) begin
        updated.index = owner.pair.index;
        updated.state = CTX_REC;
      end else begin
        updated = next_bin(updated);
      end
    end
    updated.pair_valid = 1'b0;
    return updated;
  endfunction

  // Half-width of a row whose nearest point is dy from the centre. A point within r of the
  // centre has dx + dy <= sqrt(2 r^2), so columns beyond diagonal - dy hold none of its points.
  function automatic logic [RADIUS_W-1:0] row_half(input logic [DIAGONAL_W-1:0] diagonal,
                                                   input logic [DIAGONAL_W-1:0] dy,
                                                   input logic [RADIUS_W-1:0] radius);
    logic [DIAGONAL_W:0] room;
    room = {1'b0, diagonal} - {1'b0, dy};
    if (room[DIAGONAL_W]) begin
      return '0;
    end else if (room[DIAGONAL_W-1:0] > DIAGONAL_W'(radius)) begin
      return radius;
    end
    return room[RADIUS_W-1:0];
  endfunction

  // Clip the columns of the current row to its half-width and the frame, or skip the row
  function automatic walk_t start_row(input walk_t owner, input logic [RADIUS_W-1:0] radius,
                                      input logic [DIAGONAL_W-1:0] diagonal,
                                      input logic [BINX_W-1:0] x_last);
    walk_t updated;
    logic [OFF_W-1:0] offset;
    logic [DIAGONAL_W-1:0] gap;
    logic [RADIUS_W-1:0] half;
    logic signed [Q_W-1:0] lo_x;
    logic signed [Q_W-1:0] hi_x;
    logic [BIN_COORD_W-1:0] lo_bin_x;
    logic [BIN_COORD_W-1:0] hi_bin_x;
    updated = owner;

    // Find the half-width from the gap between the centre and the row's nearest point
    offset  = owner.qy[OFF_W-1:0];
    case (owner.row)
      ROW_W'(-2): gap = DIAGONAL_W'(offset) + DIAGONAL_W'(513);
      ROW_W'(-1): gap = DIAGONAL_W'(offset) + 1'b1;
      ROW_W'(1):  gap = DIAGONAL_W'(512) - DIAGONAL_W'(offset);
      ROW_W'(2):  gap = DIAGONAL_W'(1024) - DIAGONAL_W'(offset);
      default:    gap = '0;
    endcase
    half     = (owner.row == '0) ? radius : row_half(diagonal, gap, radius);

    lo_x     = owner.qx - $signed({{(Q_W - RADIUS_W) {1'b0}}, half});
    hi_x     = owner.qx + $signed({{(Q_W - RADIUS_W) {1'b0}}, half});
    lo_bin_x = lo_x[Q_W-1] ? '0 : lo_x[Q_W-1:OFF_W];
    hi_bin_x = hi_x[Q_W-1:OFF_W];
    if (hi_bin_x > {{BIN_PAD_X{1'b0}}, x_last}) begin
      hi_bin_x = {{BIN_PAD_X{1'b0}}, x_last};
    end
    updated.bx_lo = lo_bin_x[BINX_W-1:0];
    updated.bx_hi = hi_bin_x[BINX_W-1:0];
    updated.bx    = lo_bin_x[BINX_W-1:0];
    updated.state = CTX_HEAD;
    if (hi_x[Q_W-1] || lo_bin_x > {{BIN_PAD_X{1'b0}}, x_last}) begin
      if (owner.by != owner.by_hi) begin
        updated.by    = owner.by + 1'b1;
        updated.row   = owner.row + 1'b1;
        updated.state = CTX_ROW;
      end else begin
        updated.state = CTX_DRAIN;
      end
    end
    return updated;
  endfunction

  // Clip the box of a circle to the bins of the frame
  function automatic walk_t start_walk(input walk_t owner, input logic [RADIUS_W-1:0] radius,
                                       input logic [BINX_W-1:0] x_last,
                                       input logic [BINY_W-1:0] y_last);
    walk_t updated;
    logic signed [BIN_COORD_W-1:0] centre_row;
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

    // Count rows from the centre row, for the half-widths of a collecting walk
    centre_row = owner.qy[Q_W-1:OFF_W];
    updated.row = ROW_W'($signed(lo_bin_y) - centre_row);
    if (!empty && owner.phase == PHASE_COLLECT) begin
      updated.state = CTX_ROW;
    end
    return updated;
  endfunction

  // Check the next near particle, or give up when none is left
  function automatic walk_t next_near(input walk_t owner);
    walk_t updated;
    updated = owner;
    if (CAND_COUNT_W'(owner.sel) + 1'b1 < owner.count) begin
      updated.sel   = owner.sel + 1'b1;
      updated.state = CTX_CAND;
    end else begin
      updated.state = CTX_FINISH;
    end
    return updated;
  endfunction

  // Work out the answers and the step once, from the context each addresses
  walk_t [LANE_PORTS-1:0] responded;
  walk_t                  computed;

  // Follow the bin lists
  for (genvar port = 0; port < LANE_PORTS; port++) begin : g_follow
    always_comb begin
      walk_t owner;
      owner = i_walk_r[i_response_ctx[port]];
      if (i_response_op[port] == PS_HEAD) begin
        owner.pair       = i_ps_rsp_pair[port];
        owner.pair_valid = (owner.bx[HEAD_LANE_W-1:0] != '1);
      end
      responded[port] = owner;
      if (i_response_op[port] == PS_HEAD) begin
        if (i_ps_rsp[port].head.nonempty) begin
          responded[port].index = i_ps_rsp[port].head.index;
          responded[port].state = CTX_REC;
        end else begin
          responded[port] = advance_bin(owner);
        end
      end else begin
        if (i_ps_rsp[port].rec.next < owner.index) begin
          responded[port].index = i_ps_rsp[port].rec.next;
          responded[port].state = CTX_REC;
        end else begin
          responded[port] = advance_bin(owner);
        end
      end
    end
  end

  assign o_responded = responded;

  // Run one arithmetic or decision step
  always_comb begin
    walk_t owner;
    logic [RADIUS_W-1:0] radius;
    logic [DIAGONAL_W-1:0] diagonal;
    owner    = i_compute_walk;
    computed = owner;
    radius   = '0;
    diagonal = '0;
    unique case (owner.state)
      // A rank at or past max_cand has no candidate, so it needs no walk. The cap is read
      // here rather than at acceptance, because a job can arrive with a new context.
      CTX_SETUP: begin
        if (CAND_COUNT_W'(owner.rank) >= i_track_cap) begin
          computed.state = CTX_FINISH;
        end else if (owner.kind == JOB_ESTABLISHED) begin
          computed.qx     = owner.qx + owner.base_x;
          computed.qy     = owner.qy + owner.base_y;
          computed.base_x = owner.qx + (owner.base_x <<< 1);
          computed.base_y = owner.qy + (owner.base_y <<< 1);
          computed.state  = CTX_BOX;
        end else begin
          computed.base_x = owner.qx;
          computed.base_y = owner.qy;
          computed.state  = CTX_BOX;
        end
      end
      CTX_BOX: begin
        if (owner.phase == PHASE_COST) begin
          radius = i_radius2;
        end else if (owner.kind == JOB_ESTABLISHED) begin
          radius = i_radius1;
        end else begin
          radius = i_radius_near;
        end
        computed = start_walk(owner, radius, i_bins_x_last, i_bins_y_last);
        // Skip the walk of a frame that stands in empty at the end of a run
        if ((owner.frame == WALK_K1 && i_empty_k1) || (owner.frame == WALK_K2 && i_empty_k2)) begin
          computed.state = CTX_DRAIN;
        end
      end
      CTX_ROW: begin
        radius   = (owner.kind == JOB_ESTABLISHED) ? i_radius1 : i_radius_near;
        diagonal = (owner.kind == JOB_ESTABLISHED) ? i_diagonal1 : i_diagonal_near;
        computed = start_row(owner, radius, diagonal, i_bins_x_last);
      end
      CTX_DRAIN: begin
        if (owner.phase == PHASE_COLLECT) begin
          computed.sel   = '0;
          computed.state = (owner.count == '0) ? CTX_FINISH : CTX_CAND;
        end else if (owner.kind == JOB_ESTABLISHED) begin
          computed = next_near(owner);
        end else if (i_compute_met) begin
          // Keep a confirmed near particle, and stop once max_cand are kept
          computed.kept = owner.kept + 1'b1;
          if (CAND_COUNT_W'(owner.kept) + 1'b1 >= i_track_cap) begin
            computed.state = CTX_FINISH;
          end else begin
            computed = next_near(computed);
          end
        end else begin
          computed = next_near(owner);
        end
      end
      CTX_CAND: begin
        computed.qx    = owner.base_x + (Q_W'(i_compute_x) <<< 1);
        computed.qy    = owner.base_y + (Q_W'(i_compute_y) <<< 1);
        computed.phase = PHASE_COST;
        computed.frame = WALK_K2;
        computed.state = (owner.kind == JOB_ESTABLISHED) ? CTX_CAND_ADD : CTX_BOX;
      end
      default: begin
        computed.qx    = owner.qx + Q_W'(i_compute_x);
        computed.qy    = owner.qy + Q_W'(i_compute_y);
        computed.state = CTX_BOX;
      end
    endcase
  end

  // Apply the sources to each context in order, the later one winning
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      o_walk_nxt[c] = i_walk_r[c];

      // Load a new job
      if (i_accept && i_accept_index == INDEX_W'(c)) begin
        o_walk_nxt[c].state  = CTX_SETUP;
        o_walk_nxt[c].kind   = i_job.kind;
        o_walk_nxt[c].track  = i_job.track;
        o_walk_nxt[c].round  = i_job.round;
        o_walk_nxt[c].rank   = i_job.rank;
        o_walk_nxt[c].qx     = $signed({{(Q_W - POS_W) {1'b0}}, i_job.px});
        o_walk_nxt[c].qy     = $signed({{(Q_W - POS_W) {1'b0}}, i_job.py});
        o_walk_nxt[c].base_x = Q_W'(i_job.vx);
        o_walk_nxt[c].base_y = Q_W'(i_job.vy);
        o_walk_nxt[c].phase  = PHASE_COLLECT;
        o_walk_nxt[c].frame  = WALK_K1;
        o_walk_nxt[c].count  = '0;
        o_walk_nxt[c].sel    = '0;
        o_walk_nxt[c].kept   = '0;
      end

      // Wait for the granted requests
      for (int port = 0; port < LANE_PORTS; port++) begin
        if (i_issue_take[port] && i_issue_index[port] == INDEX_W'(c)) begin
          o_walk_nxt[c].state = (i_walk_r[c].state == CTX_HEAD) ? CTX_HEAD_WAIT : CTX_REC_WAIT;
        end
      end

      // Take the bin list answers
      for (int port = 0; port < LANE_PORTS; port++) begin
        if (i_response_live[port] && i_response_ctx[port] == INDEX_W'(c)) begin
          o_walk_nxt[c].state      = responded[port].state;
          o_walk_nxt[c].index      = responded[port].index;
          o_walk_nxt[c].bx         = responded[port].bx;
          o_walk_nxt[c].by         = responded[port].by;
          o_walk_nxt[c].row        = responded[port].row;
          o_walk_nxt[c].pair       = responded[port].pair;
          o_walk_nxt[c].pair_valid = responded[port].pair_valid;
          if (i_chain_take[port]) begin
            o_walk_nxt[c].state = (responded[port].state == CTX_HEAD) ? CTX_HEAD_WAIT : CTX_REC_WAIT;
          end
        end
      end

      // Count an inserted candidate
      if (i_update_valid && i_update_index == INDEX_W'(c)) begin
        o_walk_nxt[c].count = i_update_count;
      end

      // Write back only the fields a step can change
      if (i_compute_valid && i_compute_index == INDEX_W'(c)) begin
        o_walk_nxt[c].state  = computed.state;
        o_walk_nxt[c].qx     = computed.qx;
        o_walk_nxt[c].qy     = computed.qy;
        o_walk_nxt[c].base_x = computed.base_x;
        o_walk_nxt[c].base_y = computed.base_y;
        o_walk_nxt[c].phase  = computed.phase;
        o_walk_nxt[c].frame  = computed.frame;
        o_walk_nxt[c].bx     = computed.bx;
        o_walk_nxt[c].by     = computed.by;
        o_walk_nxt[c].bx_lo  = computed.bx_lo;
        o_walk_nxt[c].bx_hi  = computed.bx_hi;
        o_walk_nxt[c].by_hi  = computed.by_hi;
        o_walk_nxt[c].row    = computed.row;
        o_walk_nxt[c].sel    = computed.sel;
        o_walk_nxt[c].kept   = computed.kept;
      end

      // Release a context once ranking has its result, or drop every job at once
      if ((i_finish_take && i_finish_index == INDEX_W'(c)) || i_abort) begin
        o_walk_nxt[c].state = CTX_FREE;
      end
    end
  end

endmodule
