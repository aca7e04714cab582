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

  // Build a random word
  localparam int unsigned CHUNKS = (WIDTH + 31) / 32;

  function automatic logic [WIDTH-1:0] noise();
    logic [CHUNKS*32-1:0] word;
    for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) begin
      word[chunk*32+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

  // Write without a mask, read one cycle later, random output otherwise
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= noise();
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

endmodule
