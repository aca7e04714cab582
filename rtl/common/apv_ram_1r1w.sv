// Two-port RAM wrapper, one read and one write port

module apv_ram_1r1w #(
    parameter int unsigned DEPTH  = 1024,
    parameter int unsigned WIDTH  = 32,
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

`ifdef APV_SRAM_MACROS
  // Arrays above 4,096 bits go to macros, smaller ones stay flops
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit MACROS = (DEPTH * WIDTH > FLOP_MAX_BITS);

  // Register file macro shapes of the PDK
  localparam int unsigned SHAPES = 3;
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{128, 64, 32};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{64, 64, 46};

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

      logic [WIDE_W-1:0] wide_raddr;
      logic [WIDE_W-1:0] wide_waddr;
      logic [MACRO_ADDR_W-1:0] macro_raddr;
      logic [MACRO_ADDR_W-1:0] macro_waddr;
      logic [ROW_W-1:0] read_row;
      logic [ROW_W-1:0] write_row;
      logic [ROW_W-1:0] read_row_r;
      logic [MACRO_WIDTH-1:0] macro_wdata;
      logic [MACRO_WIDTH-1:0] macro_rdata[ROWS];

      // Split both addresses into macro row and word
      assign wide_raddr = WIDE_W'(i_raddr);
      assign wide_waddr = WIDE_W'(i_waddr);
      assign macro_raddr = wide_raddr[MACRO_ADDR_W-1:0];
      assign macro_waddr = wide_waddr[MACRO_ADDR_W-1:0];
      assign read_row = ROW_W'(wide_raddr >> MACRO_ADDR_W);
      assign write_row = ROW_W'(wide_waddr >> MACRO_ADDR_W);
      assign macro_wdata = MACRO_WIDTH'(i_wdata[LSB+:SLICE_W]);

      // Remember which row was read
      always_ff @(posedge i_clk) begin
        if (i_re) begin
          read_row_r <= read_row;
        end
      end

      assign read_data[LSB+:SLICE_W] = macro_rdata[read_row_r][SLICE_W-1:0];

      // Both ports can meet on one word. The macro is taken to return the old word then, as the
      // array model does.
      for (genvar index = 0; index < ROWS; index++) begin : g_row
        logic read_select;
        logic write_select;

        assign read_select  = i_re && (read_row == ROW_W'(index));
        assign write_select = i_we && (write_row == ROW_W'(index));

        case (SHAPE)
          0: begin : g_shape
            fakeregfile_128x64 u_macro (
                .rclk     (i_clk),
                .ren_in   (read_select),
                .raddr_in (macro_raddr),
                .rdata_out(macro_rdata[index]),
                .wclk     (i_clk),
                .wen_in   (write_select),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata),
                .wmask_in ('1)
            );
          end
          1: begin : g_shape
            fakeregfile_64x64 u_macro (
                .rclk     (i_clk),
                .ren_in   (read_select),
                .raddr_in (macro_raddr),
                .rdata_out(macro_rdata[index]),
                .wclk     (i_clk),
                .wen_in   (write_select),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata),
                .wmask_in ('1)
            );
          end
          2: begin : g_shape
            fakeregfile_32x46 u_macro (
                .rclk     (i_clk),
                .ren_in   (read_select),
                .raddr_in (macro_raddr),
                .rdata_out(macro_rdata[index]),
                .wclk     (i_clk),
                .wen_in   (write_select),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end

    // The macro output is undefined after a cycle without a read, so the last word read is held
    // in flops, as the array model holds it.
    always_ff @(posedge i_clk) begin
      read_r <= i_re;
      hold_r <= o_rdata;
    end

    assign o_rdata = read_r ? read_data : hold_r;
`endif
  end else begin : g_array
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
