// Two-port RAM wrapper, one read and one write port

module apv_ram_1r1w #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Return the old word when both ports meet on one address
  always_ff @(posedge i_clk) begin
    if (i_re) begin
      o_rdata <= mem[i_raddr];
    end
    if (i_we) begin
      mem[i_waddr] <= i_wdata;
    end
  end

`ifndef SYNTHESIS
  // Check addresses only where the depth leaves unused codes
  if (DEPTH != (1 << ADDR_W)) begin : g_range_check
    a_raddr_range :
    assert property (@(posedge i_clk) i_re |-> ({1'b0, i_raddr} < (ADDR_W + 1)'(DEPTH)))
    else $error("apv_ram_1r1w read address out of range");
    a_waddr_range :
    assert property (@(posedge i_clk) i_we |-> ({1'b0, i_waddr} < (ADDR_W + 1)'(DEPTH)))
    else $error("apv_ram_1r1w write address out of range");
  end
`endif

endmodule
