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

  // Build a random word
  localparam int unsigned CHUNKS = (WIDTH + 31) / 32;

  function automatic logic [WIDTH-1:0] noise();
    logic [CHUNKS*32-1:0] word;
    for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) begin
      word[chunk*32+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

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
      rdata_out <= noise();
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

endmodule
