// Batch counts and end of batch

module apv_tracks_batch
  import apv_pkg::*;
  import apv_tracks_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Frame closes and the end of a run
    input slot_desc_t [  SLOTS-1:0] i_desc,
    input logic                     i_close_seen,
    input logic       [ SLOT_W-1:0] i_close_slot,
    input logic                     i_stop_valid,
    input logic       [FRAME_W-1:0] i_stop_frame,
    input logic                     i_stop_empty,
    input logic                     i_stop_linked,

    // Count history look-up for frames k and k+1
    input  logic         [FRAME_W-1:0] i_frame_k,
    input  logic         [FRAME_W-1:0] i_distance,
    output logic                       o_known_k,
    output logic                       o_known_k1,
    output logic                       o_last_k,
    output logic                       o_last_k1,
    output logic         [COUNT_W-1:0] o_count_k,
    output logic         [   DROP_W:0] o_drops_k,
    output logic         [COUNT_W-1:0] o_count_k1,
    output logic         [   DROP_W:0] o_drops_k1,
    output run_end_cfg_t               o_end_cfg_k,

    // Linking state
    input logic               i_idle,
    input logic               i_link_start,
    input logic               i_link_timed,
    input logic               i_time_search,
    input logic               i_time_coast,
    input logic               i_time_update,
    input logic               i_account,
    input logic               i_late,
    input logic               i_skipped,
    input logic               i_lost,
    input logic               i_stop,
    input logic [FRAME_W-1:0] i_frame,
    input logic [COUNT_W-1:0] i_count,
    input logic [   DROP_W:0] i_detect_drops,

    // Batch events
    input logic i_trk,
    input logic i_born,
    input logic i_drop_table,
    input logic i_end_lost,
    input logic i_end_late,
    input logic i_end_stop,

    // End of batch and linking time
    input  logic                     i_eob_push,
    output logic                     o_drops_counted,
    output rec_t                     o_eob,
    output stat_evt_t                o_stat,
    input  logic       [COUNT_W-1:0] i_live_tracks,
    output logic                     o_perf_valid,
    output link_perf_t               o_perf
);

  localparam int unsigned PENDING_W = COUNT_W + 8;
  localparam int unsigned DETECT_W = DROP_W + 1;

  logic         [           COUNT_W-1:0] history_count_r  [HISTORY];
  logic         [          DETECT_W-1:0] history_drops_r  [HISTORY];
  logic         [           HISTORY-1:0] history_valid_r;
  logic         [           HISTORY-1:0] history_last_r;
  run_end_cfg_t                          history_cfg_r    [HISTORY];
  run_end_cfg_t                          stop_cfg;
  run_end_t                              run_end_in;
  run_end_t                              run_end_head;
  logic         [         HISTORY_W-1:0] close_entry;
  logic         [         HISTORY_W-1:0] stop_entry;
  logic         [            SLOT_W-1:0] stop_slot;
  logic                                  run_end_mark;
  logic                                  run_end_push;
  logic                                  run_end_pop;
  logic                                  run_end_head_k;
  logic                                  run_end_head_k1;
  logic                                  run_end_full;
  logic                                  run_end_empty;
  /* verilator lint_off UNUSEDSIGNAL */  // The full flag bounds the queue
  logic         [$clog2(RUN_ENDS+1)-1:0] run_end_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [           FRAME_W-1:0] frame_k1;
  logic         [         HISTORY_W-1:0] entry_k;
  logic         [         HISTORY_W-1:0] entry_k1;

  logic         [             EVT_W-1:0] trk_count_r;
  logic         [             EVT_W-1:0] new_count_r;
  logic         [             EVT_W-1:0] end_count_r;
  logic         [           COUNT_W-1:0] table_drops_r;
  logic         [           COUNT_W-1:0] link_drops_r;
  logic         [           COUNT_W-1:0] link_drops_nxt;
  logic         [         PENDING_W-1:0] link_pending_r;
  logic         [         PENDING_W-1:0] link_pending_nxt;
  logic         [         PENDING_W-1:0] late_pending_r;
  logic         [         PENDING_W-1:0] late_pending_nxt;
  stat_evt_t                             stat_r;
  stat_evt_t                             stat_nxt;
  link_perf_t                            perf_r;
  link_perf_t                            perf_nxt;
  logic                                  perf_valid_r;
  link_perf_t                            perf_sent_r;
  logic         [           COUNT_W-1:0] reported;
  logic         [             EVT_W-1:0] detect_field;
  logic         [             EVT_W-1:0] link_field;

  // Count up, holding at the top
  function automatic logic [31:0] saturating_increment(input logic [31:0] value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  // Keep the counts of the last HISTORY closed frames, because a skipped linking finds its frame
  // overwritten in the store but must still report it. Frames close without gaps, so an entry is
  // current while its frame is fewer than HISTORY frames behind the latest close.
  assign close_entry = i_desc[i_close_slot].frame[HISTORY_W-1:0];
  assign stop_entry  = i_stop_frame[HISTORY_W-1:0];
  assign stop_slot   = i_stop_frame[SLOT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_valid_r <= '0;
    end else if (i_close_seen) begin
      history_valid_r[close_entry] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_close_seen) begin
      history_count_r[close_entry] <= i_desc[i_close_slot].count;
      history_drops_r[close_entry] <= DETECT_W'(i_desc[i_close_slot].fifo_drops) +
          DETECT_W'(i_desc[i_close_slot].cap_drops);
    end
  end

  // Look up frames k and k+1
  assign frame_k1 = i_frame_k + 1'b1;
  assign entry_k = i_frame_k[HISTORY_W-1:0];
  assign entry_k1 = frame_k1[HISTORY_W-1:0];

  assign o_known_k = history_valid_r[entry_k] && !i_distance[FRAME_W-1] &&
      (i_distance < FRAME_W'(HISTORY));
  assign o_known_k1 = history_valid_r[entry_k1] && !i_distance[FRAME_W-1] && (i_distance != '0) &&
      (i_distance <= FRAME_W'(HISTORY));

  // Mark the last frame of a run in its history entry, so that every run end is kept as long as
  // the counts of its frame. A close in the same cycle clears the entry's old mark first.
  assign run_end_mark = i_stop_valid && !i_stop_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_last_r <= '0;
    end else begin
      if (i_close_seen) begin
        history_last_r[close_entry] <= 1'b0;
      end
      if (run_end_mark) begin
        history_last_r[stop_entry] <= 1'b1;
      end
    end
  end

  // Take the geometry and gap of the last frame with its run end. The run end arrives before the
  // next run's first frame starts, so the frame's slot still holds it.
  assign stop_cfg.width = i_desc[stop_slot].width;
  assign stop_cfg.height = i_desc[stop_slot].height;
  assign stop_cfg.gap = i_desc[stop_slot].link.gap;

  always_ff @(posedge i_clk) begin
    if (run_end_mark) begin
      history_cfg_r[stop_entry] <= stop_cfg;
    end
  end

  // Also queue the first RUN_ENDS run ends by whole frame number, because a stalled linking can
  // fall further behind than the history reaches and must still find the end of its run. A run
  // end that finds the queue full lives in the history alone.
  assign run_end_push = run_end_mark && !run_end_full;
  assign run_end_in.frame = i_stop_frame;
  assign run_end_in.cfg = stop_cfg;
  assign run_end_head_k = !run_end_empty && (run_end_head.frame == i_frame_k);
  assign run_end_head_k1 = !run_end_empty && (run_end_head.frame == frame_k1);
  assign run_end_pop = i_stop_linked && run_end_head_k;

  apv_fifo #(
      .WIDTH($bits(run_end_t)),
      .DEPTH(RUN_ENDS)
  ) u_run_ends (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (run_end_push),
      .i_data (run_end_in),
      .o_full (run_end_full),
      .i_pop  (run_end_pop),
      .o_data (run_end_head),
      .o_empty(run_end_empty),
      .o_count(run_end_count)
  );

  // Frames after the last frame of a run are empty
  assign o_last_k = run_end_head_k || (history_last_r[entry_k] && o_known_k);
  assign o_last_k1 = run_end_head_k1 || (history_last_r[entry_k1] && o_known_k1);
  assign o_count_k = history_count_r[entry_k];
  assign o_drops_k = history_drops_r[entry_k];
  assign o_count_k1 = history_count_r[entry_k1];
  assign o_drops_k1 = history_drops_r[entry_k1];
  assign o_end_cfg_k = run_end_head_k ? run_end_head.cfg : history_cfg_r[entry_k];

  // Every particle that left as neither TRK nor NEW is a link drop
  assign reported = COUNT_W'(trk_count_r) + COUNT_W'(new_count_r);
  assign detect_field = (|i_detect_drops[DETECT_W-1:EVT_W]) ? '1 : i_detect_drops[EVT_W-1:0];
  assign link_field = EVT_W'(link_drops_r);

  always_comb begin
    link_drops_nxt = link_drops_r;
    if (i_account) begin
      link_drops_nxt = (i_count > reported) ? i_count - reported : '0;
    end
  end

  // Time the phases of the running linking
  always_comb begin
    perf_nxt = perf_r;
    if (i_idle) begin
      if (i_link_start) begin
        perf_nxt = '0;
        perf_nxt.cycles = 32'd1;
        perf_nxt.tracks = i_live_tracks;
      end
    end else if (i_link_timed) begin
      perf_nxt.cycles = saturating_increment(perf_r.cycles);
      if (i_time_search) begin
        perf_nxt.search = saturating_increment(perf_r.search);
      end
      if (i_time_coast) begin
        perf_nxt.coast = saturating_increment(perf_r.coast);
      end
      if (i_time_update) begin
        perf_nxt.update = saturating_increment(perf_r.update);
      end
    end
  end

  // Count the drops out one pulse per cycle. The late drops of a batch join the count at its
  // account step, and its EOB waits until the last one has been counted, so that a host that has
  // taken the EOB never reads a counter or an interrupt status that leaves them out.
  always_comb begin
    link_pending_nxt = link_pending_r + PENDING_W'(i_drop_table);
    late_pending_nxt = late_pending_r;
    stat_nxt = '0;
    stat_nxt.born = i_born;
    stat_nxt.ended = i_end_lost || i_end_late || i_end_stop;
    stat_nxt.late = i_end_late;
    stat_nxt.drop_table = i_drop_table;
    stat_nxt.batch_done = i_eob_push;
    stat_nxt.acct_lost = i_eob_push && i_lost;
    if (link_pending_r != '0) begin
      stat_nxt.drop_unlinked = 1'b1;
      link_pending_nxt = link_pending_nxt - 1'b1;
    end
    if (late_pending_r != '0) begin
      stat_nxt.drop_late = 1'b1;
      late_pending_nxt   = late_pending_r - 1'b1;
    end
    if (i_account) begin
      late_pending_nxt = late_pending_nxt + PENDING_W'(link_drops_nxt - table_drops_r);
      link_pending_nxt = link_pending_nxt + PENDING_W'(link_drops_nxt - table_drops_r);
    end
  end

  assign o_drops_counted = (link_pending_r == '0) && (late_pending_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_count_r <= '0;
      new_count_r <= '0;
      end_count_r <= '0;
      table_drops_r <= '0;
      link_drops_r <= '0;
      link_pending_r <= '0;
      late_pending_r <= '0;
      stat_r <= '0;
      perf_r <= '0;
      perf_valid_r <= 1'b0;
      perf_sent_r <= '0;
    end else begin
      link_drops_r <= link_drops_nxt;
      link_pending_r <= link_pending_nxt;
      late_pending_r <= late_pending_nxt;
      stat_r <= stat_nxt;
      perf_r <= perf_nxt;
      perf_valid_r <= i_eob_push;

      // Capture the figures at the EOB push, so that the push stays off the counters' path
      if (i_eob_push) begin
        perf_sent_r <= perf_r;
      end

      // Count the records of the batch
      if (i_idle) begin
        trk_count_r   <= '0;
        new_count_r   <= '0;
        end_count_r   <= '0;
        table_drops_r <= '0;
      end else begin
        trk_count_r   <= trk_count_r + EVT_W'(i_trk);
        new_count_r   <= new_count_r + EVT_W'(i_born);
        end_count_r   <= end_count_r + EVT_W'(i_end_lost) + EVT_W'(i_end_late) + EVT_W'(i_end_stop);
        table_drops_r <= table_drops_r + COUNT_W'(i_drop_table);
      end
    end
  end

  // Outputs
  assign o_stat = stat_r;
  assign o_perf_valid = perf_valid_r;
  assign o_perf = perf_sent_r;
  assign o_eob = batch_record(
      {
        i_lost, i_stop, i_skipped, i_late
      },
      i_frame,
      detect_field,
      link_field,
      trk_count_r,
      new_count_r,
      end_count_r,
      EVT_W'(i_count)
  );

`ifndef SYNTHESIS
  // Keep the frame of every entry, to check the look-up
  logic [FRAME_W-1:0] history_frame_r[HISTORY];
  logic [FRAME_W-1:0] history_cfg_frame_r[HISTORY];

  always_ff @(posedge i_clk) begin
    if (i_close_seen) begin
      history_frame_r[close_entry] <= i_desc[i_close_slot].frame;
    end
    if (run_end_mark) begin
      history_cfg_frame_r[stop_entry] <= i_stop_frame;
    end
  end

  a_history_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_known_k -> history_frame_r[entry_k] == i_frame_k) &&
      (o_known_k1 -> history_frame_r[entry_k1] == frame_k1))
  else $error("apv_tracks_batch count history holds the wrong frame");

  a_reported_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_account |-> reported <= i_count)
  else $error("apv_tracks_batch more TRK and NEW records than stored particles");

  a_table_drops_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_eob_push |-> table_drops_r <= link_drops_r)
  else $error("apv_tracks_batch more table drops than link drops");

  a_eob_after_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_eob_push |-> o_drops_counted)
  else $error("apv_tracks_batch end of batch before its drops were counted");

  a_perf_after_eob :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_eob_push |=> o_perf_valid && (o_perf == $past(
      perf_r
  )) && stat_r.batch_done)
  else $error("apv_tracks_batch linking figures not sent in the cycle after the EOB push");

  a_perf_only_after_eob :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_perf_valid |-> $past(i_eob_push))
  else $error("apv_tracks_batch linking figures sent without an EOB push");

  a_one_time_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_time_search, i_time_coast, i_time_update}
  ))
  else $error("apv_tracks_batch two linking phases timed together");

  // A run end kept by the history alone can leave it while its stop linking runs
  a_run_end_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stop_linked && o_known_k |-> o_last_k)
  else $error("apv_tracks_batch stop linking of a frame that ended no run");

  a_run_end_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stop_linked && !run_end_empty |->
      run_end_head.frame - i_frame_k < FRAME_W'(1 << (FRAME_W - 1)))
  else $error("apv_tracks_batch run end queue holds a frame already linked");

  a_stop_after_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stop_valid && !i_stop_empty |->
      (history_valid_r[stop_entry] && (history_frame_r[stop_entry] == i_stop_frame)) ||
      (i_close_seen && (i_desc[i_close_slot].frame == i_stop_frame)))
  else $error("apv_tracks_batch run end before the close of its last frame");

  a_run_end_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_end_mark |-> (i_desc[stop_slot].state == SLOT_CLOSED) &&
      (i_desc[stop_slot].frame == i_stop_frame))
  else $error("apv_tracks_batch run end after the slot of its last frame was reused");

  a_end_cfg_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_last_k && !run_end_head_k |-> history_cfg_frame_r[entry_k] == i_frame_k)
  else $error("apv_tracks_batch run end geometry taken from another frame");
`endif

endmodule
