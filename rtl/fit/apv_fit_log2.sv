// Fitter log2 pipeline

module apv_fit_log2
  import apv_pkg::*;
#(
    parameter int unsigned TAG_W = 3,
    parameter int unsigned LOG_W = 12
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  logic [TAG_W-1:0] i_tag,
    input  logic [PIX_W-1:0] i_value,
    output logic             o_valid,
    output logic [TAG_W-1:0] o_tag,
    output logic [LOG_W-1:0] o_log
);

  localparam int unsigned EXP_W = 4;
  localparam int unsigned FRAC_IN_W = 4;
  localparam int unsigned BASE_W = 9;
  localparam int unsigned STEP_W = 4;
  localparam int unsigned PRODUCT_W = STEP_W + FRAC_IN_W;

  // Stage 1: leading one, normalize, table
  logic [    PIX_W-1:0] value_clamped;
  logic [    EXP_W-1:0] exponent;
  logic [    PIX_W-2:0] normalized;
  logic [          4:0] table_index;
  logic [   BASE_W-1:0] table_base;
  logic [   STEP_W-1:0] table_step;

  logic                 s1_valid_r;
  logic [    TAG_W-1:0] s1_tag_r;
  logic [    EXP_W-1:0] s1_exponent_r;
  logic [   BASE_W-1:0] s1_base_r;
  logic [   STEP_W-1:0] s1_step_r;
  logic [FRAC_IN_W-1:0] s1_frac_r;

  // Stage 2: interpolation product
  logic                 s2_valid_r;
  logic [    TAG_W-1:0] s2_tag_r;
  logic [    EXP_W-1:0] s2_exponent_r;
  logic [   BASE_W-1:0] s2_base_r;
  logic [PRODUCT_W-1:0] s2_product_r;

  // Stage 3: sum
  logic                 s3_valid_r;
  logic [    TAG_W-1:0] s3_tag_r;
  logic [    LOG_W-1:0] s3_log_r;
  logic [    LOG_W-1:0] log_sum;

  // Clamp to 1 and find the leading one
  always_comb begin
    value_clamped = (i_value == '0) ? PIX_W'(1) : i_value;
    exponent = '0;
    for (int i = 0; i < PIX_W; i++) begin
      if (value_clamped[i]) begin
        exponent = EXP_W'(i);
      end
    end
    normalized  = (PIX_W - 1)'(value_clamped << (EXP_W'(PIX_W - 1) - exponent));
    table_index = normalized[PIX_W-2-:5];
  end

  apv_fit_log2_table u_table (
      .i_index(table_index),
      .o_base (table_base),
      .o_step (table_step)
  );

  // Advance valid and tag
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
    end
  end

  assign log_sum = LOG_W'({s2_exponent_r, 8'd0}) + LOG_W'(s2_base_r)
                 + ((LOG_W'(s2_product_r) + LOG_W'(8)) >> 4);

  // Carry the datapath
  always_ff @(posedge i_clk) begin
    s1_tag_r      <= i_tag;
    s1_exponent_r <= exponent;
    s1_base_r     <= table_base;
    s1_step_r     <= table_step;
    s1_frac_r     <= normalized[FRAC_IN_W-1:0];

    s2_tag_r      <= s1_tag_r;
    s2_exponent_r <= s1_exponent_r;
    s2_base_r     <= s1_base_r;
    s2_product_r  <= s1_step_r * s1_frac_r;

    s3_tag_r      <= s2_tag_r;
    s3_log_r      <= log_sum;
  end

  assign o_valid = s3_valid_r;
  assign o_tag   = s3_tag_r;
  assign o_log   = s3_log_r;

`ifndef SYNTHESIS
  a_log_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> s3_log_r <= LOG_W'(2560))
  else $error("apv_fit_log2 result above 256 * 10");
`endif

endmodule
