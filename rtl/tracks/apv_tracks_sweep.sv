// Coast, end and late pass

module apv_tracks_sweep
  import apv_pkg::*;
  import apv_tracks_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  sweep_mode_e               i_mode,
    input  logic                      i_abort,
    output logic                      o_busy,
    input  logic        [COUNT_W-1:0] i_hwm,
    input  logic                      i_mark,
    input  logic                      i_none_held,
    input  logic        [  GAP_W-1:0] i_gap_limit,
    input  logic        [  DIM_W-1:0] i_width,
    input  logic        [  DIM_W-1:0] i_height,
    input  logic        [FRAME_W-1:0] i_frame,

    // Track table
    output logic       o_tab_valid,
    output table_req_t o_tab_req,
    input  track_t     i_tab_rdata,

    // Round state look-up
    output logic        o_lookup_valid,
    input  logic        i_lookup_ready,
    output lookup_req_t o_lookup,
    input  logic        i_lookup_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // Only the holds flag decides a coast
    input  lookup_rsp_t i_lookup_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Records
    input  logic i_out_room,
    output logic o_rec_push,
    output rec_t o_rec,

    output logic o_end_lost,
    output logic o_end_late,
    output logic o_end_stop
);

  typedef enum logic [1:0] {
    ACT_NONE  = 2'd0,
    ACT_COAST = 2'd1,
    ACT_END   = 2'd2
  } action_e;

  logic                      active_r;
  logic                      active_nxt;
  sweep_mode_e               mode_r;
  logic        [COUNT_W-1:0] index_r;
  logic        [COUNT_W-1:0] index_nxt;
  logic                      stage1_valid_r;
  logic        [  TRK_W-1:0] stage1_track_r;
  logic                      stage2_valid_r;
  logic        [  TRK_W-1:0] stage2_track_r;
  track_t                    stage2_entry_r;
  action_e                   stage3_action_r;
  logic        [  TRK_W-1:0] stage3_track_r;
  track_t                    stage3_entry_r;

  logic                      coasting;
  end_reason_e               reason;
  logic                      stopping;
  logic                      pass_left;
  logic                      port_taken;
  logic                      issue;
  action_e                   action;
  track_t                    coasted;
  logic        [  POS_W-1:0] x_limit;
  logic        [  POS_W-1:0] y_limit;
  /* verilator lint_off UNUSEDSIGNAL */  // Clamped y is below 32768, bit 15 is always zero
  logic        [  POS_W-1:0] coast_y;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      drained;
  logic                      finished;

  // Abort stops only the coast pass, the late and stop passes always run to the end
  assign coasting = mode_r == SWEEP_COAST;
  assign stopping = coasting && i_abort;
  assign pass_left = index_r < i_hwm;
  assign port_taken = stage3_action_r != ACT_NONE;
  assign issue = active_r && !stopping && pass_left && i_out_room && !port_taken &&
      (!coasting || i_lookup_ready);

  // Read the track, and in the coast pass its round state
  always_comb begin
    o_lookup_valid = active_r && !stopping && pass_left && i_out_room && !port_taken && coasting;
    o_lookup.kind  = LOOKUP_STATE;
    o_lookup.index = PART_W'(index_r);
  end

  // Decide coast, end or nothing
  always_comb begin
    action = ACT_NONE;
    if (stage2_valid_r && stage2_entry_r.valid) begin
      if (coasting) begin
        if (i_none_held || !i_lookup_rsp.state.holds) begin
          action = (stage2_entry_r.gap < i_gap_limit) ? ACT_COAST : ACT_END;
        end
      end else if ((mode_r == SWEEP_STOP) || (stage2_entry_r.mark != i_mark)) begin
        action = ACT_END;
      end
    end
  end

  // Move a coasting track by its velocity
  assign x_limit = POS_W'({i_width - 1'b1, 5'd0});
  assign y_limit = POS_W'({i_height - 1'b1, 5'd0});
  assign coast_y = coast_position({1'b0, stage2_entry_r.py}, stage2_entry_r.vy, y_limit);

  always_comb begin
    coasted = stage2_entry_r;
    coasted.px = coast_position(stage2_entry_r.px, stage2_entry_r.vx, x_limit);
    coasted.py = coast_y[PY_W-1:0];
    coasted.mark = i_mark;
    coasted.age = (stage2_entry_r.age == AGE_MAX) ? AGE_MAX : stage2_entry_r.age + 1'b1;
    coasted.gap = stage2_entry_r.gap + 1'b1;
  end

  // Name the END reason of the pass
  always_comb begin
    case (mode_r)
      SWEEP_COAST: reason = END_LOST;
      SWEEP_LATE:  reason = END_LATE;
      default:     reason = END_STOP;
    endcase
  end

  // Write back, free the slot and send END
  always_comb begin
    o_tab_valid = issue || port_taken;
    o_tab_req = '0;
    o_tab_req.op = TABLE_READ;
    o_tab_req.slot = TRK_W'(index_r);
    if (port_taken) begin
      o_tab_req.op = (stage3_action_r == ACT_COAST) ? TABLE_WRITE : TABLE_FREE;
      o_tab_req.slot = stage3_track_r;
      o_tab_req.entry = stage3_entry_r;
    end
    o_rec_push = stage3_action_r == ACT_END;
    o_rec = track_record(
      REC_END,
      reason,
      i_frame,
      stage3_entry_r.gen,
      stage3_track_r,
      stage3_entry_r.px,
      {
        1'b0, stage3_entry_r.py
      },
      '0,
      stage3_entry_r.age
    );
    o_end_lost = o_rec_push && (reason == END_LOST);
    o_end_late = o_rec_push && (reason == END_LATE);
    o_end_stop = o_rec_push && (reason == END_STOP);
  end

  assign drained  = !stage1_valid_r && !stage2_valid_r && !port_taken;
  assign finished = active_r && drained && (!pass_left || stopping);
  assign o_busy   = active_r || i_start;

  always_comb begin
    active_nxt = active_r;
    index_nxt  = index_r;
    if (i_start) begin
      active_nxt = 1'b1;
      index_nxt  = '0;
    end else begin
      if (issue) begin
        index_nxt = index_r + 1'b1;
      end
      if (finished) begin
        active_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      mode_r <= SWEEP_COAST;
      index_r <= '0;
      stage1_valid_r <= 1'b0;
      stage2_valid_r <= 1'b0;
      stage3_action_r <= ACT_NONE;
    end else begin
      active_r <= active_nxt;
      index_r  <= index_nxt;
      if (i_start) begin
        mode_r <= i_mode;
      end
      stage1_valid_r  <= issue;
      stage2_valid_r  <= stage1_valid_r;
      stage3_action_r <= action;
    end
  end

  // Carry the track through the pipeline
  always_ff @(posedge i_clk) begin
    stage1_track_r <= TRK_W'(index_r);
    stage2_track_r <= stage1_track_r;
    stage2_entry_r <= i_tab_rdata;
    stage3_track_r <= stage2_track_r;
    stage3_entry_r <= (action == ACT_COAST) ? coasted : stage2_entry_r;
  end

`ifndef SYNTHESIS
  a_state_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage2_valid_r && coasting |-> i_lookup_rsp_valid)
  else $error("apv_tracks_sweep round state missing");

  a_room_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> i_out_room)
  else $error("apv_tracks_sweep issued without output room");

  a_mode_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r && !i_start |=> $stable(mode_r))
  else $error("apv_tracks_sweep mode changed during a pass");
`endif

endmodule
