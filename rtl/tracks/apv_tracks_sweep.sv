// Coast, end, skip and stop pass

module apv_tracks_sweep
  import apv_pkg::*;
  import apv_tracks_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  sweep_mode_e               i_mode,
    output logic                      o_busy,
    input  logic        [COUNT_W-1:0] i_hwm,
    input  logic                      i_claims,
    input  logic                      i_late,
    input  logic        [COUNT_W-1:0] i_limit_established,
    input  logic        [COUNT_W-1:0] i_limit_one_point,
    input  logic        [COUNT_W-1:0] i_unheld,
    input  logic        [COUNT_W-1:0] i_free,
    input  logic        [  GAP_W-1:0] i_gap_limit,
    input  logic        [  DIM_W-1:0] i_width,
    input  logic        [  DIM_W-1:0] i_height,
    input  logic        [FRAME_W-1:0] i_frame,
    input  logic                      i_mark,

    // Track table
    output logic       o_tab_valid,
    output table_req_t o_tab_req,
    input  track_t     i_tab_rdata,

    // Round state look-up
    output logic        o_lookup_valid,
    input  logic        i_lookup_ready,
    output lookup_req_t o_lookup,
    input  logic        i_lookup_rsp_valid,
    input  lookup_rsp_t i_lookup_rsp,

    // Records
    input  logic i_out_room,
    output logic o_rec_push,
    output rec_t o_rec,

    output logic o_end_lost,
    output logic o_end_late,
    output logic o_end_stop,
    output logic o_end_one_point
);

  typedef enum logic [1:0] {
    STEP_IDLE  = 2'd0,
    STEP_COUNT = 2'd1,
    STEP_PASS  = 2'd2
  } step_e;

  typedef enum logic [1:0] {
    ACT_NONE  = 2'd0,
    ACT_COAST = 2'd1,
    ACT_END   = 2'd2
  } action_e;

  step_e                     step_r;
  step_e                     step_nxt;
  sweep_mode_e               mode_r;
  logic                      claims_r;
  logic                      late_r;
  logic        [COUNT_W-1:0] unheld_r;
  logic        [COUNT_W-1:0] free_r;
  logic        [COUNT_W-1:0] ends_r;
  logic        [COUNT_W-1:0] ends_nxt;
  logic        [COUNT_W-1:0] forced_r;
  logic        [COUNT_W-1:0] forced_nxt;
  action_e                   action_r;
  end_reason_e               reason_r;
  logic        [  TRK_W-1:0] track_r;
  track_t                    entry_r;

  logic                      scan_start;
  logic                      need_state;
  logic                      scan_read;
  logic        [  TRK_W-1:0] scan_slot;
  logic                      scan_busy;
  logic                      scan_valid;
  logic                      scan_pop;
  scan_item_t                scan_item;
  logic                      issued;
  logic                      holds;
  logic                      no_outcome;
  logic                      ends_by_rule;
  action_e                   action;
  end_reason_e               reason;
  logic                      force_end;
  track_t                    coasted;
  logic        [  POS_W-1:0] x_limit;
  logic        [  POS_W-1:0] y_limit;
  /* verilator lint_off UNUSEDSIGNAL */  // A clamped y is below 32,768, so its top bit is zero
  logic        [  POS_W-1:0] coasted_y;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  COUNT_W:0] shortfall;

  // Settings take effect with the start, so the first scan reads them from the inputs
  assign need_state = i_start ? (i_claims && ((i_mode == SWEEP_COAST) || (i_mode == SWEEP_CUT))) :
      (claims_r && ((mode_r == SWEEP_COAST) || (mode_r == SWEEP_CUT)));

  // The write of the track popped last cycle takes the port, so the scan waits for it
  apv_tracks_scan u_scan (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (scan_start),
      .i_need_state      (need_state),
      .i_match_kind      (1'b0),
      .i_one_point       (1'b0),
      .i_stop            (1'b0),
      .i_limit           (i_hwm),
      .o_busy            (scan_busy),
      .i_port_free       (action_r == ACT_NONE),
      .o_tab_valid       (scan_read),
      .o_tab_slot        (scan_slot),
      .i_tab_rdata       (i_tab_rdata),
      .o_lookup_valid    (o_lookup_valid),
      .i_lookup_ready    (i_lookup_ready),
      .o_lookup          (o_lookup),
      .i_lookup_rsp_valid(i_lookup_rsp_valid),
      .i_lookup_rsp      (i_lookup_rsp),
      .o_valid           (scan_valid),
      .i_pop             (scan_pop),
      .o_item            (scan_item)
  );

  // Round state is only current for tracks whose round-1 search was handed over
  assign issued = scan_item.entry.one_point ?
      (COUNT_W'(scan_item.slot) < i_limit_one_point) :
      (COUNT_W'(scan_item.slot) < i_limit_established);
  assign holds = claims_r && issued && scan_item.state.holds;
  assign no_outcome = late_r &&
      (!claims_r || !issued || scan_item.state.pend2 || scan_item.state.pend3);
  assign ends_by_rule = scan_item.entry.one_point || (scan_item.entry.gap >= i_gap_limit);

  // Decide nothing, coast or end
  always_comb begin
    action = ACT_NONE;
    reason = END_LOST;
    force_end = 1'b0;
    if (scan_item.entry.valid) begin
      case (mode_r)
        SWEEP_STOP: begin
          action = ACT_END;
          reason = END_STOP;
        end
        SWEEP_SKIP: begin
          action = ACT_END;
          reason = END_LATE;
        end

        // End the holders whose particle the cut walk never reached
        SWEEP_CUT: begin
          if (holds && (scan_item.entry.mark != i_mark)) begin
            action = ACT_END;
            reason = END_LATE;
          end
        end
        default: begin
          if (!holds) begin
            if (no_outcome) begin
              action = ACT_END;
              reason = END_LATE;
            end else if (ends_by_rule) begin
              action = ACT_END;
            end else if (forced_r != '0) begin
              action = ACT_END;
              force_end = 1'b1;
            end else begin
              action = ACT_COAST;
            end
          end
        end
      endcase
    end
  end

  // Move a coasting track by its velocity, clamped into frame k+1
  assign x_limit = POS_W'({i_width - 1'b1, 5'd0});
  assign y_limit = POS_W'({i_height - 1'b1, 5'd0});

  always_comb begin
    coasted = scan_item.entry;
    coasted.px = coast_position(scan_item.entry.px, scan_item.entry.vx, x_limit);
    coasted_y = coast_position({1'b0, scan_item.entry.py}, scan_item.entry.vy, y_limit);
    coasted.py = coasted_y[PY_W-1:0];
    coasted.mark = i_mark;
    coasted.age = (scan_item.entry.age == AGE_MAX) ? AGE_MAX : scan_item.entry.age + 1'b1;
    coasted.gap = scan_item.entry.gap + 1'b1;
  end

  // Pop a track when its record and write have room
  always_comb begin
    scan_pop = 1'b0;
    if (scan_valid) begin
      if (step_r == STEP_COUNT) begin
        scan_pop = 1'b1;
      end else if (step_r == STEP_PASS) begin
        scan_pop = i_out_room && (action_r == ACT_NONE);
      end
    end
  end

  // Slots that the unheld particles still lack once the ending tracks are free
  assign shortfall = {1'b0, unheld_r} - {1'b0, free_r} - {1'b0, ends_r};

  always_comb begin
    step_nxt   = step_r;
    scan_start = 1'b0;
    ends_nxt   = ends_r;
    forced_nxt = forced_r;
    case (step_r)
      STEP_COUNT: begin
        if (scan_pop && scan_item.entry.valid && !holds && (no_outcome || ends_by_rule)) begin
          ends_nxt = ends_r + 1'b1;
        end
        if (!scan_busy) begin
          forced_nxt = shortfall[COUNT_W] ? '0 : shortfall[COUNT_W-1:0];
          scan_start = 1'b1;
          step_nxt   = STEP_PASS;
        end
      end
      STEP_PASS: begin
        if (scan_pop && force_end) begin
          forced_nxt = forced_r - 1'b1;
        end
        if (!scan_busy && (action_r == ACT_NONE)) begin
          step_nxt = STEP_IDLE;
        end
      end
      default: begin
      end
    endcase
    if (i_start) begin
      ends_nxt   = '0;
      forced_nxt = '0;
      scan_start = 1'b1;
      step_nxt   = ((i_mode == SWEEP_COAST) && (i_unheld > i_free)) ? STEP_COUNT : STEP_PASS;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r   <= STEP_IDLE;
      mode_r   <= SWEEP_COAST;
      claims_r <= 1'b0;
      late_r   <= 1'b0;
      unheld_r <= '0;
      free_r   <= '0;
      ends_r   <= '0;
      forced_r <= '0;
      action_r <= ACT_NONE;
    end else begin
      step_r   <= step_nxt;
      ends_r   <= ends_nxt;
      forced_r <= forced_nxt;
      action_r <= (scan_pop && (step_r == STEP_PASS)) ? action : ACT_NONE;
      if (i_start) begin
        mode_r   <= i_mode;
        claims_r <= i_claims;
        late_r   <= i_late;
        unheld_r <= i_unheld;
        free_r   <= i_free;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (scan_pop) begin
      track_r  <= scan_item.slot;
      entry_r  <= (action == ACT_COAST) ? coasted : scan_item.entry;
      reason_r <= reason;
    end
  end

  // Write back or free, and send END
  always_comb begin
    o_tab_valid = scan_read || (action_r != ACT_NONE);
    o_tab_req.op = TABLE_READ;
    o_tab_req.slot = scan_slot;
    o_tab_req.entry = entry_r;
    if (action_r != ACT_NONE) begin
      o_tab_req.op   = (action_r == ACT_COAST) ? TABLE_WRITE : TABLE_FREE;
      o_tab_req.slot = track_r;
    end
    o_rec_push = action_r == ACT_END;
    o_rec = track_record(
      REC_END,
      reason_r,
      i_frame,
      entry_r.gen,
      track_r,
      entry_r.px,
      {
        1'b0, entry_r.py
      },
      '0,
      entry_r.age
    );
    o_end_lost = o_rec_push && (reason_r == END_LOST);
    o_end_late = o_rec_push && (reason_r == END_LATE);
    o_end_stop = o_rec_push && (reason_r == END_STOP);
    o_end_one_point = o_rec_push && entry_r.one_point;
  end

  assign o_busy = (step_r != STEP_IDLE) || i_start;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> step_r == STEP_IDLE)
  else $error("apv_tracks_sweep started while busy");

  a_room_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scan_pop && (step_r == STEP_PASS) |-> i_out_room)
  else $error("apv_tracks_sweep popped without output room");

  a_one_table_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(scan_read && (action_r != ACT_NONE)))
  else $error("apv_tracks_sweep read and write in one cycle");

  a_no_hold_without_claims :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) holds |-> claims_r)
  else $error("apv_tracks_sweep hold without claims");
`endif

endmodule
