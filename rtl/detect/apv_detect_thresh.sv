// Detection threshold and local maximum

module apv_detect_thresh
  import apv_pkg::*;
  import apv_detect_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Row contexts
    input eval_ctx_t [ROW_SLOTS-1:0] i_ctx,

    // Both window lines, at most one fresh per cycle
    input det_sums_t [1:0][LINE_DEPTH-1:0] i_line,
    input logic      [1:0]                 i_fresh,

    // Entries of one evaluated beat: start of frame, four lanes, end of frame
    output logic                        o_valid,
    output logic                        o_sof,
    output frame_ctx_t                  o_sof_ctx,
    output det_lane_t  [     LANES-1:0] o_lane,
    output logic                        o_eof,
    output eof_info_t                   o_eof_info,
    output logic       [ROW_SLOT_W-1:0] o_slot
);

  localparam int unsigned OFFSET_W = 5;
  localparam int unsigned POS_INDEX_W = 3;
  localparam int unsigned BOUND_W = DIM_W + 1;
  localparam int unsigned WIDE_W = SUM_W + 1;
  localparam int unsigned LIMIT_W = SCALED_W + 1;

  // Selected window stage
  det_sums_t [LINE_DEPTH-1:0] line;
  det_beat_t test;
  eval_ctx_t test_ctx;
  logic [BEAT_W-1:0] last_beat;

  logic select_valid_r;
  test_tag_t select_tag_r;
  test_lane_t [LANES-1:0] select_lane_r;
  logic [LANES-1:0][COLSUM_W-1:0] select_colsum_r;
  logic [LANES-1:0][SUM_W-1:0] lead_sum_r;
  logic [LANES-1:0][SUM_W-1:0] lead_dev_r;
  logic [LANES-1:0][SUM_W-1:0] lag_sum_r;
  logic [LANES-1:0][SUM_W-1:0] lag_dev_r;
  logic [LANES-1:0] lead_ok_r;
  logic [LANES-1:0] lag_ok_r;
  test_tag_t select_tag_nxt;
  test_lane_t [LANES-1:0] select_lane_nxt;
  logic [LANES-1:0][COLSUM_W-1:0] select_colsum_nxt;
  logic [LANES-1:0][SUM_W-1:0] lead_sum_nxt;
  logic [LANES-1:0][SUM_W-1:0] lead_dev_nxt;
  logic [LANES-1:0][SUM_W-1:0] lag_sum_nxt;
  logic [LANES-1:0][SUM_W-1:0] lag_dev_nxt;
  logic [LANES-1:0] lead_ok_nxt;
  logic [LANES-1:0] lag_ok_nxt;

  // Mean stage
  logic mean_valid_r;
  test_tag_t mean_tag_r;
  test_lane_t [LANES-1:0] mean_lane_r;
  logic [LANES-1:0] mean_lead_ok_r;
  logic [LANES-1:0] mean_lag_ok_r;
  logic [LANES-1:0][COLSUM_W-1:0] lead_mean_r;
  logic [LANES-1:0][COLSUM_W-1:0] lag_mean_r;
  logic [LANES-1:0][COLSUM_W-1:0] lead_mad_r;
  logic [LANES-1:0][COLSUM_W-1:0] lag_mad_r;
  logic [LANES-1:0][SCALED_W-1:0] lead_edge_r;
  logic [LANES-1:0][SCALED_W-1:0] lag_edge_r;
  logic [LANES-1:0][COLSUM_W-1:0] lead_gap_r;
  logic [LANES-1:0][COLSUM_W-1:0] lag_gap_r;
  logic [LANES-1:0][COLSUM_W-1:0] both_mean_r;
  logic [LANES-1:0][COLSUM_W-1:0] both_mad_r;
  logic select_ref16_r;
  fp_t select_edge_r;
  logic [LANES-1:0][COLSUM_W-1:0] lead_mean;
  logic [LANES-1:0][COLSUM_W-1:0] lag_mean;
  logic [LANES-1:0][WIDE_W-1:0] both_sum;
  logic [LANES-1:0][WIDE_W-1:0] both_dev;

  // Background stage
  logic background_valid_r;
  test_tag_t background_tag_r;
  test_lane_t [LANES-1:0] background_lane_r;
  logic [LANES-1:0][COLSUM_W-1:0] background_r;
  logic [LANES-1:0][COLSUM_W-1:0] mad_r;
  logic [LANES-1:0] edge_found;
  logic [LANES-1:0] take_lead;

  // Scale stage
  logic spread_valid_r;
  test_tag_t spread_tag_r;
  test_lane_t [LANES-1:0] spread_lane_r;
  logic [LANES-1:0][COLSUM_W-1:0] spread_background_r;
  logic [LANES-1:0][SCALED_W-1:0] spread_r;
  fp_t background_k;

  // Decision stage
  logic out_valid_r;
  logic out_sof_r;
  frame_ctx_t out_sof_ctx_r;
  det_lane_t [LANES-1:0] out_lane_r;
  logic out_eof_r;
  logic [ROW_SLOT_W-1:0] out_slot_r;
  eof_info_t out_eof_info_r;
  eval_ctx_t spread_ctx;
  logic [LANES-1:0][LIMIT_W-1:0] limit;
  logic [LANES-1:0][COLSUM_W-1:0] colsum;

  // Pick the line whose test beat has just arrived
  assign line      = i_fresh[1] ? i_line[1] : i_line[0];
  assign test      = line[TEST_POS].beat;
  assign test_ctx  = i_ctx[test.slot];
  assign last_beat = BEAT_W'(test_ctx.ctx.width >> 2) - 1'b1;

  // Gather both halves and the neighbourhood of each test cell
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_valid_r <= 1'b0;
    end else begin
      select_valid_r <= |i_fresh;
    end
  end

  always_comb begin
    logic [OFFSET_W-1:0] lead_offset;
    logic [2:0] lag_offset;
    logic [POS_INDEX_W-1:0] lead_pos;
    logic [POS_INDEX_W-1:0] lag_pos;
    logic [X_W-1:0] x;
    logic [BOUND_W-1:0] reach;
    logic [2:0][2:0][PIX_W-1:0] near;
    logic [PIX_W-1:0] centre;
    select_tag_nxt.slot = test.slot;
    select_tag_nxt.sof  = test.cells.row_first && (test.cells.y == '0);
    select_tag_nxt.eof  = test.cells.row_last && test.cells.frame_last_row;
    select_tag_nxt.y    = test.cells.y;
    for (int lane = 0; lane < LANES; lane++) begin
      lead_offset = OFFSET_W'(lane) + OFFSET_W'(test_ctx.detect.guard) +
          OFFSET_W'(ref_cells(test_ctx.detect.ref16));
      lead_pos = POS_INDEX_W'(TEST_POS) - POS_INDEX_W'(lead_offset[OFFSET_W-1:2]);
      lag_offset = 3'(lane) + 3'd3 - 3'(test_ctx.detect.guard);
      lag_pos = lag_offset[2] ? POS_INDEX_W'(TEST_POS) : POS_INDEX_W'(TEST_POS + 1);
      lead_sum_nxt[lane] = line[lead_pos].level[lead_offset[1:0]];
      lead_dev_nxt[lane] = line[lead_pos].deviation[lead_offset[1:0]];
      lag_sum_nxt[lane] = line[lag_pos].level[lag_offset[1:0]];
      lag_dev_nxt[lane] = line[lag_pos].deviation[lag_offset[1:0]];

      // Check which halves lie inside the row
      x = {test.cells.beat, 2'(lane)};
      reach = BOUND_W'(x) + BOUND_W'(test_ctx.detect.guard) +
          BOUND_W'(ref_cells(test_ctx.detect.ref16));
      lead_ok_nxt[lane] = reach < BOUND_W'(test_ctx.ctx.width);
      lag_ok_nxt[lane] = BOUND_W'(x) >=
          BOUND_W'(test_ctx.detect.guard) + BOUND_W'(ref_cells(test_ctx.detect.ref16));

      // Collect the 3x3 neighbourhood, zero outside the row
      for (int row = 0; row < 3; row++) begin
        near[row][1] = test.cells.pix[row][lane];
        if (lane > 0) begin
          near[row][0] = test.cells.pix[row][lane-1];
        end else if (test.cells.beat != '0) begin
          near[row][0] = line[TEST_POS+1].beat.cells.pix[row][LANES-1];
        end else begin
          near[row][0] = '0;
        end
        if (lane < LANES - 1) begin
          near[row][2] = test.cells.pix[row][lane+1];
        end else if (test.cells.beat != last_beat) begin
          near[row][2] = line[TEST_POS-1].beat.cells.pix[row][0];
        end else begin
          near[row][2] = '0;
        end
      end
      centre = near[1][1];

      // Earlier neighbours must be lower, later ones no higher
      select_lane_nxt[lane].local_max = (centre > near[0][0]) && (centre > near[0][1])
          && (centre > near[0][2]) && (centre > near[1][0]) && (centre >= near[1][2])
          && (centre >= near[2][0]) && (centre >= near[2][1]) && (centre >= near[2][2]);
      select_colsum_nxt[lane] = column_sum(near[0][1], centre, near[2][1]);
      select_lane_nxt[lane].data.x = x;
      select_lane_nxt[lane].data.y = test.cells.y;
      select_lane_nxt[lane].data.cross_pix[CROSS_CENTRE] = centre;
      select_lane_nxt[lane].data.cross_pix[CROSS_LEFT] = near[1][0];
      select_lane_nxt[lane].data.cross_pix[CROSS_RIGHT] = near[1][2];
      select_lane_nxt[lane].data.cross_pix[CROSS_UP] = near[0][1];
      select_lane_nxt[lane].data.cross_pix[CROSS_DOWN] = near[2][1];
      select_lane_nxt[lane].data.sat = test.cells.sat[lane];
      select_lane_nxt[lane].data.border = (x == '0)
          || (DIM_W'(x) == test_ctx.ctx.width - 1'b1) || (test.cells.y == '0)
          || (DIM_W'(test.cells.y) == test_ctx.ctx.height - 1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (|i_fresh) begin
      select_tag_r    <= select_tag_nxt;
      select_ref16_r  <= test_ctx.detect.ref16;
      select_edge_r   <= test_ctx.detect.edge_factor;
      select_lane_r   <= select_lane_nxt;
      select_colsum_r <= select_colsum_nxt;
      lead_sum_r      <= lead_sum_nxt;
      lead_dev_r      <= lead_dev_nxt;
      lag_sum_r       <= lag_sum_nxt;
      lag_dev_r       <= lag_dev_nxt;
      lead_ok_r       <= lead_ok_nxt;
      lag_ok_r        <= lag_ok_nxt;
    end
  end

  // Form half means, edge limits and the two-sided average

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mean_valid_r <= 1'b0;
    end else begin
      mean_valid_r <= select_valid_r;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lead_mean[lane] = window_mean(lead_sum_r[lane], select_ref16_r);
      lag_mean[lane]  = window_mean(lag_sum_r[lane], select_ref16_r);
      both_sum[lane]  = WIDE_W'(lead_sum_r[lane]) + WIDE_W'(lag_sum_r[lane]);
      both_dev[lane]  = WIDE_W'(lead_dev_r[lane]) + WIDE_W'(lag_dev_r[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (select_valid_r) begin
      mean_tag_r     <= select_tag_r;
      mean_lane_r    <= select_lane_r;
      mean_lead_ok_r <= lead_ok_r;
      mean_lag_ok_r  <= lag_ok_r;
      for (int lane = 0; lane < LANES; lane++) begin
        lead_mean_r[lane] <= lead_mean[lane];
        lag_mean_r[lane] <= lag_mean[lane];
        lead_mad_r[lane] <= window_mean(lead_dev_r[lane], select_ref16_r);
        lag_mad_r[lane] <= window_mean(lag_dev_r[lane], select_ref16_r);
        lead_edge_r[lane] <= fp_scale(16'(lead_mean[lane]), select_edge_r);
        lag_edge_r[lane] <= fp_scale(16'(lag_mean[lane]), select_edge_r);
        lead_gap_r[lane] <= (select_colsum_r[lane] > lead_mean[lane])
            ? select_colsum_r[lane] - lead_mean[lane]
            : lead_mean[lane] - select_colsum_r[lane];
        lag_gap_r[lane] <= (select_colsum_r[lane] > lag_mean[lane])
            ? select_colsum_r[lane] - lag_mean[lane]
            : lag_mean[lane] - select_colsum_r[lane];
        both_mean_r[lane] <= select_ref16_r ? COLSUM_W'(both_sum[lane] >> 5)
                                                     : COLSUM_W'(both_sum[lane] >> 4);
        both_mad_r[lane] <= select_ref16_r ? COLSUM_W'(both_dev[lane] >> 5)
                                                    : COLSUM_W'(both_dev[lane] >> 4);
      end
    end
  end

  // Choose the background half
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      background_valid_r <= 1'b0;
    end else begin
      background_valid_r <= mean_valid_r;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      edge_found[lane] = (SCALED_W'(lead_mean_r[lane]) > lag_edge_r[lane])
                      || (SCALED_W'(lag_mean_r[lane]) > lead_edge_r[lane]);
      take_lead[lane] = lead_gap_r[lane] < lag_gap_r[lane];
    end
  end

  always_ff @(posedge i_clk) begin
    if (mean_valid_r) begin
      background_tag_r  <= mean_tag_r;
      background_lane_r <= mean_lane_r;
      for (int lane = 0; lane < LANES; lane++) begin
        if (mean_lead_ok_r[lane] && mean_lag_ok_r[lane] && !edge_found[lane]) begin
          background_r[lane] <= both_mean_r[lane];
          mad_r[lane]        <= both_mad_r[lane];
        end else if (mean_lead_ok_r[lane] && (!mean_lag_ok_r[lane] || take_lead[lane])) begin
          background_r[lane] <= lead_mean_r[lane];
          mad_r[lane]        <= lead_mad_r[lane];
        end else begin
          background_r[lane] <= lag_mean_r[lane];
          mad_r[lane]        <= lag_mad_r[lane];
        end
      end
    end
  end

  // Scale the deviation by k
  assign background_k = i_ctx[background_tag_r.slot].detect.k;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spread_valid_r <= 1'b0;
    end else begin
      spread_valid_r <= background_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (background_valid_r) begin
      spread_tag_r        <= background_tag_r;
      spread_lane_r       <= background_lane_r;
      spread_background_r <= background_r;
      for (int lane = 0; lane < LANES; lane++) begin
        spread_r[lane] <= fp_scale(16'(mad_r[lane]), background_k);
      end
    end
  end

  // Decide each peak and frame the entries of the beat
  assign spread_ctx = i_ctx[spread_tag_r.slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= spread_valid_r;
    end
  end

  // Add the limit and take the column sums back from the cross, which holds all three rows
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      limit[lane] = LIMIT_W'(spread_background_r[lane]) + LIMIT_W'(spread_r[lane]);
      colsum[lane] = column_sum(
        spread_lane_r[lane].data.cross_pix[CROSS_UP],
        spread_lane_r[lane].data.cross_pix[CROSS_CENTRE],
        spread_lane_r[lane].data.cross_pix[CROSS_DOWN]
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (spread_valid_r) begin
      out_slot_r                <= spread_tag_r.slot;
      out_sof_r                 <= spread_tag_r.sof;
      out_sof_ctx_r             <= spread_ctx.ctx;
      out_eof_r                 <= spread_tag_r.eof;
      out_eof_info_r.truncated  <= DIM_W'(spread_tag_r.y) != spread_ctx.ctx.height - 1'b1;
      out_eof_info_r.fifo_drops <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        out_lane_r[lane].data <= spread_lane_r[lane].data;
        out_lane_r[lane].peak <= spread_lane_r[lane].local_max
            && (LIMIT_W'(colsum[lane]) > limit[lane])
            && (spread_lane_r[lane].data.cross_pix[CROSS_CENTRE] >= spread_ctx.detect.min_amp);
      end
    end
  end

  assign o_valid    = out_valid_r;
  assign o_sof      = out_sof_r;
  assign o_sof_ctx  = out_sof_ctx_r;
  assign o_lane     = out_lane_r;
  assign o_eof      = out_eof_r;
  assign o_eof_info = out_eof_info_r;
  assign o_slot     = out_slot_r;

`ifndef SYNTHESIS
  // The tail of one row drains before the next row's first test beat
  a_one_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&i_fresh))
  else $error("apv_detect_thresh two lines fresh in one cycle");

  // Width of at least 64 leaves every cell a valid half
  a_half_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      select_valid_r |-> &(lead_ok_r | lag_ok_r))
  else $error("apv_detect_thresh test cell without a valid half");

  // Peaks are never neighbours, so a beat holds at most two
  a_two_peaks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid_r |-> $countones(
      {out_lane_r[0].peak, out_lane_r[1].peak, out_lane_r[2].peak, out_lane_r[3].peak}
  ) <= 2)
  else $error("apv_detect_thresh more than two peaks in a beat");
`endif

endmodule
