// Detection threshold and local maximum

module apv_detect_thresh
  import apv_pkg::*;
  import apv_detect_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Row contexts
    input eval_ctx_t [ROW_SLOTS-1:0]          i_ctx,
    input logic      [ROW_SLOTS-1:0][Y_W-1:0] i_row_y,

    // Window line, its shift and its fresh test beat
    input det_sums_t [LINE_DEPTH-1:0] i_line,
    input logic                       i_shift,
    input logic                       i_fresh,

    // Entries of one evaluated beat: start of frame, two peaks, end of frame
    output logic                        o_valid,
    output logic                        o_sof,
    output frame_ctx_t                  o_sof_ctx,
    output det_peak_t  [     CANDS-1:0] o_peak,
    output logic                        o_eof,
    output eof_info_t                   o_eof_info,
    output logic       [ROW_SLOT_W-1:0] o_slot
);

  localparam int unsigned OFFSET_W = 5;
  localparam int unsigned POS_INDEX_W = 3;
  localparam int unsigned BOUND_W = DIM_W + 1;
  localparam int unsigned WIDE_W = SUM_W + 1;
  localparam int unsigned LIMIT_W = SCALED_W + 1;

  // Candidate stage
  det_beat_t entering;
  logic [DIM_W-1:0] entering_width;
  logic [BEAT_W-1:0] entering_last;
  logic [LANES-1:0] local_max;
  logic [LANES-1:0][4:0][PIX_W-1:0] lane_cross;
  det_cand_t [CANDS-1:0] cand_nxt;
  det_cand_t [CANDS-1:0] cand_r;

  // Selected window stage
  det_beat_t test;
  eval_ctx_t test_ctx;
  logic select_valid_r;
  test_tag_t select_tag_r;
  det_cand_t [CANDS-1:0] select_cand_r;
  logic [CANDS-1:0][COLSUM_W-1:0] select_colsum_r;
  logic [CANDS-1:0][SUM_W-1:0] lead_sum_r;
  logic [CANDS-1:0][SUM_W-1:0] lead_dev_r;
  logic [CANDS-1:0][SUM_W-1:0] lag_sum_r;
  logic [CANDS-1:0][SUM_W-1:0] lag_dev_r;
  logic [CANDS-1:0] lead_ok_r;
  logic [CANDS-1:0] lag_ok_r;
  test_tag_t select_tag_nxt;
  logic [CANDS-1:0][COLSUM_W-1:0] select_colsum_nxt;
  logic [CANDS-1:0][SUM_W-1:0] lead_sum_nxt;
  logic [CANDS-1:0][SUM_W-1:0] lead_dev_nxt;
  logic [CANDS-1:0][SUM_W-1:0] lag_sum_nxt;
  logic [CANDS-1:0][SUM_W-1:0] lag_dev_nxt;
  logic [CANDS-1:0] lead_ok_nxt;
  logic [CANDS-1:0] lag_ok_nxt;

  // Mean stage
  logic mean_valid_r;
  test_tag_t mean_tag_r;
  det_cand_t [CANDS-1:0] mean_cand_r;
  logic [CANDS-1:0] mean_lead_ok_r;
  logic [CANDS-1:0] mean_lag_ok_r;
  logic [CANDS-1:0][COLSUM_W-1:0] lead_mean_r;
  logic [CANDS-1:0][COLSUM_W-1:0] lag_mean_r;
  logic [CANDS-1:0][COLSUM_W-1:0] lead_mad_r;
  logic [CANDS-1:0][COLSUM_W-1:0] lag_mad_r;
  logic [CANDS-1:0][SCALED_W-1:0] lead_edge_r;
  logic [CANDS-1:0][SCALED_W-1:0] lag_edge_r;
  logic [CANDS-1:0][COLSUM_W-1:0] lead_gap_r;
  logic [CANDS-1:0][COLSUM_W-1:0] lag_gap_r;
  logic [CANDS-1:0][COLSUM_W-1:0] both_mean_r;
  logic [CANDS-1:0][COLSUM_W-1:0] both_mad_r;
  logic select_ref16_r;
  fp_t select_edge_r;
  logic [CANDS-1:0][COLSUM_W-1:0] lead_mean;
  logic [CANDS-1:0][COLSUM_W-1:0] lag_mean;
  logic [CANDS-1:0][WIDE_W-1:0] both_sum;
  logic [CANDS-1:0][WIDE_W-1:0] both_dev;

  // Background stage
  logic background_valid_r;
  test_tag_t background_tag_r;
  det_cand_t [CANDS-1:0] background_cand_r;
  logic [CANDS-1:0][COLSUM_W-1:0] background_r;
  logic [CANDS-1:0][COLSUM_W-1:0] mad_r;
  logic [CANDS-1:0] edge_found;
  logic [CANDS-1:0] take_lead;

  // Scale stage
  logic spread_valid_r;
  test_tag_t spread_tag_r;
  det_cand_t [CANDS-1:0] spread_cand_r;
  logic [CANDS-1:0][COLSUM_W-1:0] spread_background_r;
  logic [CANDS-1:0][SCALED_W-1:0] spread_r;
  fp_t background_k;

  // Decision stage
  logic out_valid_r;
  logic out_sof_r;
  frame_ctx_t out_sof_ctx_r;
  det_peak_t [CANDS-1:0] out_peak_r;
  logic out_eof_r;
  logic [ROW_SLOT_W-1:0] out_slot_r;
  eof_info_t out_eof_info_r;
  eval_ctx_t spread_ctx;
  logic [CANDS-1:0][LIMIT_W-1:0] limit;
  logic [CANDS-1:0][COLSUM_W-1:0] colsum;
  logic [CANDS-1:0][X_W-1:0] spread_x;
  logic [Y_W-1:0] spread_y;

  // Find the local maxima of the beat entering the test position. The beat ahead of it holds its
  // right neighbours and the beat behind it its left neighbours.
  assign entering       = i_line[TEST_POS-1].beat;
  assign entering_width = i_ctx[entering.slot].ctx.width;
  assign entering_last  = BEAT_W'(entering_width >> 2) - 1'b1;

  always_comb begin
    logic [2:0][2:0][PIX_W-1:0] near;
    logic [PIX_W-1:0] centre;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int row = 0; row < 3; row++) begin
        near[row][1] = entering.cells.pix[row][lane];
        if (lane > 0) begin
          near[row][0] = entering.cells.pix[row][lane-1];
        end else if (entering.cells.beat != '0) begin
          near[row][0] = i_line[TEST_POS].beat.cells.pix[row][LANES-1];
        end else begin
          near[row][0] = '0;
        end
        if (lane < LANES - 1) begin
          near[row][2] = entering.cells.pix[row][lane+1];
        end else if (entering.cells.beat != entering_last) begin
          near[row][2] = i_line[TEST_POS-2].beat.cells.pix[row][0];
        end else begin
          near[row][2] = '0;
        end
      end
      centre = near[1][1];

      // Earlier neighbours must be lower, later ones no higher
      local_max[lane] = (centre > near[0][0]) && (centre > near[0][1]) && (centre > near[0][2])
          && (centre > near[1][0]) && (centre >= near[1][2]) && (centre >= near[2][0])
          && (centre >= near[2][1]) && (centre >= near[2][2]);
      lane_cross[lane][CROSS_CENTRE] = centre;
      lane_cross[lane][CROSS_LEFT] = near[1][0];
      lane_cross[lane][CROSS_RIGHT] = near[1][2];
      lane_cross[lane][CROSS_UP] = near[0][1];
      lane_cross[lane][CROSS_DOWN] = near[2][1];
    end
  end

  // Take the first maximum, then the second, which can only sit in lane 2 or 3
  always_comb begin
    cand_nxt[0].valid = |local_max;
    if (local_max[0]) begin
      cand_nxt[0].lane = LANE_W'(0);
    end else if (local_max[1]) begin
      cand_nxt[0].lane = LANE_W'(1);
    end else if (local_max[2]) begin
      cand_nxt[0].lane = LANE_W'(2);
    end else begin
      cand_nxt[0].lane = LANE_W'(3);
    end
    cand_nxt[1].valid = (local_max[0] || local_max[1]) && (local_max[2] || local_max[3]);
    cand_nxt[1].lane  = (local_max[0] && local_max[2]) ? LANE_W'(2) : LANE_W'(3);
    for (int cand = 0; cand < CANDS; cand++) begin
      cand_nxt[cand].cross_pix = lane_cross[cand_nxt[cand].lane];
      cand_nxt[cand].sat       = entering.cells.sat[cand_nxt[cand].lane];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_shift) begin
      cand_r <= cand_nxt;
    end
  end

  // Gather both halves of each candidate from the line
  assign test     = i_line[TEST_POS].beat;
  assign test_ctx = i_ctx[test.slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_valid_r <= 1'b0;
    end else begin
      select_valid_r <= i_fresh;
    end
  end

  always_comb begin
    logic [OFFSET_W-1:0] lead_offset;
    logic [2:0] lag_offset;
    logic [POS_INDEX_W-1:0] lead_pos;
    logic [POS_INDEX_W-1:0] lag_pos;
    logic [X_W-1:0] x;
    logic [BOUND_W-1:0] reach;
    select_tag_nxt.slot = test.slot;
    select_tag_nxt.sof  = test.cells.row_first && (i_row_y[test.slot] == '0);
    select_tag_nxt.eof  = test.cells.row_last && test.cells.frame_last_row;
    select_tag_nxt.beat = test.cells.beat;
    for (int cand = 0; cand < CANDS; cand++) begin
      lead_offset = OFFSET_W'(cand_r[cand].lane) + OFFSET_W'(test_ctx.detect.guard) +
          OFFSET_W'(ref_cells(test_ctx.detect.ref16));
      lead_pos = POS_INDEX_W'(TEST_POS) - POS_INDEX_W'(lead_offset[OFFSET_W-1:2]);
      lag_offset = 3'(cand_r[cand].lane) + 3'd3 - 3'(test_ctx.detect.guard);
      lag_pos = lag_offset[2] ? POS_INDEX_W'(TEST_POS) : POS_INDEX_W'(TEST_POS + 1);
      lead_sum_nxt[cand] = i_line[lead_pos].level[lead_offset[1:0]];
      lead_dev_nxt[cand] = i_line[lead_pos].deviation[lead_offset[1:0]];
      lag_sum_nxt[cand] = i_line[lag_pos].level[lag_offset[1:0]];
      lag_dev_nxt[cand] = i_line[lag_pos].deviation[lag_offset[1:0]];

      // Check which halves lie inside the row
      x = {test.cells.beat, cand_r[cand].lane};
      reach = BOUND_W'(x) + BOUND_W'(test_ctx.detect.guard) +
          BOUND_W'(ref_cells(test_ctx.detect.ref16));
      lead_ok_nxt[cand] = reach < BOUND_W'(test_ctx.ctx.width);
      lag_ok_nxt[cand] = BOUND_W'(x) >=
          BOUND_W'(test_ctx.detect.guard) + BOUND_W'(ref_cells(test_ctx.detect.ref16));

      select_colsum_nxt[cand] = column_sum(
        cand_r[cand].cross_pix[CROSS_UP],
        cand_r[cand].cross_pix[CROSS_CENTRE],
        cand_r[cand].cross_pix[CROSS_DOWN]
      );
    end
  end

  // Stage data registers load every cycle, and the valid bits mark the cycles that hold a beat
  always_ff @(posedge i_clk) begin
    select_tag_r    <= select_tag_nxt;
    select_ref16_r  <= test_ctx.detect.ref16;
    select_edge_r   <= test_ctx.detect.edge_factor;
    select_cand_r   <= cand_r;
    select_colsum_r <= select_colsum_nxt;
    lead_sum_r      <= lead_sum_nxt;
    lead_dev_r      <= lead_dev_nxt;
    lag_sum_r       <= lag_sum_nxt;
    lag_dev_r       <= lag_dev_nxt;
    lead_ok_r       <= lead_ok_nxt;
    lag_ok_r        <= lag_ok_nxt;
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
    for (int cand = 0; cand < CANDS; cand++) begin
      lead_mean[cand] = window_mean(lead_sum_r[cand], select_ref16_r);
      lag_mean[cand]  = window_mean(lag_sum_r[cand], select_ref16_r);
      both_sum[cand]  = WIDE_W'(lead_sum_r[cand]) + WIDE_W'(lag_sum_r[cand]);
      both_dev[cand]  = WIDE_W'(lead_dev_r[cand]) + WIDE_W'(lag_dev_r[cand]);
    end
  end

  always_ff @(posedge i_clk) begin
    mean_tag_r     <= select_tag_r;
    mean_cand_r    <= select_cand_r;
    mean_lead_ok_r <= lead_ok_r;
    mean_lag_ok_r  <= lag_ok_r;
    for (int cand = 0; cand < CANDS; cand++) begin
      lead_mean_r[cand] <= lead_mean[cand];
      lag_mean_r[cand] <= lag_mean[cand];
      lead_mad_r[cand] <= window_mean(lead_dev_r[cand], select_ref16_r);
      lag_mad_r[cand] <= window_mean(lag_dev_r[cand], select_ref16_r);
      lead_edge_r[cand] <= fp_scale(16'(lead_mean[cand]), select_edge_r);
      lag_edge_r[cand] <= fp_scale(16'(lag_mean[cand]), select_edge_r);
      lead_gap_r[cand] <= (select_colsum_r[cand] > lead_mean[cand])
          ? select_colsum_r[cand] - lead_mean[cand]
          : lead_mean[cand] - select_colsum_r[cand];
      lag_gap_r[cand] <= (select_colsum_r[cand] > lag_mean[cand])
          ? select_colsum_r[cand] - lag_mean[cand]
          : lag_mean[cand] - select_colsum_r[cand];
      both_mean_r[cand] <= select_ref16_r ? COLSUM_W'(both_sum[cand] >> 5)
                                          : COLSUM_W'(both_sum[cand] >> 4);
      both_mad_r[cand] <= select_ref16_r ? COLSUM_W'(both_dev[cand] >> 5)
                                         : COLSUM_W'(both_dev[cand] >> 4);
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
    for (int cand = 0; cand < CANDS; cand++) begin
      edge_found[cand] = (SCALED_W'(lead_mean_r[cand]) > lag_edge_r[cand])
                      || (SCALED_W'(lag_mean_r[cand]) > lead_edge_r[cand]);
      take_lead[cand] = lead_gap_r[cand] < lag_gap_r[cand];
    end
  end

  always_ff @(posedge i_clk) begin
    background_tag_r  <= mean_tag_r;
    background_cand_r <= mean_cand_r;
    for (int cand = 0; cand < CANDS; cand++) begin
      if (mean_lead_ok_r[cand] && mean_lag_ok_r[cand] && !edge_found[cand]) begin
        background_r[cand] <= both_mean_r[cand];
        mad_r[cand]        <= both_mad_r[cand];
      end else if (mean_lead_ok_r[cand] && (!mean_lag_ok_r[cand] || take_lead[cand])) begin
        background_r[cand] <= lead_mean_r[cand];
        mad_r[cand]        <= lead_mad_r[cand];
      end else begin
        background_r[cand] <= lag_mean_r[cand];
        mad_r[cand]        <= lag_mad_r[cand];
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
    spread_tag_r        <= background_tag_r;
    spread_cand_r       <= background_cand_r;
    spread_background_r <= background_r;
    for (int cand = 0; cand < CANDS; cand++) begin
      spread_r[cand] <= fp_scale(16'(mad_r[cand]), background_k);
    end
  end

  // Decide each peak and frame the entries of the beat
  assign spread_ctx = i_ctx[spread_tag_r.slot];
  assign spread_y   = i_row_y[spread_tag_r.slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= spread_valid_r;
    end
  end

  // Add the limit and take the column sums back from the cross, which holds all three rows
  always_comb begin
    for (int cand = 0; cand < CANDS; cand++) begin
      limit[cand] = LIMIT_W'(spread_background_r[cand]) + LIMIT_W'(spread_r[cand]);
      colsum[cand] = column_sum(
        spread_cand_r[cand].cross_pix[CROSS_UP],
        spread_cand_r[cand].cross_pix[CROSS_CENTRE],
        spread_cand_r[cand].cross_pix[CROSS_DOWN]
      );
      spread_x[cand] = {spread_tag_r.beat, spread_cand_r[cand].lane};
    end
  end

  always_ff @(posedge i_clk) begin
    out_slot_r                <= spread_tag_r.slot;
    out_sof_r                 <= spread_tag_r.sof;
    out_sof_ctx_r             <= spread_ctx.ctx;
    out_eof_r                 <= spread_tag_r.eof;
    out_eof_info_r.truncated  <= DIM_W'(spread_y) != spread_ctx.ctx.height - 1'b1;
    out_eof_info_r.fifo_drops <= '0;
    for (int cand = 0; cand < CANDS; cand++) begin
      out_peak_r[cand].data.x <= spread_x[cand];
      out_peak_r[cand].data.y <= spread_y;
      out_peak_r[cand].data.cross_pix <= spread_cand_r[cand].cross_pix;
      out_peak_r[cand].data.sat <= spread_cand_r[cand].sat;
      out_peak_r[cand].data.border    <= (spread_x[cand] == '0)
          || (DIM_W'(spread_x[cand]) == spread_ctx.ctx.width - 1'b1) || (spread_y == '0)
          || (DIM_W'(spread_y) == spread_ctx.ctx.height - 1'b1);
      out_peak_r[cand].peak <= spread_cand_r[cand].valid
          && (LIMIT_W'(colsum[cand]) > limit[cand])
          && (spread_cand_r[cand].cross_pix[CROSS_CENTRE] >= spread_ctx.detect.min_amp);
    end
  end

  assign o_valid    = out_valid_r;
  assign o_sof      = out_sof_r;
  assign o_sof_ctx  = out_sof_ctx_r;
  assign o_peak     = out_peak_r;
  assign o_eof      = out_eof_r;
  assign o_eof_info = out_eof_info_r;
  assign o_slot     = out_slot_r;

`ifndef SYNTHESIS
  logic [LANES-1:0] max_seen_r;

  // Keep the maxima of the test beat, checked once the beat is known to be valid
  always_ff @(posedge i_clk) begin
    if (i_shift) begin
      max_seen_r <= local_max;
    end
  end

  // Two maxima side by side would break the candidate count
  a_maxima_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fresh |-> ((max_seen_r & (max_seen_r >> 1)) == '0))
  else $error("apv_detect_thresh local maxima in neighbouring lanes");

  // Width of at least 64 leaves every cell a valid half
  a_half_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      select_valid_r |-> &(lead_ok_r | lag_ok_r | ~{select_cand_r[1].valid, select_cand_r[0].valid}))
  else $error("apv_detect_thresh test cell without a valid half");

  a_peak_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid_r && out_peak_r[1].peak |-> out_peak_r[1].data.x > out_peak_r[0].data.x)
  else $error("apv_detect_thresh peaks out of lane order");
`endif

endmodule
