// Shared radix-4 divider of the fitter

module apv_fit_div
  import apv_pkg::*;
#(
    parameter int unsigned OPERAND_W = 16,
    parameter int unsigned RESULT_W  = 6
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_start,
    output logic                        o_ready,
    input  logic signed [OPERAND_W-1:0] i_num,
    input  logic signed [OPERAND_W-1:0] i_den,
    output logic                        o_done,
    output logic signed [ RESULT_W-1:0] o_result
);

  // Two guard bits below 1/32 pixel and one integer bit give an 8-bit quotient
  localparam int unsigned GUARD_W = 2;
  localparam int unsigned SHIFT = FRAC_W + GUARD_W;
  localparam int unsigned QUOT_W = SHIFT + 1;
  localparam int unsigned STEPS = QUOT_W / 2;
  localparam int unsigned STEP_CNT_W = $clog2(STEPS);
  localparam int unsigned REM_W = OPERAND_W + 2;
  localparam int unsigned ROUNDED_W = QUOT_W - 1;
  localparam logic [RESULT_W-2:0] LIMIT = (RESULT_W - 1)'(1 << (FRAC_W - 1));
  localparam logic signed [RESULT_W-1:0] RESULT_MAX = RESULT_W'(1 << (FRAC_W - 1));

  logic        [ OPERAND_W-1:0] num_mag;
  logic        [ OPERAND_W-1:0] den_mag;
  logic                         num_neg;
  logic                         den_neg;

  logic                         busy_r;
  logic        [STEP_CNT_W-1:0] step_r;
  logic                         finish_r;
  logic                         done_r;
  logic        [ OPERAND_W-1:0] rem_r;
  logic        [    QUOT_W-1:0] low_r;
  logic        [    QUOT_W-1:0] quot_r;
  logic        [     REM_W-1:0] den1_r;
  logic        [     REM_W-1:0] den2_r;
  logic        [     REM_W-1:0] den3_r;
  logic                         negative_r;
  logic                         zero_r;
  logic signed [  RESULT_W-1:0] result_r;

  logic        [     REM_W-1:0] rem_shifted;
  logic        [           1:0] digit;
  logic        [ OPERAND_W-1:0] rem_next;
  logic        [ ROUNDED_W-1:0] rounded;
  logic        [  RESULT_W-2:0] magnitude;
  logic signed [  RESULT_W-1:0] result_nxt;

  assign num_neg = i_num[OPERAND_W-1];
  assign den_neg = i_den[OPERAND_W-1];
  assign num_mag = num_neg ? OPERAND_W'(-i_num) : OPERAND_W'(i_num);
  assign den_mag = den_neg ? OPERAND_W'(-i_den) : OPERAND_W'(i_den);
  assign o_ready = !busy_r;

  // Pick the next quotient digit
  always_comb begin
    rem_shifted = {rem_r, low_r[QUOT_W-1-:2]};
    if (rem_shifted >= den3_r) begin
      digit    = 2'd3;
      rem_next = OPERAND_W'(rem_shifted - den3_r);
    end else if (rem_shifted >= den2_r) begin
      digit    = 2'd2;
      rem_next = OPERAND_W'(rem_shifted - den2_r);
    end else if (rem_shifted >= den1_r) begin
      digit    = 2'd1;
      rem_next = OPERAND_W'(rem_shifted - den1_r);
    end else begin
      digit    = 2'd0;
      rem_next = OPERAND_W'(rem_shifted);
    end
  end

  // Round to 1/32, clamp and sign. A quotient that does not fit in QUOT_W bits (|N| / 2 >= |Q|)
  // needs no flag because its first digit is already 3, which rounds to 48 and clamps to 16.
  always_comb begin
    rounded   = ROUNDED_W'(((QUOT_W + 1)'(quot_r) + (QUOT_W + 1)'(2)) >> GUARD_W);
    magnitude = (rounded > ROUNDED_W'(LIMIT)) ? LIMIT : (RESULT_W - 1)'(rounded);
    if (zero_r) begin
      result_nxt = '0;
    end else if (negative_r) begin
      result_nxt = -RESULT_W'(magnitude);
    end else begin
      result_nxt = RESULT_W'(magnitude);
    end
  end

  // Sequence load, steps and rounding
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= 1'b0;
      step_r   <= '0;
      finish_r <= 1'b0;
      done_r   <= 1'b0;
    end else begin
      finish_r <= busy_r && (step_r == STEP_CNT_W'(STEPS - 1));
      done_r   <= finish_r;
      if (i_start && !busy_r) begin
        busy_r <= 1'b1;
        step_r <= '0;
      end else if (busy_r) begin
        step_r <= step_r + 1'b1;
        if (step_r == STEP_CNT_W'(STEPS - 1)) begin
          busy_r <= 1'b0;
        end
      end
    end
  end

  // Load operands or step the remainder
  always_ff @(posedge i_clk) begin
    if (i_start && !busy_r) begin
      rem_r      <= num_mag >> (QUOT_W - SHIFT);
      low_r      <= QUOT_W'(num_mag) << SHIFT;
      quot_r     <= '0;
      den1_r     <= REM_W'(den_mag);
      den2_r     <= REM_W'(den_mag) << 1;
      den3_r     <= REM_W'(den_mag) + (REM_W'(den_mag) << 1);
      negative_r <= num_neg ^ den_neg;
      zero_r     <= (den_mag == '0);
    end else if (busy_r) begin
      rem_r  <= rem_next;
      low_r  <= low_r << 2;
      quot_r <= {quot_r[QUOT_W-3:0], digit};
    end
  end

  // Hold the rounded result
  always_ff @(posedge i_clk) begin
    if (finish_r) begin
      result_r <= result_nxt;
    end
  end

  assign o_done   = done_r;
  assign o_result = result_r;

`ifndef SYNTHESIS
  a_start_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_ready)
  else $error("apv_fit_div start while busy");

  a_result_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   done_r |-> (result_r <= RESULT_MAX) && (result_r >= -RESULT_MAX))
  else $error("apv_fit_div result out of range");
`endif

endmodule
