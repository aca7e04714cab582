// Register file macro model, one read and one write port

module apv_sram_1r1w_model #(
    parameter int unsigned DEPTH  = 128,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write the masked bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read one cycle later. A read of the word written at the same edge is undefined, and so is
  // the output after a cycle without a read.
  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && (waddr_in == raddr_in))) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= WIDTH'(apv_sram_model_pkg::random_word(WIDTH));
    end
  end

  // Check the address of every access
  always @(posedge rclk) begin
    if (ren_in) begin
      a_raddr_range :
      assert ({1'b0, raddr_in} < (ADDR_W + 1)'(DEPTH))
      else $error("%m read address out of range");
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      a_waddr_range :
      assert ({1'b0, waddr_in} < (ADDR_W + 1)'(DEPTH))
      else $error("%m write address out of range");
    end
  end

  // Check that the random word covers the macro width
  initial begin
    a_width :
    assert (WIDTH <= apv_sram_model_pkg::MAX_WIDTH)
    else $error("%m width %0d over the random word", WIDTH);
  end

endmodule
