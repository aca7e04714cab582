// Sensor ingest and column sums

module apv_ingest
  import apv_pkg::*;
  import apv_ingest_pkg::*;
  import apv_ram_pkg::*;
#(
    parameter int unsigned MAX_WIDTH  = 1280,
    parameter int unsigned MAX_HEIGHT = 1024
) (
    input logic i_clk,
    input logic i_rst_n,

    // Sensor stream
    input  logic                   i_pix_tvalid,
    output logic                   o_pix_tready,
    input  logic [LANES*PIX_W-1:0] i_pix_tdata,
    input  logic                   i_pix_tuser,
    input  logic                   i_pix_tlast,

    // Register set committed at each start of frame, and room for a new frame after detection
    input  cfg_t i_cfg_next,
    input  logic i_frame_room,
    output logic o_stop,

    // Evaluated beats towards detection
    output logic            o_cells_valid,
    output cells_t          o_cells,
    output eval_ctx_t [1:0] o_eval_ctx,
    output stat_evt_t       o_stat
);

  localparam int unsigned LINE_WORDS = MAX_WIDTH / LANES;
  localparam int unsigned ADDR_W = $clog2(LINE_WORDS);
  localparam int unsigned WORD_W = LANES * PIX_W;
  localparam int unsigned ROWS_LEFT_W = BEAT_W + 1;

  // Framing state
  ingest_state_e                                state_r;
  ingest_state_e                                state_nxt;
  logic                                         armed_r;
  logic                                         armed_nxt;
  logic          [       DIM_W-1:0]             line_r;
  logic          [       DIM_W-1:0]             line_nxt;
  logic          [      BEAT_W-1:0]             col_r;
  logic          [      BEAT_W-1:0]             col_nxt;
  logic          [      BEAT_W-1:0]             last_col_r;
  logic          [       DIM_W-1:0]             height_r;
  logic          [       PIX_W-1:0]             black_r;
  logic                                         frame_bit_r;
  logic          [     FRAME_W-1:0]             next_number_r;
  logic          [       DIM_W-1:0]             width_r;

  // Current run
  logic                                         run_live_r;
  logic                                         run_live_nxt;
  logic          [       DIM_W-1:0]             run_width_r;
  logic          [       DIM_W-1:0]             run_height_r;
  logic                                         run_end;
  logic                                         stop_r;

  // Beat decode
  logic                                         ready_r;
  logic                                         accept;
  logic                                         sof_beat;
  logic                                         open_beat;
  logic          [       DIM_W-1:0]             beat_line;
  logic          [      BEAT_W-1:0]             beat_col;
  logic          [      BEAT_W-1:0]             beat_last_col;
  logic                                         beat_good;
  logic                                         line_done;
  logic                                         frame_done;
  logic                                         open_break;
  logic                                         open_good;
  logic                                         new_break;
  logic          [       DIM_W-1:0]             beat_height;
  logic                                         fill_now;
  logic          [ ROWS_LEFT_W-1:0]             zero_left;
  logic          [      BEAT_W-1:0]             new_cols;
  logic                                         new_frame;
  logic                                         zero_overlap;
  logic                                         sof_conflict;
  logic          [             1:0]             error_count;

  // Zero row
  logic                                         zero_active_r;
  logic          [      BEAT_W-1:0]             zero_col_r;
  logic          [      BEAT_W-1:0]             zero_last_r;
  logic          [         Y_W-1:0]             zero_y_r;
  logic          [       PIX_W-1:0]             zero_black_r;
  logic                                         zero_frame_bit_r;

  // Evaluation request
  logic                                         issue;
  logic          [      BEAT_W-1:0]             issue_col;
  logic          [         Y_W-1:0]             issue_y;
  logic          [      BEAT_W-1:0]             issue_last;
  logic          [       PIX_W-1:0]             issue_black;
  logic                                         issue_frame_bit;
  logic                                         issue_final;
  logic          [      WORD_W-1:0]             issue_down;
  logic                                         fetch_valid_r;
  logic          [         Y_W-1:0]             fetch_y_r;
  logic          [      BEAT_W-1:0]             fetch_col_r;
  logic                                         fetch_row_last_r;
  logic                                         fetch_final_r;
  logic                                         fetch_frame_bit_r;
  logic          [       PIX_W-1:0]             fetch_black_r;
  logic          [      WORD_W-1:0]             fetch_down_r;
  logic                                         eval_valid_r;
  logic          [         Y_W-1:0]             eval_y_r;
  logic          [      BEAT_W-1:0]             eval_col_r;
  logic                                         eval_row_last_r;
  logic                                         eval_final_r;
  logic                                         eval_frame_bit_r;
  logic          [       PIX_W-1:0]             eval_black_r;
  logic          [      WORD_W-1:0]             eval_down_r;

  // Line buffers
  logic          [             1:0]             buffer_we;
  logic          [             1:0]             write_en_r;
  logic          [      ADDR_W-1:0]             write_col_r;
  logic          [      WORD_W-1:0]             write_data_r;
  logic          [             1:0][WORD_W-1:0] buffer_rdata;
  logic                                         cells_valid_r;
  cells_t                                       cells_r;
  cells_t                                       cells_nxt;

  // Counters and context
  eval_ctx_t     [             1:0]             eval_ctx_r;
  logic          [ERROR_PEND_W-1:0]             error_pend_r;
  logic          [ERROR_PEND_W-1:0]             error_total;
  logic                                         frame_event;
  stat_evt_t                                    stat_r;

  // Take beats from the second cycle after reset. The ready comes from a flop so that the reset
  // input never reaches the port in the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  assign o_pix_tready = ready_r;
  assign accept = i_pix_tvalid && ready_r;
  assign sof_beat = accept && i_pix_tuser;
  assign open_beat = accept && !i_pix_tuser && (state_r == INGEST_OPEN);

  // Break the open frame on a misplaced tlast or an early tuser
  assign open_break = accept && (state_r == INGEST_OPEN)
                   && (i_pix_tuser || (i_pix_tlast != (col_r == last_col_r)));
  assign open_good = open_beat && !open_break;
  assign fill_now = open_break && (line_r != '0);

  // Ignore a start of frame, as an input error, when the zero row still to run could meet
  // the new frame's second line. Both need the buffer read port and the cells output, and
  // this only happens when a narrower frame follows with too little blanking. Ignore it too
  // while the peak FIFO lacks room for its markers, which only broken frames in quick
  // succession can cause.
  assign new_cols = BEAT_W'(i_cfg_next.geom.width >> 2);

  always_comb begin
    if (zero_active_r) begin
      zero_left = ROWS_LEFT_W'(zero_last_r) - ROWS_LEFT_W'(zero_col_r) + 1'b1;
    end else if (fill_now) begin
      zero_left = ROWS_LEFT_W'(last_col_r) - ROWS_LEFT_W'(col_r) + 1'b1;
    end else begin
      zero_left = '0;
    end
  end

  assign zero_overlap  = zero_left > ROWS_LEFT_W'(new_cols);

  assign sof_conflict  = sof_beat && i_cfg_next.run && (zero_overlap || !i_frame_room);
  assign new_frame     = sof_beat && i_cfg_next.run && !sof_conflict;
  assign new_break     = new_frame && (i_pix_tlast != (new_cols == BEAT_W'(1)));

  // Place a good beat in its frame
  assign beat_good     = open_good || (new_frame && !new_break);
  assign beat_line     = open_good ? line_r : '0;
  assign beat_col      = open_good ? col_r : '0;
  assign beat_last_col = open_good ? last_col_r : new_cols - 1'b1;
  assign beat_height   = open_good ? height_r : i_cfg_next.geom.height;
  assign line_done     = beat_good && (beat_col == beat_last_col);
  assign frame_done    = line_done && (beat_line == beat_height - 1'b1);

  // Advance the framing state
  always_comb begin
    state_nxt = state_r;
    armed_nxt = armed_r;
    line_nxt  = line_r;
    col_nxt   = col_r;
    if (sof_beat) begin
      state_nxt = new_frame ? INGEST_OPEN : INGEST_IGNORE;
      line_nxt  = '0;
      col_nxt   = '0;
    end
    if (open_break && !i_pix_tuser) begin
      state_nxt = INGEST_IDLE;
      armed_nxt = 1'b1;
    end
    if (new_break) begin
      state_nxt = INGEST_IDLE;
      armed_nxt = 1'b1;
    end
    if (beat_good) begin
      if (frame_done) begin
        state_nxt = INGEST_IDLE;
        armed_nxt = 1'b1;
      end else if (line_done) begin
        line_nxt = beat_line + 1'b1;
        col_nxt  = '0;
      end else begin
        line_nxt = beat_line;
        col_nxt  = beat_col + 1'b1;
      end
    end
    if (accept && !i_pix_tuser && (state_r == INGEST_IDLE)) begin
      armed_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= INGEST_IDLE;
      armed_r       <= 1'b1;
      line_r        <= '0;
      col_r         <= '0;
      next_number_r <= '0;
    end else begin
      state_r <= state_nxt;
      armed_r <= armed_nxt;
      line_r  <= line_nxt;
      col_r   <= col_nxt;
      if (frame_event) begin
        next_number_r <= next_number_r + 1'b1;
      end
    end
  end

  // Latch the frame's geometry at its start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_col_r  <= '0;
      width_r     <= '0;
      height_r    <= '0;
      black_r     <= '0;
      frame_bit_r <= 1'b0;
    end else if (new_frame) begin
      last_col_r  <= new_cols - 1'b1;
      width_r     <= i_cfg_next.geom.width;
      height_r    <= i_cfg_next.geom.height;
      black_r     <= i_cfg_next.geom.black;
      frame_bit_r <= next_number_r[0];
    end
  end

  // Publish the context of the frame that takes the next number
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eval_ctx_r <= '0;
    end else if (new_frame) begin
      eval_ctx_r[next_number_r[0]].ctx.frame  <= next_number_r;
      eval_ctx_r[next_number_r[0]].ctx.width  <= i_cfg_next.geom.width;
      eval_ctx_r[next_number_r[0]].ctx.height <= i_cfg_next.geom.height;
      eval_ctx_r[next_number_r[0]].ctx.link   <= i_cfg_next.link;
      eval_ctx_r[next_number_r[0]].detect     <= i_cfg_next.detect;
    end
  end

  assign o_eval_ctx = eval_ctx_r;

  // Number the frame when its first line completes
  assign frame_event = line_done && (beat_line == '0);

  // End the run at a start of frame that stops it or changes its geometry. A conflicting
  // start of frame is ignored, but its registers are committed, so it still ends the run.
  assign run_end = sof_beat && run_live_r
                && (!i_cfg_next.run || (i_cfg_next.geom.width != run_width_r)
                    || (i_cfg_next.geom.height != run_height_r));

  // Register the run end, so that no output depends on an input. Detection allows for the extra
  // cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r <= 1'b0;
    end else begin
      stop_r <= run_end;
    end
  end

  assign o_stop = stop_r;

  // Open a run at its first numbered frame
  always_comb begin
    run_live_nxt = run_live_r;
    if (run_end) begin
      run_live_nxt = 1'b0;
    end
    if (frame_event) begin
      run_live_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_live_r   <= 1'b0;
      run_width_r  <= '0;
      run_height_r <= '0;
    end else begin
      run_live_r <= run_live_nxt;
      if (frame_event) begin
        run_width_r  <= width_r;
        run_height_r <= height_r;
      end
    end
  end

  // Run the zero row that evaluates a frame's last row
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_active_r <= 1'b0;
    end else if (frame_done) begin
      zero_active_r <= 1'b1;
    end else if (fill_now) begin
      zero_active_r <= col_r != last_col_r;
    end else if (zero_active_r) begin
      zero_active_r <= zero_col_r != zero_last_r;
    end
  end

  // A frame never ends on its start-of-frame beat, because a line has at least 16 beats, so the
  // zero row takes its black level and frame bit from the open frame.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_col_r       <= '0;
      zero_last_r      <= '0;
      zero_y_r         <= '0;
      zero_black_r     <= '0;
      zero_frame_bit_r <= 1'b0;
    end else if (frame_done) begin
      zero_col_r       <= '0;
      zero_last_r      <= beat_last_col;
      zero_y_r         <= Y_W'(beat_line);
      zero_black_r     <= black_r;
      zero_frame_bit_r <= frame_bit_r;
    end else if (fill_now) begin
      zero_col_r       <= col_r + 1'b1;
      zero_last_r      <= last_col_r;
      zero_y_r         <= Y_W'(line_r - 1'b1);
      zero_black_r     <= black_r;
      zero_frame_bit_r <= frame_bit_r;
    end else if (zero_active_r) begin
      zero_col_r <= zero_col_r + 1'b1;
    end
  end

  // Pick the beat to evaluate: a received line, a broken line's rest or the zero row
  always_comb begin
    issue           = 1'b0;
    issue_col       = beat_col;
    issue_y         = Y_W'(beat_line - 1'b1);
    issue_last      = beat_last_col;
    issue_black     = black_r;
    issue_frame_bit = frame_bit_r;
    issue_final     = 1'b0;
    issue_down      = i_pix_tdata;
    if (beat_good && (beat_line != '0)) begin
      issue = 1'b1;
    end else if (fill_now) begin
      issue       = 1'b1;
      issue_col   = col_r;
      issue_y     = Y_W'(line_r - 1'b1);
      issue_last  = last_col_r;
      issue_final = 1'b1;
      issue_down  = '0;
    end else if (zero_active_r) begin
      issue           = 1'b1;
      issue_col       = zero_col_r;
      issue_y         = zero_y_r;
      issue_last      = zero_last_r;
      issue_black     = zero_black_r;
      issue_frame_bit = zero_frame_bit_r;
      issue_final     = 1'b1;
      issue_down      = '0;
    end
  end

  // Carry the request for the two cycles of the line buffer read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
      eval_valid_r  <= 1'b0;
    end else begin
      fetch_valid_r <= issue;
      eval_valid_r  <= fetch_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      fetch_y_r         <= issue_y;
      fetch_col_r       <= issue_col;
      fetch_row_last_r  <= issue_col == issue_last;
      fetch_final_r     <= issue_final;
      fetch_frame_bit_r <= issue_frame_bit;
      fetch_black_r     <= issue_black;
      fetch_down_r      <= issue_down;
    end
    if (fetch_valid_r) begin
      eval_y_r         <= fetch_y_r;
      eval_col_r       <= fetch_col_r;
      eval_row_last_r  <= fetch_row_last_r;
      eval_final_r     <= fetch_final_r;
      eval_frame_bit_r <= fetch_frame_bit_r;
      eval_black_r     <= fetch_black_r;
      eval_down_r      <= fetch_down_r;
    end
  end

  // Keep raw codes of the two previous lines, even lines in buffer 0
  assign buffer_we[0] = beat_good && !beat_line[0];
  assign buffer_we[1] = beat_good && beat_line[0];

  // Write each beat one cycle late. The read of the line two rows up hits the word being
  // replaced in the same cycle, and the register file leaves such a read undefined. The write
  // port is gated by reset because the enables hold random values until the first reset edge.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_en_r <= '0;
    end else begin
      write_en_r <= buffer_we;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_good) begin
      write_col_r  <= ADDR_W'(beat_col);
      write_data_r <= i_pix_tdata;
    end
  end

  for (genvar index = 0; index < 2; index++) begin : g_buffer
    apv_ram_1r1w #(
        .DEPTH            (LINE_WORDS),
        .WIDTH            (WORD_W),
        .REGISTERED_INPUTS(1'b1),
        .SHAPE            (RAM_SHAPE_REGFILE_128X64)
    ) u_buffer (
        .i_clk  (i_clk),
        .i_re   (issue && i_rst_n),
        .i_raddr(ADDR_W'(issue_col)),
        .o_rdata(buffer_rdata[index]),
        .i_we   (write_en_r[index] && i_rst_n),
        .i_waddr(write_col_r),
        .i_wdata(write_data_r)
    );
  end

  // Subtract black, flag saturation and add the three rows
  always_comb begin
    logic [WORD_W-1:0] up_raw;
    logic [WORD_W-1:0] mid_raw;
    logic [2:0][PIX_W-1:0] raw;
    up_raw                   = eval_y_r[0] ? buffer_rdata[0] : buffer_rdata[1];
    mid_raw                  = eval_y_r[0] ? buffer_rdata[1] : buffer_rdata[0];
    cells_nxt.frame_bit      = eval_frame_bit_r;
    cells_nxt.row_first      = eval_col_r == '0;
    cells_nxt.row_last       = eval_row_last_r;
    cells_nxt.frame_last_row = eval_final_r;
    cells_nxt.y              = eval_y_r;
    cells_nxt.beat           = eval_col_r;
    for (int lane = 0; lane < LANES; lane++) begin
      raw[0] = (eval_y_r == '0) ? '0 : up_raw[lane*PIX_W+:PIX_W];
      raw[1] = mid_raw[lane*PIX_W+:PIX_W];
      raw[2] = eval_down_r[lane*PIX_W+:PIX_W];
      for (int row = 0; row < 3; row++) begin
        cells_nxt.pix[row][lane] = (raw[row] > eval_black_r) ? raw[row] - eval_black_r : '0;
      end
      cells_nxt.sat[lane] = raw[1] == PIX_SATURATED;
      cells_nxt.colsum[lane] = COLSUM_W'(cells_nxt.pix[0][lane]) + COLSUM_W'(cells_nxt.pix[1][lane])
                             + COLSUM_W'(cells_nxt.pix[2][lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cells_valid_r <= 1'b0;
    end else begin
      cells_valid_r <= eval_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (eval_valid_r) begin
      cells_r <= cells_nxt;
    end
  end

  assign o_cells_valid = cells_valid_r;
  assign o_cells = cells_r;

  // Count input errors, spreading two in one beat over two cycles, and register the events
  assign error_count = 2'(open_break) + 2'(new_break) + 2'(sof_conflict)
                     + 2'(accept && !i_pix_tuser && (state_r == INGEST_IDLE) && armed_r);
  assign error_total = error_pend_r + ERROR_PEND_W'(error_count);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_pend_r <= '0;
    end else begin
      error_pend_r <= (error_total != '0) ? error_total - 1'b1 : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_r <= '0;
    end else begin
      stat_r.frame       <= frame_event;
      stat_r.input_error <= error_total != '0;
    end
  end

  assign o_stat = stat_r;

`ifndef SYNTHESIS
  // Only one source evaluates per cycle
  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(zero_active_r && ((beat_good && beat_line != '0) || fill_now)))
  else $error("apv_ingest zero row overlaps a received line");

  a_width_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      new_frame |-> (i_cfg_next.geom.width >= DIM_W'(64))
                 && (i_cfg_next.geom.width <= DIM_W'(MAX_WIDTH))
                 && (i_cfg_next.geom.width[1:0] == 2'b00))
  else $error("apv_ingest illegal frame width");

  a_height_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      new_frame |-> (i_cfg_next.geom.height != '0)
                 && (i_cfg_next.geom.height <= DIM_W'(MAX_HEIGHT)))
  else $error("apv_ingest illegal frame height");

  a_error_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) error_pend_r <= ERROR_PEND_W'(1))
  else $error("apv_ingest input errors piling up");

  a_stop_at_sof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_end |-> sof_beat && !frame_event)
  else $error("apv_ingest run ended away from a start of frame");

  a_open_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == INGEST_OPEN) |-> (col_r <= last_col_r) && (line_r < height_r))
  else $error("apv_ingest open frame position beyond its geometry");

  a_zero_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      zero_active_r |-> zero_col_r <= zero_last_r)
  else $error("apv_ingest zero row beyond its line");

  a_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pix_tready)
  else $error("apv_ingest ready in reset or in the first cycle after it");

  a_ready_run :
  assert property (@(posedge i_clk) i_rst_n |=> o_pix_tready)
  else $error("apv_ingest not ready outside reset");

  a_frame_done_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_done |-> open_good)
  else $error("apv_ingest frame ended on its start-of-frame beat");

  a_open_geometry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == INGEST_OPEN) |-> (last_col_r == BEAT_W'((width_r >> 2) - 1'b1)))
  else $error("apv_ingest latched width and last beat disagree");
`endif

endmodule
