// Particle detection

module apv_detect
  import apv_pkg::*;
  import apv_detect_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 1280
) (
    input logic i_clk,
    input logic i_rst_n,

    // Evaluated beats from ingest
    input logic            i_cells_valid,
    input cells_t          i_cells,
    input eval_ctx_t [1:0] i_eval_ctx,
    input logic            i_stop,

    // Peak FIFO entries
    output logic        [1:0] o_entry_valid,
    output fifo_entry_t [1:0] o_entry
);

  localparam int unsigned HOLD_COUNT_W = $clog2(HOLD_DEPTH + 1);
  localparam int unsigned QUEUE_INPUTS = CANDS + 3;
  localparam int unsigned STOP_FILL_W = $clog2(STOP_DEPTH + 1);

  // Input stage and row table
  logic                                         in_valid_r;
  det_beat_t                                    in_beat_r;
  logic        [       LANES-1:0][COLSUM_W-1:0] in_colsum_r;
  logic        [  ROW_SLOT_W-1:0]               slot_r;
  logic        [  ROW_SLOT_W-1:0]               slot_nxt;
  eval_ctx_t   [   ROW_SLOTS-1:0]               ctx_r;
  logic        [   ROW_SLOTS-1:0][     Y_W-1:0] row_y_r;

  // Prime block and hold queue
  logic                                         prime_ready;
  logic        [    COLSUM_W-1:0]               prime_mean;
  logic        [    COLSUM_W-1:0]               prime_dev;
  logic                                         hold_empty;
  logic                                         hold_full;
  det_beat_t                                    hold_beat;
  logic        [HOLD_COUNT_W-1:0]               hold_count;
  logic                                         hold_pop;

  // Window sums and line
  logic                                         sums_valid;
  det_sums_t                                    sums;
  det_sums_t   [  LINE_DEPTH-1:0]               line;
  logic                                         line_shift;
  logic                                         line_fresh;

  // Threshold results
  logic                                         result_valid;
  logic                                         result_sof;
  frame_ctx_t                                   result_sof_ctx;
  det_peak_t   [       CANDS-1:0]               result_peak;
  logic                                         result_eof;
  logic        [  ROW_SLOT_W-1:0]               result_slot;
  eof_info_t                                    result_eof_info;
  logic        [QUEUE_INPUTS-1:0]               queue_valid;

  // Run ends in flight
  logic        [  STOP_DELAY-1:0]               stop_delay_r;
  logic                                         cells_sof;
  logic        [STOP_COUNT_W-1:0]               frames_in_r;
  logic        [STOP_COUNT_W-1:0]               frames_in_nxt;
  logic        [STOP_COUNT_W-1:0]               frames_out_r;
  logic        [STOP_COUNT_W-1:0]               frames_out_nxt;
  logic                                         stop_full;
  logic                                         stop_empty;
  logic        [STOP_COUNT_W-1:0]               stop_target;
  logic        [ STOP_FILL_W-1:0]               stop_count;
  logic                                         stop_fire;
  fifo_entry_t [QUEUE_INPUTS-1:0]               queue_entry;

  // Register the beat and give each new row a table slot
  assign slot_nxt = slot_r + ROW_SLOT_W'(i_cells.row_first);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      slot_r     <= '0;
    end else begin
      in_valid_r <= i_cells_valid;
      if (i_cells_valid) begin
        slot_r <= slot_nxt;
      end
    end
  end

  // Load the beat registers every cycle, since in_valid_r marks the cycles that hold a beat
  always_ff @(posedge i_clk) begin
    in_beat_r.slot                 <= slot_nxt;
    in_beat_r.cells.row_first      <= i_cells.row_first;
    in_beat_r.cells.row_last       <= i_cells.row_last;
    in_beat_r.cells.frame_last_row <= i_cells.frame_last_row;
    in_beat_r.cells.beat           <= i_cells.beat;
    in_beat_r.cells.pix            <= i_cells.pix;
    in_beat_r.cells.sat            <= i_cells.sat;
    in_colsum_r                    <= i_cells.colsum;
  end

  always_ff @(posedge i_clk) begin
    if (i_cells_valid && i_cells.row_first) begin
      ctx_r[slot_nxt]   <= i_eval_ctx[i_cells.frame_bit];
      row_y_r[slot_nxt] <= i_cells.y;
    end
  end

  // Form the prime block of each row
  apv_detect_prime u_prime (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid_r),
      .i_beat(in_beat_r.cells.beat),
      .i_colsum(in_colsum_r),
      .o_ready(prime_ready),
      .o_mean(prime_mean),
      .o_dev(prime_dev),
      .i_take(hold_pop && hold_beat.cells.row_first)
  );

  // Hold each row's first beats until its prime block is complete
  assign hold_pop = !hold_empty && (!hold_beat.cells.row_first || prime_ready);

  apv_fifo #(
      .WIDTH($bits(det_beat_t)),
      .DEPTH(HOLD_DEPTH)
  ) u_hold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (in_valid_r),
      .i_data (in_beat_r),
      .o_full (hold_full),
      .i_pop  (hold_pop),
      .o_data (hold_beat),
      .o_empty(hold_empty),
      .o_count(hold_count)
  );

  // Run the censored window sums
  apv_detect_window u_window (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ctx       (ctx_r),
      .i_valid     (hold_pop),
      .i_beat      (hold_beat),
      .i_prime_mean(prime_mean),
      .i_prime_dev (prime_dev),
      .o_valid     (sums_valid),
      .o_sums      (sums)
  );

  // Line up the window sums of neighbouring beats
  apv_detect_line u_line (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (sums_valid),
      .i_sums (sums),
      .o_line (line),
      .o_shift(line_shift),
      .o_fresh(line_fresh)
  );

  // Test each cell against its background
  apv_detect_thresh u_thresh (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_ctx     (ctx_r),
      .i_row_y   (row_y_r),
      .i_line    (line),
      .i_shift   (line_shift),
      .i_fresh   (line_fresh),
      .o_valid   (result_valid),
      .o_sof     (result_sof),
      .o_sof_ctx (result_sof_ctx),
      .o_peak    (result_peak),
      .o_eof     (result_eof),
      .o_eof_info(result_eof_info),
      .o_slot    (result_slot)
  );

  // Delay the run end to the cells beat issued with it. Ingest issues a new frame's first cells
  // a full line after its start of frame, so every cells beat between the two belongs to the
  // frames before the stop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_delay_r <= '0;
    end else begin
      stop_delay_r <= {stop_delay_r[STOP_DELAY-2:0], i_stop};
    end
  end

  // Count frames entering and leaving
  assign cells_sof = i_cells_valid && i_cells.row_first && (i_cells.y == '0);
  assign frames_in_nxt = frames_in_r + STOP_COUNT_W'(cells_sof);
  assign frames_out_nxt = frames_out_r + STOP_COUNT_W'(result_valid && result_eof);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frames_in_r  <= '0;
      frames_out_r <= '0;
    end else begin
      frames_in_r  <= frames_in_nxt;
      frames_out_r <= frames_out_nxt;
    end
  end

  // Queue each run end with the count of frames that must leave before it
  apv_fifo #(
      .WIDTH(STOP_COUNT_W),
      .DEPTH(STOP_DEPTH)
  ) u_stop (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (stop_delay_r[STOP_DELAY-1]),
      .i_data (frames_in_nxt),
      .o_full (stop_full),
      .i_pop  (stop_fire),
      .o_data (stop_target),
      .o_empty(stop_empty),
      .o_count(stop_count)
  );

  assign stop_fire = !stop_empty && (stop_target == frames_out_nxt);

  // Order the entries of a beat: start of frame, peaks, end of frame, run end
  always_comb begin
    queue_valid[0]         = result_valid && result_sof;
    queue_entry[0].kind    = ENTRY_SOF;
    queue_entry[0].payload = ENTRY_PAYLOAD_W'(result_sof_ctx);
    for (int cand = 0; cand < CANDS; cand++) begin
      queue_valid[cand+1]         = result_valid && result_peak[cand].peak;
      queue_entry[cand+1].kind    = ENTRY_PEAK;
      queue_entry[cand+1].payload = result_peak[cand].data;
    end
    queue_valid[CANDS+1]         = result_valid && result_eof;
    queue_entry[CANDS+1].kind    = ENTRY_EOF;
    queue_entry[CANDS+1].payload = ENTRY_PAYLOAD_W'(result_eof_info);
    queue_valid[CANDS+2]         = stop_fire;
    queue_entry[CANDS+2].kind    = ENTRY_STOP;
    queue_entry[CANDS+2].payload = '0;
  end

  apv_detect_queue #(
      .INPUTS(QUEUE_INPUTS)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(queue_valid),
      .i_entry(queue_entry),
      .o_valid(o_entry_valid),
      .o_entry(o_entry)
  );

`ifndef SYNTHESIS
  localparam int unsigned FLIGHT_W = 6;

  logic [ROW_SLOTS-1:0][FLIGHT_W-1:0] slot_beats_r;

  // Count beats in flight per row slot to check table reuse
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_beats_r <= '0;
    end else begin
      for (int slot = 0; slot < ROW_SLOTS; slot++) begin
        slot_beats_r[slot] <= slot_beats_r[slot]
            + FLIGHT_W'(i_cells_valid && (slot_nxt == ROW_SLOT_W'(slot)))
            - FLIGHT_W'(result_valid && (result_slot == ROW_SLOT_W'(slot)));
      end
    end
  end

  a_slot_reuse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cells_valid && i_cells.row_first |-> slot_beats_r[slot_nxt] == '0)
  else $error("apv_detect row table slot reused while in flight");

  a_hold_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_valid_r |-> !hold_full && (hold_count < HOLD_COUNT_W'(HOLD_DEPTH)))
  else $error("apv_detect hold queue overflow");

  a_hold_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_count <= HOLD_COUNT_W'(HOLD_DEPTH - 1))
  else $error("apv_detect hold queue beyond its bound of %0d beats", HOLD_DEPTH - 1);

  a_stop_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stop_delay_r[STOP_DELAY-1] |-> !stop_full && (stop_count < STOP_FILL_W'(STOP_DEPTH)))
  else $error("apv_detect too many run ends in flight");

  a_frames_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frames_in_r - frames_out_r < STOP_COUNT_W'(ROW_SLOTS))
  else $error("apv_detect frame counters out of range");

  a_stop_between_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stop_fire && result_valid |-> result_eof && !result_sof)
  else $error("apv_detect run end beside entries of a later frame");

  logic [BEAT_W-1:0] last_beat_r;

  // Keep the beat of the last cells to check row order
  always_ff @(posedge i_clk) begin
    if (i_cells_valid) begin
      last_beat_r <= i_cells.beat;
    end
  end

  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cells_valid |-> i_cells.row_first == (i_cells.beat == '0)
                     && (i_cells.row_first || (i_cells.beat == last_beat_r + 1'b1)))
  else $error("apv_detect cells beats out of row order");

  a_row_constant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cells_valid && !i_cells.row_first |-> i_cells.y == row_y_r[slot_r])
  else $error("apv_detect row number changed inside a row");

  a_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cells_valid |-> (i_cells.beat < BEAT_W'(MAX_WIDTH / LANES)))
  else $error("apv_detect beat beyond MAX_WIDTH");
`endif

endmodule
