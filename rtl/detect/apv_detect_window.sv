// Detection censored running window

module apv_detect_window
  import apv_pkg::*;
  import apv_detect_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Row contexts
    input eval_ctx_t [ROW_SLOTS-1:0] i_ctx,

    // Beats in row order, prime means valid with each row's first beat
    input logic                     i_valid,
    input det_beat_t                i_beat,
    input logic      [COLSUM_W-1:0] i_prime_mean,
    input logic      [COLSUM_W-1:0] i_prime_dev,

    // Window sums ending at every cell
    output logic      o_valid,
    output det_sums_t o_sums
);

  // Scale stage
  logic                                                  scale_valid_r;
  det_beat_t                                             scale_beat_r;
  logic      [    LANES-1:0][COLSUM_W-1:0]               in_colsum;
  logic      [    LANES-1:0][COLSUM_W-1:0]               scale_colsum_r;
  logic      [ COLSUM_W-1:0]                             scale_mean_r;
  logic      [ COLSUM_W-1:0]                             scale_dev_r;
  logic      [ SCALED_W-1:0]                             scale_limit_r;
  logic      [ COLSUM_W-1:0]                             row_mean_r;
  logic      [ COLSUM_W-1:0]                             row_dev_r;
  logic      [ COLSUM_W-1:0]                             lag_mean;
  logic      [ COLSUM_W-1:0]                             lag_dev;
  logic      [ COLSUM_W-1:0]                             ref_mean;
  logic      [ COLSUM_W-1:0]                             ref_dev;
  logic                                                  in_ref16;
  fp_t                                                   in_censor;

  // Censor stage
  logic                                                  censor_valid_r;
  det_beat_t                                             censor_beat_r;
  logic      [    LANES-1:0][COLSUM_W-1:0]               accept_r;
  logic      [    LANES-1:0][COLSUM_W-1:0]               accept_dev_r;
  logic      [    LANES-1:0][COLSUM_W-1:0]               accept;
  logic      [    LANES-1:0][COLSUM_W-1:0]               accept_dev;
  logic      [    LANES-1:0]                             over;
  logic      [    LANES-1:0][COLSUM_W-1:0]               distance;
  logic      [    RUN_W-1:0]                             run_r;
  logic      [    RUN_W-1:0]                             run_nxt;
  logic      [REPRIME_W-1:0]                             reprime_r;
  logic      [REPRIME_W-1:0]                             reprime_nxt;
  logic                                                  scale_ref16_r;

  // Prefix stage
  logic                                                  prefix_valid_r;
  det_beat_t                                             prefix_beat_r;
  logic      [    LANES-1:0][ DELTA_W-1:0]               prefix_sum_r;
  logic      [    LANES-1:0][ DELTA_W-1:0]               prefix_dev_r;
  logic      [    LANES-1:0][ DELTA_W-1:0]               delta_sum;
  logic      [    LANES-1:0][ DELTA_W-1:0]               delta_dev;
  logic      [    LANES-1:0][   LANES-1:0][COLSUM_W-1:0] accept_hist_r;
  logic      [    LANES-1:0][   LANES-1:0][COLSUM_W-1:0] dev_hist_r;
  logic      [          1:0]                             leave_index;
  logic                                                  leave_valid;
  logic                                                  censor_ref16_r;

  // Accumulate stage
  logic                                                  sums_valid_r;
  det_sums_t                                             sums_r;
  logic      [    SUM_W-1:0]                             run_sum_r;
  logic      [    SUM_W-1:0]                             run_dev_r;
  logic      [    SUM_W-1:0]                             base_sum;
  logic      [    SUM_W-1:0]                             base_dev;
  logic      [    LANES-1:0][   SUM_W-1:0]               end_sum_r;
  logic      [    LANES-1:0][   SUM_W-1:0]               end_dev_r;

  // Look up the row settings of each stage
  assign in_ref16  = i_ctx[i_beat.slot].detect.ref16;
  assign in_censor = i_ctx[i_beat.slot].detect.censor;

  // Read the window end four beats back
  assign lag_mean  = window_mean(end_sum_r[i_beat.cells.beat[1:0]], in_ref16);
  assign lag_dev   = window_mean(end_dev_r[i_beat.cells.beat[1:0]], in_ref16);

  // Keep the prime means for the early beats of the row
  always_ff @(posedge i_clk) begin
    if (i_valid && i_beat.cells.row_first) begin
      row_mean_r <= i_prime_mean;
      row_dev_r  <= i_prime_dev;
    end
  end

  // Select the reference mean and scale it by the censor factor
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_valid_r <= 1'b0;
    end else begin
      scale_valid_r <= i_valid;
    end
  end

  always_comb begin
    if (i_beat.cells.row_first) begin
      ref_mean = i_prime_mean;
      ref_dev  = i_prime_dev;
    end else if (i_beat.cells.beat <= prime_last_beat(in_ref16)) begin
      ref_mean = row_mean_r;
      ref_dev  = row_dev_r;
    end else begin
      ref_mean = lag_mean;
      ref_dev  = lag_dev;
    end
  end

  // Form the column sums from the pixels of the three rows
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      in_colsum[lane] = column_sum(i_beat.cells.pix[0][lane], i_beat.cells.pix[1][lane],
                                   i_beat.cells.pix[2][lane]);
    end
  end

  // Stage data registers load every cycle, and the valid bits mark the cycles that hold a beat
  always_ff @(posedge i_clk) begin
    scale_beat_r <= i_beat;
    scale_colsum_r <= in_colsum;
    scale_ref16_r <= in_ref16;
    scale_mean_r <= ref_mean;
    scale_dev_r <= ref_dev;
    scale_limit_r <= fp_scale(16'(ref_mean), in_censor);
  end

  // Compare cells against the limit
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      over[lane] = SCALED_W'(scale_colsum_r[lane]) > scale_limit_r;
      if (scale_colsum_r[lane] > scale_mean_r) begin
        distance[lane] = scale_colsum_r[lane] - scale_mean_r;
      end else begin
        distance[lane] = scale_mean_r - scale_colsum_r[lane];
      end
    end
  end

  // Run the censor and re-prime counters across the four cells. These counters are a
  // single-cycle loop besides the accumulators, because each cell's decision needs the
  // count left by the cell before it. The chain is four small counter steps.
  always_comb begin
    run_nxt     = scale_beat_r.cells.row_first ? '0 : run_r;
    reprime_nxt = scale_beat_r.cells.row_first ? '0 : reprime_r;
    for (int lane = 0; lane < LANES; lane++) begin
      accept[lane]     = scale_colsum_r[lane];
      accept_dev[lane] = distance[lane];
      if (reprime_nxt != '0) begin
        reprime_nxt = reprime_nxt - 1'b1;
        run_nxt     = '0;
      end else if (over[lane]) begin
        accept[lane]     = scale_mean_r;
        accept_dev[lane] = scale_dev_r;
        if (run_nxt == RUN_W'(REPRIME_RUN)) begin
          reprime_nxt = REPRIME_W'(ref_cells(scale_ref16_r));
          run_nxt     = '0;
        end else begin
          run_nxt = run_nxt + 1'b1;
        end
      end else begin
        run_nxt = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      censor_valid_r <= 1'b0;
      run_r          <= '0;
      reprime_r      <= '0;
    end else begin
      censor_valid_r <= scale_valid_r;
      if (scale_valid_r) begin
        run_r     <= run_nxt;
        reprime_r <= reprime_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    censor_beat_r  <= scale_beat_r;
    censor_ref16_r <= scale_ref16_r;
    accept_r       <= accept;
    accept_dev_r   <= accept_dev;
  end

  // Subtract the cells leaving the window and form prefix sums
  assign leave_index = censor_ref16_r ? censor_beat_r.cells.beat[1:0]
                                    : censor_beat_r.cells.beat[1:0] - 2'd2;
  assign leave_valid = censor_beat_r.cells.beat >= BEAT_W'(censor_ref16_r ? 4 : 2);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      delta_sum[lane] = DELTA_W'(accept_r[lane]);
      delta_dev[lane] = DELTA_W'(accept_dev_r[lane]);
      if (leave_valid) begin
        delta_sum[lane] = delta_sum[lane] - DELTA_W'(accept_hist_r[leave_index][lane]);
        delta_dev[lane] = delta_dev[lane] - DELTA_W'(dev_hist_r[leave_index][lane]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (censor_valid_r) begin
      accept_hist_r[censor_beat_r.cells.beat[1:0]] <= accept_r;
      dev_hist_r[censor_beat_r.cells.beat[1:0]]    <= accept_dev_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefix_valid_r <= 1'b0;
    end else begin
      prefix_valid_r <= censor_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    prefix_beat_r   <= censor_beat_r;
    prefix_sum_r[0] <= delta_sum[0];
    prefix_sum_r[1] <= delta_sum[0] + delta_sum[1];
    prefix_sum_r[2] <= delta_sum[0] + delta_sum[1] + delta_sum[2];
    prefix_sum_r[3] <= (delta_sum[0] + delta_sum[1]) + (delta_sum[2] + delta_sum[3]);
    prefix_dev_r[0] <= delta_dev[0];
    prefix_dev_r[1] <= delta_dev[0] + delta_dev[1];
    prefix_dev_r[2] <= delta_dev[0] + delta_dev[1] + delta_dev[2];
    prefix_dev_r[3] <= (delta_dev[0] + delta_dev[1]) + (delta_dev[2] + delta_dev[3]);
  end

  // Accumulate the running sums, restarting at each row
  assign base_sum = prefix_beat_r.cells.row_first ? '0 : run_sum_r;
  assign base_dev = prefix_beat_r.cells.row_first ? '0 : run_dev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sums_valid_r <= 1'b0;
    end else begin
      sums_valid_r <= prefix_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (prefix_valid_r) begin
      run_sum_r <= base_sum + SUM_W'(prefix_sum_r[LANES-1]);
      run_dev_r <= base_dev + SUM_W'(prefix_dev_r[LANES-1]);
      end_sum_r[prefix_beat_r.cells.beat[1:0]] <= base_sum + SUM_W'(prefix_sum_r[LANES-1]);
      end_dev_r[prefix_beat_r.cells.beat[1:0]] <= base_dev + SUM_W'(prefix_dev_r[LANES-1]);
    end
  end

  always_ff @(posedge i_clk) begin
    sums_r.beat <= prefix_beat_r;
    for (int lane = 0; lane < LANES; lane++) begin
      sums_r.level[lane] <= base_sum + SUM_W'(prefix_sum_r[lane]);
      sums_r.deviation[lane] <= base_dev + SUM_W'(prefix_dev_r[lane]);
    end
  end

  assign o_valid = sums_valid_r;
  assign o_sums  = sums_r;

`ifndef SYNTHESIS
  logic [DELTA_W:0] end_total;

  assign end_total = (DELTA_W + 1)'(base_sum)
                   + {prefix_sum_r[LANES-1][DELTA_W-1], prefix_sum_r[LANES-1]};

  // Window sums of accepted cells never leave the sum width
  a_sum_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      prefix_valid_r |-> end_total < (DELTA_W + 1)'(1 << SUM_W))
  else $error("apv_detect_window running sum out of range");

  a_reprime_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reprime_r <= REPRIME_W'(16))
  else $error("apv_detect_window re-prime count out of range");
`endif

endmodule
