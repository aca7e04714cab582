// One-port SRAM macro model

module apv_sram_1p_model #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write without a mask, read one cycle later, random output otherwise
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= WIDTH'(apv_sram_model_pkg::random_word(WIDTH));
    end
  end

  // Check the address of every access
  always @(posedge clk) begin
    if (ce_in) begin
      a_addr_range :
      assert ({1'b0, addr_in} < (ADDR_W + 1)'(DEPTH))
      else $error("%m address out of range");
    end
  end

  // Check that the random word covers the macro width
  initial begin
    a_width :
    assert (WIDTH <= apv_sram_model_pkg::MAX_WIDTH)
    else $error("%m width %0d over the random word", WIDTH);
  end

endmodule
