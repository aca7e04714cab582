// Single-port RAM wrapper

module apv_ram_sp #(
    parameter int unsigned DEPTH  = 1024,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef APV_SRAM_MACROS
  // Arrays above 4,096 bits go to macros, smaller ones stay flops
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit MACROS = (DEPTH * WIDTH > FLOP_MAX_BITS);

  // One-port macro shapes of the PDK
  localparam int unsigned SHAPES = 15;
  // verilog_format: off
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{
      2048, 256,  64, 256, 256, 128, 64, 64, 64, 256, 256, 32, 512, 64, 64};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{
        39, 256, 256,  32,  34,  64, 21, 25, 28, 128,  64, 46,   8, 20, 22};
  // verilog_format: on

  // Count 1,024 bits extra per macro for its halo and pins, so that a tiling of many small
  // macros loses to one that wastes a few bits.
  localparam int unsigned MACRO_OVERHEAD_BITS = 1024;

  // Cost one column of macros
  function automatic int unsigned column_cost(int unsigned macro_depth, int unsigned macro_width);
    int unsigned rows;
    rows = (DEPTH + macro_depth - 1) / macro_depth;
    return rows * (macro_depth * macro_width + MACRO_OVERHEAD_BITS);
  endfunction

  // Pick full columns of one shape, closed by at most one column of another
  function automatic int unsigned pick_tiling();
    int unsigned best_cost;
    int unsigned best;
    best_cost = '1;
    best = 0;
    for (int unsigned main = 0; main < SHAPES; main++) begin
      for (int unsigned rest = 0; rest <= SHAPES; rest++) begin
        int unsigned full;
        int unsigned left;
        int unsigned cost;
        if (rest == SHAPES) begin
          full = (WIDTH + SHAPE_WIDTH[main] - 1) / SHAPE_WIDTH[main];
          cost = full * column_cost(SHAPE_DEPTH[main], SHAPE_WIDTH[main]);
        end else begin
          full = WIDTH / SHAPE_WIDTH[main];
          left = WIDTH - full * SHAPE_WIDTH[main];
          if (full == 0 || left == 0 || SHAPE_WIDTH[rest] < left) begin
            continue;
          end
          cost = full * column_cost(SHAPE_DEPTH[main], SHAPE_WIDTH[main]) +
              column_cost(SHAPE_DEPTH[rest], SHAPE_WIDTH[rest]);
        end
        if (cost < best_cost) begin
          best_cost = cost;
          best = main * (SHAPES + 1) + rest;
        end
      end
    end
    return best;
  endfunction
`else
  localparam bit MACROS = 1'b0;
`endif

  if (MACROS) begin : g_macro
`ifdef APV_SRAM_MACROS
    localparam int unsigned TILING = pick_tiling();
    localparam int unsigned MAIN_SHAPE = TILING / (SHAPES + 1);
    localparam int unsigned REST_SHAPE = TILING % (SHAPES + 1);
    localparam int unsigned MAIN_WIDTH = SHAPE_WIDTH[MAIN_SHAPE];
    localparam int unsigned MAIN_COLUMNS = (REST_SHAPE == SHAPES) ?
        (WIDTH + MAIN_WIDTH - 1) / MAIN_WIDTH : WIDTH / MAIN_WIDTH;
    localparam int unsigned COLUMNS = MAIN_COLUMNS + ((REST_SHAPE == SHAPES) ? 0 : 1);

    logic             read_r;
    logic [WIDTH-1:0] read_data;
    logic [WIDTH-1:0] hold_r;

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      localparam int unsigned SHAPE = (column < MAIN_COLUMNS) ? MAIN_SHAPE : REST_SHAPE;
      localparam int unsigned MACRO_DEPTH = SHAPE_DEPTH[SHAPE];
      localparam int unsigned MACRO_WIDTH = SHAPE_WIDTH[SHAPE];
      localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam int unsigned LSB = column * MAIN_WIDTH;
      localparam int unsigned SLICE_W = (WIDTH - LSB < MACRO_WIDTH) ? WIDTH - LSB : MACRO_WIDTH;
      localparam int unsigned WIDE_W = ADDR_W + MACRO_ADDR_W;

      logic [      WIDE_W-1:0] wide_addr;
      logic [MACRO_ADDR_W-1:0] macro_addr;
      logic [       ROW_W-1:0] row;
      logic [       ROW_W-1:0] row_r;
      logic [ MACRO_WIDTH-1:0] macro_wdata;
      logic [ MACRO_WIDTH-1:0] macro_rdata [ROWS];

      // Split the address into macro row and word
      assign wide_addr = WIDE_W'(i_addr);
      assign macro_addr = wide_addr[MACRO_ADDR_W-1:0];
      assign row = ROW_W'(wide_addr >> MACRO_ADDR_W);
      assign macro_wdata = MACRO_WIDTH'(i_wdata[LSB+:SLICE_W]);

      // Remember which row was read
      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          row_r <= row;
        end
      end

      assign read_data[LSB+:SLICE_W] = macro_rdata[row_r][SLICE_W-1:0];

      for (genvar index = 0; index < ROWS; index++) begin : g_row
        logic select;

        assign select = i_en && (row == ROW_W'(index));

        case (SHAPE)
          0: begin : g_shape
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata[index])
            );
          end
          1: begin : g_shape
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata[index])
            );
          end
          2: begin : g_shape
            fakeram7_64x256 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata[index])
            );
          end
          3: begin : g_shape
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata[index])
            );
          end
          4: begin : g_shape
            fakeram7_256x34 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata[index])
            );
          end
          5: begin : g_shape
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata[index])
            );
          end
          6: begin : g_shape
            fakeram7_64x21 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata[index])
            );
          end
          7: begin : g_shape
            fakeram7_64x25 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata[index])
            );
          end
          8: begin : g_shape
            fakeram7_64x28 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata[index])
            );
          end
          9: begin : g_shape
            fakeram_256x128 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata[index])
            );
          end
          10: begin : g_shape
            fakeram_256x64 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata[index])
            );
          end
          11: begin : g_shape
            fakeram_32x46 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata[index])
            );
          end
          12: begin : g_shape
            fakeram_512x8 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata[index])
            );
          end
          13: begin : g_shape
            fakeram_64x20 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata[index])
            );
          end
          14: begin : g_shape
            fakeram_64x22 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata[index])
            );
          end
        endcase
      end
    end

    // The macro output is undefined after a write or an idle cycle, so the last word read is
    // held in flops, as the array model holds it.
    always_ff @(posedge i_clk) begin
      read_r <= i_en && !i_we;
      hold_r <= o_rdata;
    end

    assign o_rdata = read_r ? read_data : hold_r;
`endif
  end else begin : g_array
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
