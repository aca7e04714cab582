// Detection prime block

module apv_detect_prime
  import apv_pkg::*;
  import apv_detect_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Beats as they enter detection
    input logic                            i_valid,
    input logic                            i_row_first,
    input logic [BEAT_W-1:0]               i_beat,
    input logic [ LANES-1:0][COLSUM_W-1:0] i_colsum,
    input logic                            i_ref16,

    // Prime means of the oldest row not yet taken
    output logic                o_ready,
    output logic [COLSUM_W-1:0] o_mean,
    output logic [COLSUM_W-1:0] o_dev,
    input  logic                i_take
);

  localparam int unsigned PRIME_CELLS = 16;
  localparam int unsigned PRIME_BEATS = PRIME_CELLS / LANES;
  localparam int unsigned GROUP_W = COLSUM_W + 2;

  logic [PRIME_BEATS-1:0][LANES-1:0][COLSUM_W-1:0] cells_r;
  logic [SUM_W-1:0] acc_r;
  logic [SUM_W-1:0] acc_nxt;
  logic [SUM_W-1:0] beat_sum;
  logic in_block;
  logic block_end;

  logic mean_valid_r;
  logic mean_ref16_r;
  logic [COLSUM_W-1:0] mean_r;
  logic dist_valid_r;
  logic dist_ref16_r;
  logic [PRIME_CELLS-1:0][COLSUM_W-1:0] dist_r;
  logic group_valid_r;
  logic group_ref16_r;
  logic [LANES-1:0][GROUP_W-1:0] group_r;
  logic [SUM_W-1:0] group_total;
  logic ready_r;
  logic [COLSUM_W-1:0] prime_mean_r;
  logic [COLSUM_W-1:0] prime_dev_r;
  logic [COLSUM_W-1:0] group_mean_r;

  // Sum the four cells of an incoming beat
  always_comb begin
    beat_sum = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      beat_sum = beat_sum + SUM_W'(i_colsum[lane]);
    end
  end

  assign in_block  = i_valid && (i_beat < BEAT_W'(i_ref16 ? 4 : 2));
  assign block_end = i_valid && (i_beat == BEAT_W'(i_ref16 ? 3 : 1));
  assign acc_nxt   = (i_row_first ? '0 : acc_r) + beat_sum;

  // Collect the prime block cells
  always_ff @(posedge i_clk) begin
    if (in_block) begin
      acc_r <= acc_nxt;
      cells_r[i_beat[1:0]] <= i_colsum;
    end
  end

  // Take the block mean once the block is complete
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mean_valid_r <= 1'b0;
    end else begin
      mean_valid_r <= block_end;
    end
  end

  always_ff @(posedge i_clk) begin
    mean_ref16_r <= i_ref16;
    mean_r       <= window_mean(acc_nxt, i_ref16);
  end

  // Take absolute deviations from the block mean
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dist_valid_r <= 1'b0;
    end else begin
      dist_valid_r <= mean_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    dist_ref16_r <= mean_ref16_r;
    for (int position = 0; position < PRIME_CELLS; position++) begin
      if (position >= 8 && !mean_ref16_r) begin
        dist_r[position] <= '0;
      end else if (cells_r[position/LANES][position%LANES] > mean_r) begin
        dist_r[position] <= cells_r[position/LANES][position%LANES] - mean_r;
      end else begin
        dist_r[position] <= mean_r - cells_r[position/LANES][position%LANES];
      end
    end
  end

  // Hold the block mean for the stage that publishes it, two cycles on
  always_ff @(posedge i_clk) begin
    if (mean_valid_r) begin
      group_mean_r <= mean_r;
    end
  end

  // Add deviations in groups of four
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_valid_r <= 1'b0;
    end else begin
      group_valid_r <= dist_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    group_ref16_r <= dist_ref16_r;
    for (int quad = 0; quad < LANES; quad++) begin
      group_r[quad] <= GROUP_W'(dist_r[4*quad]) + GROUP_W'(dist_r[4*quad+1])
          + GROUP_W'(dist_r[4*quad+2]) + GROUP_W'(dist_r[4*quad+3]);
    end
  end

  always_comb begin
    group_total = '0;
    for (int quad = 0; quad < LANES; quad++) begin
      group_total = group_total + SUM_W'(group_r[quad]);
    end
  end

  // Hold the prime means until the row's first beat takes them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else if (group_valid_r) begin
      ready_r <= 1'b1;
    end else if (i_take) begin
      ready_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (group_valid_r) begin
      prime_mean_r <= group_mean_r;
      prime_dev_r  <= window_mean(group_total, group_ref16_r);
    end
  end

  assign o_ready = ready_r;
  assign o_mean  = prime_mean_r;
  assign o_dev   = prime_dev_r;

`ifndef SYNTHESIS
  // A new prime block must never land on one not yet taken
  a_prime_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_valid_r |-> !ready_r || i_take)
  else $error("apv_detect_prime prime block overrun");

  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> ready_r)
  else $error("apv_detect_prime take without prime");
`endif

endmodule
