// Particle store fill path

module apv_pstore_fill
  import apv_pkg::*;
  import apv_pstore_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 1280,
    parameter int unsigned MAX_HEIGHT = 1024,
    parameter int unsigned MAX_PARTICLES = 8192,
    parameter int unsigned MAX_BINS_X = MAX_WIDTH / 16,
    parameter int unsigned REC_ADDR_W = (MAX_PARTICLES > 1) ? $clog2(MAX_PARTICLES) : 1,
    parameter int unsigned SIDE_PER_WORD = 32,
    parameter int unsigned SIDE_DEPTH = (MAX_PARTICLES + SIDE_PER_WORD - 1) / SIDE_PER_WORD,
    parameter int unsigned SIDE_ADDR_W = (SIDE_DEPTH > 1) ? $clog2(SIDE_DEPTH) : 1,
    parameter int unsigned SIDE_WORD_W = 128,
    parameter int unsigned HEADS_PER_WORD = 4,
    parameter int unsigned HEAD_ROW_WORDS = (MAX_BINS_X + HEADS_PER_WORD - 1) / HEADS_PER_WORD,
    parameter int unsigned HEAD_DEPTH = HEAD_ROW_WORDS * (MAX_HEIGHT / 16),
    parameter int unsigned HEAD_ADDR_W = (HEAD_DEPTH > 1) ? $clog2(HEAD_DEPTH) : 1,
    parameter int unsigned HEAD_WORD_W = 64,
    parameter int unsigned ACROSS_W = BINX_W + 1,
    parameter int unsigned DOWN_W = BINY_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entries from the fitter
    input  logic     i_in_valid,
    output logic     o_in_ready,
    input  fit_out_t i_in,

    // Slot descriptors and geometry in bins
    output slot_desc_t [ SLOTS-1:0]               o_desc,
    output logic       [ SLOTS-1:0][ACROSS_W-1:0] o_bins_across,
    output logic       [ SLOTS-1:0][  DOWN_W-1:0] o_bins_down,
    output logic                                  o_close_valid,
    output logic       [SLOT_W-1:0]               o_close_slot,

    // Run ends
    output logic               o_stop_valid,
    output logic [FRAME_W-1:0] o_stop_frame,
    output logic               o_stop_empty,

    // Writes into the filling slot
    output logic      [     SLOT_W-1:0] o_fill_slot,
    output logic                        o_rec_we,
    output logic      [ REC_ADDR_W-1:0] o_rec_addr,
    output rec_main_t                   o_rec_wdata,
    output logic                        o_side_we,
    output logic      [SIDE_ADDR_W-1:0] o_side_addr,
    output logic      [SIDE_WORD_W-1:0] o_side_wdata,
    output logic                        o_head_we,
    output logic      [HEAD_ADDR_W-1:0] o_head_addr,
    output logic      [HEAD_WORD_W-1:0] o_head_wdata
);

  localparam int unsigned PAYLOAD_W = $bits(frame_ctx_t);
  localparam int unsigned FIT_REC_W = $bits(fit_rec_t);
  localparam int unsigned FIT_EOF_W = $bits(fit_eof_t);
  localparam int unsigned HEAD_W = $bits(head_t);
  localparam int unsigned SIDE_W = REC_SIDE_W;
  localparam int unsigned SIDE_LANE_W = $clog2(SIDE_PER_WORD);
  localparam int unsigned HEAD_LANE_W = $clog2(HEADS_PER_WORD);
  localparam int unsigned BANK_BINS = HEAD_ROW_WORDS * HEADS_PER_WORD;
  localparam int unsigned COL_W = $clog2(BANK_BINS);
  localparam int unsigned WORD_COL_W = (HEAD_ROW_WORDS > 1) ? $clog2(HEAD_ROW_WORDS) : 1;
  localparam int unsigned BIN_POS_LSB = OFF_W;

  // Held entry, with a skid entry behind it
  logic                                           in_room;
  logic                                           held_valid_r;
  entry_kind_e                                    held_kind_r;
  logic        [    PAYLOAD_W-1:0]                held_payload_r;
  frame_ctx_t                                     held_ctx;
  fit_rec_t                                       held_rec;
  fit_eof_t                                       held_eof;
  logic        [        POS_W-1:0]                close_y;
  logic        [       DOWN_W-1:0]                close_row;

  // Open frame
  logic                                           frame_open_r;
  logic        [       SLOT_W-1:0]                fill_slot_r;
  logic        [      COUNT_W-1:0]                count_r;
  logic        [       DOWN_W-1:0]                bins_down_r;
  logic        [     WORD_COL_W:0]                words_across_r;
  logic        [       DOWN_W-1:0]                low_row_r;
  logic        [  HEAD_ADDR_W-1:0]                row_base_r;
  logic        [   WORD_COL_W-1:0]                col_r;
  head_t       [              1:0][BANK_BINS-1:0] bank_r;

  // Side bits of the records, one word of them at a time
  rec_side_t   [SIDE_PER_WORD-1:0]                side_buffer_r;
  logic                                           side_dirty_r;
  logic                                           side_flush_r;
  logic        [  SIDE_ADDR_W-1:0]                side_word_r;
  logic        [  SIDE_LANE_W-1:0]                side_lane;
  logic                                           side_word_full;
  logic                                           side_close;
  logic                                           side_busy;

  // Descriptors
  slot_desc_t  [        SLOTS-1:0]                desc_r;
  logic        [        SLOTS-1:0][ ACROSS_W-1:0] slot_across_r;
  logic        [        SLOTS-1:0][   DOWN_W-1:0] slot_down_r;
  logic                                           close_valid_r;
  logic        [       SLOT_W-1:0]                close_slot_r;

  // Frames closed in the current run
  logic                                           run_closed_r;
  logic        [      FRAME_W-1:0]                run_last_r;
  logic                                           stop_valid_r;
  logic        [      FRAME_W-1:0]                stop_frame_r;
  logic                                           stop_empty_r;

  // Decisions on the held entry
  logic                                           is_sof;
  logic                                           is_peak;
  logic                                           is_eof;
  logic                                           is_stop;
  logic                                           peak_stores;
  logic                                           head_write;
  logic                                           row_last_col;
  logic                                           consume;
  logic                                           store;
  logic                                           start;
  logic                                           finish;
  logic                                           stop;
  logic        [       BINX_W-1:0]                rec_bx;
  logic        [       BINY_W-1:0]                rec_by;
  head_t                                          rec_head;
  prec_t                                          rec_word;
  rec_parts_t                                     rec_parts;
  logic        [     ACROSS_W-1:0]                ctx_across;
  logic        [       DOWN_W-1:0]                ctx_down;

  assign held_ctx = frame_ctx_t'(held_payload_r);
  assign held_rec = fit_rec_t'(held_payload_r[FIT_REC_W-1:0]);
  assign held_eof = fit_eof_t'(held_payload_r[FIT_EOF_W-1:0]);

  // A fit moves a peak by half a pixel at most, so no later record
  // falls in a bin row above this one
  assign close_y = (held_rec.y < POS_W'(32)) ? '0 : held_rec.y - POS_W'(32);
  assign close_row = DOWN_W'(close_y >> OFF_W);

  // Classify the held entry
  assign is_sof = held_valid_r && (held_kind_r == ENTRY_SOF);
  assign is_peak = held_valid_r && (held_kind_r == ENTRY_PEAK);
  assign is_eof = held_valid_r && (held_kind_r == ENTRY_EOF);
  assign is_stop = held_valid_r && (held_kind_r == ENTRY_STOP);
  assign peak_stores = is_peak && frame_open_r && (count_r < COUNT_W'(MAX_PARTICLES));

  // Close bin rows before the peak or at the end of the frame, one word of heads a cycle
  assign head_write = (peak_stores && (low_row_r < close_row))
                    || (is_eof && frame_open_r && (low_row_r < bins_down_r));
  assign row_last_col = ({1'b0, col_r} + (WORD_COL_W + 1)'(1)) >= words_across_r;

  // The end of a frame also waits for the last side word to reach its RAM
  assign side_busy = side_dirty_r || side_flush_r;
  assign side_close = is_eof && frame_open_r && side_dirty_r && !side_flush_r;

  assign consume = held_valid_r && !head_write && !(is_eof && frame_open_r && side_busy);
  assign store = consume && peak_stores;
  assign start = consume && is_sof;
  assign finish = consume && is_eof && frame_open_r;
  assign stop = consume && is_stop;

  // Locate the record in its bin
  assign rec_bx = held_rec.x[BIN_POS_LSB+:BINX_W];
  assign rec_by = held_rec.y[BIN_POS_LSB+:BINY_W];
  assign rec_head = bank_r[rec_by[0]][rec_bx[COL_W-1:0]];

  assign ctx_across = ACROSS_W'((held_ctx.width + DIM_W'(15)) >> 4);
  assign ctx_down = DOWN_W'((held_ctx.height + DIM_W'(15)) >> 4);

  // Build the record
  always_comb begin
    rec_word.xoff = held_rec.x[OFF_W-1:0];
    rec_word.yoff = held_rec.y[OFF_W-1:0];
    rec_word.amp = held_rec.amp;
    rec_word.sat = held_rec.sat;
    rec_word.fallback = held_rec.fallback;
    rec_word.next = rec_head.nonempty ? rec_head.index : count_r[PART_W-1:0];
  end

  assign rec_parts = rec_split(rec_word);
  assign side_lane = count_r[SIDE_LANE_W-1:0];
  assign side_word_full = (32'(side_lane) == SIDE_PER_WORD - 1);

  // Take a new entry. The ready is the skid's room flop, closed in reset, so the decisions on the
  // held entry do not reach it.
  assign o_in_ready = in_room;

  apv_skid #(
      .WIDTH($bits(fit_out_t))
  ) u_held (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .o_room (in_room),
      .i_take (i_in_valid && o_in_ready),
      .i_data (i_in),
      .o_valid(held_valid_r),
      .o_data ({held_kind_r, held_payload_r}),
      .i_ready(consume)
  );

  // Track the open frame and its bin rows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_open_r   <= 1'b0;
      fill_slot_r    <= '0;
      count_r        <= '0;
      bins_down_r    <= '0;
      words_across_r <= '0;
      low_row_r      <= '0;
      row_base_r     <= '0;
      col_r          <= '0;
    end else begin
      if (start) begin
        frame_open_r <= 1'b1;
        fill_slot_r <= held_ctx.frame[SLOT_W-1:0];
        count_r <= '0;
        bins_down_r <= ctx_down;
        words_across_r <= (WORD_COL_W + 1)'((ctx_across + ACROSS_W'(HEADS_PER_WORD - 1))
                                            >> HEAD_LANE_W);
        low_row_r <= '0;
        row_base_r <= '0;
        col_r <= '0;
      end
      if (finish) begin
        frame_open_r <= 1'b0;
      end
      if (store) begin
        count_r <= count_r + 1'b1;
      end
      if (head_write) begin
        if (row_last_col) begin
          col_r      <= '0;
          low_row_r  <= low_row_r + 1'b1;
          row_base_r <= row_base_r + HEAD_ADDR_W'(HEAD_ROW_WORDS);
        end else begin
          col_r <= col_r + 1'b1;
        end
      end
    end
  end

  // Update the open rows of heads
  always_ff @(posedge i_clk) begin
    if (start) begin
      for (int bin = 0; bin < BANK_BINS; bin++) begin
        bank_r[0][bin].nonempty <= 1'b0;
        bank_r[1][bin].nonempty <= 1'b0;
      end
    end else if (head_write && row_last_col) begin
      // The written row becomes the row two below
      for (int bin = 0; bin < BANK_BINS; bin++) begin
        bank_r[low_row_r[0]][bin].nonempty <= 1'b0;
      end
    end else if (store) begin
      bank_r[rec_by[0]][rec_bx[COL_W-1:0]].nonempty <= 1'b1;
      bank_r[rec_by[0]][rec_bx[COL_W-1:0]].index    <= count_r[PART_W-1:0];
    end
  end

  // Collect side bits and write each word once it is full or the frame ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_dirty_r <= 1'b0;
      side_flush_r <= 1'b0;
      side_word_r  <= '0;
    end else begin
      side_flush_r <= 1'b0;
      if (store) begin
        side_dirty_r <= !side_word_full;
        side_flush_r <= side_word_full;
        side_word_r  <= SIDE_ADDR_W'(count_r >> SIDE_LANE_W);
      end else if (side_close) begin
        side_dirty_r <= 1'b0;
        side_flush_r <= 1'b1;
        side_word_r  <= SIDE_ADDR_W'(count_r >> SIDE_LANE_W);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (store) begin
      side_buffer_r[side_lane] <= rec_parts.side;
    end
  end

  // Maintain the slot descriptors
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_r        <= '0;
      slot_across_r <= '0;
      slot_down_r   <= '0;
      close_valid_r <= 1'b0;
      close_slot_r  <= '0;
    end else begin
      close_valid_r <= finish;
      if (start) begin
        desc_r[held_ctx.frame[SLOT_W-1:0]] <= '{
            state: SLOT_FILLING,
            frame: held_ctx.frame,
            width: held_ctx.width,
            height: held_ctx.height,
            count: '0,
            link: held_ctx.link,
            truncated: 1'b0,
            fifo_drops: '0,
            cap_drops: '0
        };
        slot_across_r[held_ctx.frame[SLOT_W-1:0]] <= ctx_across;
        slot_down_r[held_ctx.frame[SLOT_W-1:0]] <= ctx_down;
      end
      if (store) begin
        desc_r[fill_slot_r].count <= count_r + 1'b1;
      end
      if (finish) begin
        desc_r[fill_slot_r].state      <= SLOT_CLOSED;
        desc_r[fill_slot_r].truncated  <= held_eof.truncated;
        desc_r[fill_slot_r].fifo_drops <= held_eof.fifo_drops;
        desc_r[fill_slot_r].cap_drops  <= held_eof.cap_drops;
        close_slot_r                   <= fill_slot_r;
      end
    end
  end

  // Report each run end with the last frame closed before it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_closed_r <= 1'b0;
      run_last_r   <= '0;
      stop_valid_r <= 1'b0;
      stop_frame_r <= '0;
      stop_empty_r <= 1'b0;
    end else begin
      stop_valid_r <= stop;
      if (finish) begin
        run_closed_r <= 1'b1;
        run_last_r   <= desc_r[fill_slot_r].frame;
      end
      if (stop) begin
        run_closed_r <= 1'b0;
        stop_frame_r <= run_last_r;
        stop_empty_r <= !run_closed_r;
      end
    end
  end

  assign o_stop_valid = stop_valid_r;
  assign o_stop_frame = stop_frame_r;
  assign o_stop_empty = stop_empty_r;

  // Drive the slot RAM writes
  always_comb begin
    o_rec_we = store;
    o_rec_addr = count_r[REC_ADDR_W-1:0];
    o_rec_wdata = rec_parts.main;
    o_side_we = side_flush_r;
    o_side_addr = side_word_r;
    o_side_wdata = '0;
    for (int lane = 0; lane < SIDE_PER_WORD; lane++) begin
      o_side_wdata[lane*SIDE_W+:SIDE_W] = side_buffer_r[lane];
    end
    o_head_we = head_write;
    o_head_addr = row_base_r + HEAD_ADDR_W'(col_r);
    o_head_wdata = '0;
    for (int lane = 0; lane < HEADS_PER_WORD; lane++) begin
      head_t head;
      head = bank_r[low_row_r[0]][COL_W'({col_r, HEAD_LANE_W'(lane)})];
      o_head_wdata[lane*HEAD_W+:HEAD_W] = head.nonempty ? head : '0;
    end
  end

  assign o_fill_slot = fill_slot_r;
  assign o_desc = desc_r;
  assign o_bins_across = slot_across_r;
  assign o_bins_down = slot_down_r;
  assign o_close_valid = close_valid_r;
  assign o_close_slot = close_slot_r;

`ifndef SYNTHESIS
  // Elaboration checks of the word packing
  if (SIDE_W * SIDE_PER_WORD > SIDE_WORD_W || HEAD_W * HEADS_PER_WORD > HEAD_WORD_W
      || (1 << SIDE_LANE_W) != SIDE_PER_WORD || (1 << HEAD_LANE_W) != HEADS_PER_WORD
      || MAX_BINS_X > (1 << BINX_W) || MAX_WIDTH % 16 != 0) begin : g_packing_error
    $error("apv_pstore_fill packing parameters do not fit");
  end

  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_in_valid && !o_in_ready |=> i_in_valid && $stable(
      i_in
  ))
  else $error("apv_pstore_fill input changed while stalled");

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_in_ready)
  else $error("apv_pstore_fill input ready in reset or in the first cycle after it");

  a_held_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_valid_r && !consume |=> held_valid_r && $stable(
      held_kind_r
  ) && $stable(
      held_payload_r
  ))
  else $error("apv_pstore_fill held entry dropped or changed before it was used");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(MAX_PARTICLES))
  else $error("apv_pstore_fill record count past MAX_PARTICLES");

  a_sof_after_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !frame_open_r && !side_busy)
  else $error("apv_pstore_fill start of frame while a frame is open");

  a_entry_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      consume && (is_peak || is_eof) |-> frame_open_r)
  else $error("apv_pstore_fill peak or end of frame outside a frame");

  a_geometry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> held_ctx.width <= DIM_W'(MAX_WIDTH) && held_ctx.height <= DIM_W'(MAX_HEIGHT))
  else $error("apv_pstore_fill frame larger than the store");

  a_record_row_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      store |-> {1'b0, rec_by} >= low_row_r && {1'b0, rec_by} <= low_row_r + 1'b1)
  else $error("apv_pstore_fill record for a closed or unopened bin row");

  a_record_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      store |-> {1'b0, rec_bx} < slot_across_r[fill_slot_r])
  else $error("apv_pstore_fill record outside the frame width");

  // A head word holds bins of one row only, so its address stays inside the row
  a_head_word_in_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_write |-> 32'(col_r) < HEAD_ROW_WORDS && low_row_r < bins_down_r)
  else $error("apv_pstore_fill head word outside its bin row");

  a_side_word_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      side_flush_r |-> 32'(side_word_r) == (32'(count_r) - 1) / SIDE_PER_WORD)
  else $error("apv_pstore_fill side word written out of record order");

  a_close_after_heads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      finish |-> low_row_r == bins_down_r && col_r == '0 && !head_write && !side_busy)
  else $error("apv_pstore_fill frame closed before its last head or side word write");

  a_stop_outside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop |-> !frame_open_r)
  else $error("apv_pstore_fill run end inside an open frame");

  a_stop_after_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stop_valid |-> !o_close_valid && (o_stop_empty || (desc_r[o_stop_frame[SLOT_W-1:0]].state
      == SLOT_CLOSED && desc_r[o_stop_frame[SLOT_W-1:0]].frame == o_stop_frame)))
  else $error("apv_pstore_fill run end before its last frame closed");

  a_close_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_close_valid |-> !$past(
      o_head_we
  ) && !$past(
      o_side_we
  ) && desc_r[o_close_slot].state == SLOT_CLOSED)
  else $error("apv_pstore_fill close pulse without a closed slot");
`endif

endmodule
