// Detection prime block

module apv_detect_prime
  import apv_pkg::*;
  import apv_detect_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Beats as they enter detection
    input logic                            i_valid,
    input logic [BEAT_W-1:0]               i_beat,
    input logic [ LANES-1:0][COLSUM_W-1:0] i_colsum,

    // Prime means of the oldest row not yet taken
    output logic                o_ready,
    output logic [COLSUM_W-1:0] o_mean,
    output logic [COLSUM_W-1:0] o_dev,
    input  logic                i_take
);

  localparam int unsigned PRIME_BEATS = 4;
  localparam int unsigned PRIME_INDEX_W = $clog2(PRIME_BEATS);
  localparam int unsigned BEAT_SUM_W = COLSUM_W + 2;

  logic [PRIME_BEATS-1:0][LANES-1:0][COLSUM_W-1:0] cells_r;
  logic [PRIME_BEATS-1:0][COLSUM_W-1:0] beat_mean_r;
  logic [BEAT_SUM_W-1:0] beat_sum;
  logic in_block;
  logic block_end;

  logic means_valid_r;
  logic [COLSUM_W-1:0] low_pair_mean;
  logic [COLSUM_W-1:0] high_pair_mean;
  logic low_pair_index;
  logic high_pair_index;
  logic [COLSUM_W-1:0] darkest_mean;
  logic [PRIME_INDEX_W-1:0] darkest_index;

  logic min_valid_r;
  logic [COLSUM_W-1:0] min_mean_r;
  logic [PRIME_INDEX_W-1:0] min_index_r;

  logic dist_valid_r;
  logic [COLSUM_W-1:0] dist_mean_r;
  logic [LANES-1:0][COLSUM_W-1:0] dist_r;
  logic [BEAT_SUM_W-1:0] dist_total;

  logic ready_r;
  logic [COLSUM_W-1:0] prime_mean_r;
  logic [COLSUM_W-1:0] prime_dev_r;

  // Sum the four cells of an incoming beat
  always_comb begin
    beat_sum = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      beat_sum = beat_sum + BEAT_SUM_W'(i_colsum[lane]);
    end
  end

  assign in_block  = i_valid && (i_beat < BEAT_W'(PRIME_BEATS));
  assign block_end = i_valid && (i_beat == BEAT_W'(PRIME_BEATS - 1));

  // Keep the cells and the mean of each beat of the prime block
  always_ff @(posedge i_clk) begin
    if (in_block) begin
      cells_r[i_beat[PRIME_INDEX_W-1:0]]     <= i_colsum;
      beat_mean_r[i_beat[PRIME_INDEX_W-1:0]] <= COLSUM_W'(beat_sum >> 2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      means_valid_r <= 1'b0;
    end else begin
      means_valid_r <= block_end;
    end
  end

  // Pick the darkest beat, the lowest one on a tie
  always_comb begin
    low_pair_index  = beat_mean_r[1] < beat_mean_r[0];
    low_pair_mean   = low_pair_index ? beat_mean_r[1] : beat_mean_r[0];
    high_pair_index = beat_mean_r[3] < beat_mean_r[2];
    high_pair_mean  = high_pair_index ? beat_mean_r[3] : beat_mean_r[2];
    if (high_pair_mean < low_pair_mean) begin
      darkest_mean  = high_pair_mean;
      darkest_index = {1'b1, high_pair_index};
    end else begin
      darkest_mean  = low_pair_mean;
      darkest_index = {1'b0, low_pair_index};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      min_valid_r <= 1'b0;
    end else begin
      min_valid_r <= means_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (means_valid_r) begin
      min_mean_r  <= darkest_mean;
      min_index_r <= darkest_index;
    end
  end

  // Take the absolute deviations of the darkest beat's cells
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dist_valid_r <= 1'b0;
    end else begin
      dist_valid_r <= min_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (min_valid_r) begin
      dist_mean_r <= min_mean_r;
      for (int lane = 0; lane < LANES; lane++) begin
        if (cells_r[min_index_r][lane] > min_mean_r) begin
          dist_r[lane] <= cells_r[min_index_r][lane] - min_mean_r;
        end else begin
          dist_r[lane] <= min_mean_r - cells_r[min_index_r][lane];
        end
      end
    end
  end

  always_comb begin
    dist_total = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      dist_total = dist_total + BEAT_SUM_W'(dist_r[lane]);
    end
  end

  // Hold the prime means until the row's first beat takes them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else if (dist_valid_r) begin
      ready_r <= 1'b1;
    end else if (i_take) begin
      ready_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dist_valid_r) begin
      prime_mean_r <= dist_mean_r;
      prime_dev_r  <= COLSUM_W'(dist_total >> 2);
    end
  end

  assign o_ready = ready_r;
  assign o_mean  = prime_mean_r;
  assign o_dev   = prime_dev_r;

`ifndef SYNTHESIS
  // A new prime block must never land on one not yet taken
  a_prime_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dist_valid_r |-> !ready_r || i_take)
  else $error("apv_detect_prime prime block overrun");

  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> ready_r)
  else $error("apv_detect_prime take without prime");

  // The prime mean is the smallest beat mean of the block, and no beat before it ties
  a_darkest_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      min_valid_r |-> (min_mean_r <= beat_mean_r[0]) && (min_mean_r <= beat_mean_r[1])
                   && (min_mean_r <= beat_mean_r[2]) && (min_mean_r <= beat_mean_r[3])
                   && (min_mean_r == beat_mean_r[min_index_r])
                   && ((min_index_r == '0) || (beat_mean_r[0] > min_mean_r))
                   && ((min_index_r <= 2'd1) || (beat_mean_r[1] > min_mean_r))
                   && ((min_index_r <= 2'd2) || (beat_mean_r[2] > min_mean_r)))
  else $error("apv_detect_prime prime mean is not the first darkest beat");

  // The block stays in place until its deviations are taken
  a_block_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      means_valid_r || min_valid_r |-> !in_block)
  else $error("apv_detect_prime prime block overwritten before its deviations");
`endif

endmodule
