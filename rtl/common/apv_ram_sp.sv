// Single-port RAM wrapper

module apv_ram_sp
  import apv_ram_pkg::*;
#(
    parameter int unsigned DEPTH             = 1024,
    parameter int unsigned WIDTH             = 32,
    parameter int unsigned ADDR_W            = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter bit          REGISTERED_INPUTS = 1'b0,
    parameter ram_shape_e  SHAPE             = RAM_SHAPE_AUTO
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef APV_SRAM_MACROS
  localparam bit MACRO_BUILD = 1'b1;
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif
  localparam bit MACROS = MACRO_BUILD && (DEPTH * WIDTH > RAM_FLOP_MAX_BITS);

  logic             read_valid;
  logic [WIDTH-1:0] read_data;

  if (SHAPE != RAM_SHAPE_AUTO && RAM_SHAPE_TWO_PORT[SHAPE]) begin : g_bad_shape
    $error("apv_ram_sp cannot take a register file shape");
  end

  if (MACROS) begin : g_macro
`ifdef APV_SRAM_MACROS
    localparam ram_tiling_t TILING = ram_tiling(DEPTH, WIDTH, 1'b0, SHAPE);
    localparam int unsigned MAIN_WIDTH = RAM_SHAPE_WIDTH[TILING.main_shape];

    for (genvar column = 0; column < TILING.columns; column++) begin : g_column
      localparam int unsigned INDEX = (column < TILING.main_columns) ?
          TILING.main_shape : TILING.rest_shape;
      localparam int unsigned MACRO_WIDTH = RAM_SHAPE_WIDTH[INDEX];
      localparam int unsigned MACRO_ADDR_W = $clog2(RAM_SHAPE_DEPTH[INDEX]);
      localparam int unsigned ROWS = ram_rows(DEPTH, INDEX);
      localparam int unsigned LSB = column * MAIN_WIDTH;
      localparam int unsigned SLICE_W = (WIDTH - LSB < MACRO_WIDTH) ? WIDTH - LSB : MACRO_WIDTH;
      localparam int unsigned WIDE_W = ADDR_W + MACRO_ADDR_W;

      logic [      WIDE_W-1:0] wide_addr;
      logic [        ROWS-1:0] select;
      logic [        ROWS-1:0] pin_ce;
      logic                    pin_we;
      logic [MACRO_ADDR_W-1:0] pin_addr;
      logic [ MACRO_WIDTH-1:0] pin_wdata;
      logic [        ROWS-1:0] read_row_r;
      logic [ MACRO_WIDTH-1:0] macro_rdata  [ROWS];
      logic [ MACRO_WIDTH-1:0] column_rdata;

      // Decode the macro row of the request
      assign wide_addr = WIDE_W'(i_addr);

      always_comb begin
        for (int row = 0; row < ROWS; row++) begin
          select[row] = i_en && ((wide_addr >> MACRO_ADDR_W) == WIDE_W'(row));
        end
      end

      // Drive the pins of this column from its own flops. Synthesis keeps the copies apart, so
      // that every flop drives the macros of one column only.
      if (REGISTERED_INPUTS) begin : g_pins
        (* keep *)logic [        ROWS-1:0] ce_r;
        (* keep *)logic                    we_r;
        (* keep *)logic [MACRO_ADDR_W-1:0] addr_r;
        (* keep *)logic [ MACRO_WIDTH-1:0] wdata_r;

        always_ff @(posedge i_clk) begin
          ce_r    <= select;
          we_r    <= i_we;
          addr_r  <= wide_addr[MACRO_ADDR_W-1:0];
          wdata_r <= MACRO_WIDTH'(i_wdata[LSB+:SLICE_W]);
        end

        assign pin_ce    = ce_r;
        assign pin_we    = we_r;
        assign pin_addr  = addr_r;
        assign pin_wdata = wdata_r;
      end else begin : g_pins
        assign pin_ce    = select;
        assign pin_we    = i_we;
        assign pin_addr  = wide_addr[MACRO_ADDR_W-1:0];
        assign pin_wdata = MACRO_WIDTH'(i_wdata[LSB+:SLICE_W]);
      end

      // Remember which row was read
      always_ff @(posedge i_clk) begin
        read_row_r <= pin_ce & {ROWS{!pin_we}};
      end

      // Select the row read
      always_comb begin
        column_rdata = '0;
        for (int row = 0; row < ROWS; row++) begin
          column_rdata |= macro_rdata[row] & {MACRO_WIDTH{read_row_r[row]}};
        end
      end

      assign read_data[LSB+:SLICE_W] = column_rdata[SLICE_W-1:0];
      if (column == 0) begin : g_valid
        assign read_valid = |read_row_r;
      end

      for (genvar row = 0; row < ROWS; row++) begin : g_row
        case (INDEX)
          0: begin : g_shape
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (pin_ce[row]),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (pin_wdata),
                .rd_out (macro_rdata[row])
            );
          end
          1: begin : g_shape
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (pin_ce[row]),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (pin_wdata),
                .rd_out (macro_rdata[row])
            );
          end
          2: begin : g_shape
            fakeram7_64x256 u_macro (
                .clk    (i_clk),
                .ce_in  (pin_ce[row]),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (pin_wdata),
                .rd_out (macro_rdata[row])
            );
          end
          3: begin : g_shape
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (pin_ce[row]),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (pin_wdata),
                .rd_out (macro_rdata[row])
            );
          end
          4: begin : g_shape
            fakeram7_256x34 u_macro (
                .clk    (i_clk),
                .ce_in  (pin_ce[row]),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (pin_wdata),
                .rd_out (macro_rdata[row])
            );
          end
          5: begin : g_shape
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (pin_ce[row]),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (pin_wdata),
                .rd_out (macro_rdata[row])
            );
          end
          6: begin : g_shape
            fakeram7_64x21 u_macro (
                .clk    (i_clk),
                .ce_in  (pin_ce[row]),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (pin_wdata),
                .rd_out (macro_rdata[row])
            );
          end
          7: begin : g_shape
            fakeram7_64x25 u_macro (
                .clk    (i_clk),
                .ce_in  (pin_ce[row]),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (pin_wdata),
                .rd_out (macro_rdata[row])
            );
          end
          8: begin : g_shape
            fakeram7_64x28 u_macro (
                .clk    (i_clk),
                .ce_in  (pin_ce[row]),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (pin_wdata),
                .rd_out (macro_rdata[row])
            );
          end
          9: begin : g_shape
            fakeram_256x128 u_macro (
                .clk    (i_clk),
                .ce_in  (pin_ce[row]),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (pin_wdata),
                .rd_out (macro_rdata[row])
            );
          end
          10: begin : g_shape
            fakeram_256x64 u_macro (
                .clk    (i_clk),
                .ce_in  (pin_ce[row]),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (pin_wdata),
                .rd_out (macro_rdata[row])
            );
          end
          11: begin : g_shape
            fakeram_32x46 u_macro (
                .clk    (i_clk),
                .ce_in  (pin_ce[row]),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (pin_wdata),
                .rd_out (macro_rdata[row])
            );
          end
          12: begin : g_shape
            fakeram_512x8 u_macro (
                .clk    (i_clk),
                .ce_in  (pin_ce[row]),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (pin_wdata),
                .rd_out (macro_rdata[row])
            );
          end
          13: begin : g_shape
            fakeram_64x20 u_macro (
                .clk    (i_clk),
                .ce_in  (pin_ce[row]),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (pin_wdata),
                .rd_out (macro_rdata[row])
            );
          end
          14: begin : g_shape
            fakeram_64x22 u_macro (
                .clk    (i_clk),
                .ce_in  (pin_ce[row]),
                .we_in  (pin_we),
                .addr_in(pin_addr),
                .wd_in  (pin_wdata),
                .rd_out (macro_rdata[row])
            );
          end
        endcase
      end
    end
`endif
  end else begin : g_array
    logic              request_en;
    logic              request_we;
    logic [ADDR_W-1:0] request_addr;
    logic [ WIDTH-1:0] request_wdata;
    logic              read_r;
    logic [ WIDTH-1:0] mem           [DEPTH];

    // Register the request when asked to
    if (REGISTERED_INPUTS) begin : g_request
      always_ff @(posedge i_clk) begin
        request_en    <= i_en;
        request_we    <= i_we;
        request_addr  <= i_addr;
        request_wdata <= i_wdata;
      end
    end else begin : g_request
      assign request_en    = i_en;
      assign request_we    = i_we;
      assign request_addr  = i_addr;
      assign request_wdata = i_wdata;
    end

    // Read or write one word per cycle, read data one cycle later
    always_ff @(posedge i_clk) begin
      if (request_en) begin
        if (request_we) begin
          mem[request_addr] <= request_wdata;
        end else begin
          read_data <= mem[request_addr];
        end
      end
      read_r <= request_en && !request_we;
    end

    assign read_valid = read_r;
  end

`ifdef FORMAL
  (* anyseq *) logic [WIDTH-1:0] noise;

  // Let the solver choose the read data outside the one valid cycle
  assign o_rdata = read_valid ? read_data : noise;
`elsif SYNTHESIS
  assign o_rdata = read_data;
`else
  logic [WIDTH-1:0] noise_r;

  // Return random data outside the one valid cycle, so that no unit relies on a held word
  always_ff @(posedge i_clk) begin
    noise_r <= WIDTH'(ram_noise(WIDTH));
  end

  assign o_rdata = read_valid ? read_data : noise_r;
`endif

`ifndef SYNTHESIS
  // Check addresses only where the depth leaves unused codes
  if (DEPTH != (1 << ADDR_W)) begin : g_range_check
    a_addr_range :
    assert property (@(posedge i_clk) !i_en || ({1'b0, i_addr} < (ADDR_W + 1)'(DEPTH)))
    else $error("apv_ram_sp address out of range");
  end
`endif

endmodule
