// Single-port RAM wrapper

module apv_ram_sp #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Read or write one word per cycle, read data one cycle later
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem[i_addr] <= i_wdata;
      end else begin
        o_rdata <= mem[i_addr];
      end
    end
  end

`ifndef SYNTHESIS
  // Check addresses only where the depth leaves unused codes
  if (DEPTH != (1 << ADDR_W)) begin : g_range_check
    a_addr_range :
    assert property (@(posedge i_clk) i_en |-> ({1'b0, i_addr} < (ADDR_W + 1)'(DEPTH)))
    else $error("apv_ram_sp address out of range");
  end
`endif

endmodule
