// Two-port RAM wrapper, one read and one write port

module apv_ram_1r1w
  import apv_ram_pkg::*;
#(
    parameter int unsigned DEPTH             = 1024,
    parameter int unsigned WIDTH             = 32,
    parameter int unsigned ADDR_W            = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter bit          REGISTERED_INPUTS = 1'b0,
    parameter ram_shape_e  SHAPE             = RAM_SHAPE_AUTO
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
  localparam bit MACRO_BUILD = 1'b1;
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif
  localparam bit MACROS = MACRO_BUILD && (DEPTH * WIDTH > RAM_FLOP_MAX_BITS);

  logic             read_valid;
  logic [WIDTH-1:0] read_data;

  if (SHAPE != RAM_SHAPE_AUTO && !RAM_SHAPE_TWO_PORT[SHAPE]) begin : g_bad_shape
    $error("apv_ram_1r1w needs a register file shape");
  end

  if (MACROS) begin : g_macro
`ifdef APV_SRAM_MACROS
    localparam ram_tiling_t TILING = ram_tiling(DEPTH, WIDTH, 1'b1, SHAPE);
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

      logic [      WIDE_W-1:0] wide_raddr;
      logic [      WIDE_W-1:0] wide_waddr;
      logic [        ROWS-1:0] read_select;
      logic [        ROWS-1:0] write_select;
      logic [        ROWS-1:0] pin_re;
      logic [MACRO_ADDR_W-1:0] pin_raddr;
      logic [        ROWS-1:0] pin_we;
      logic [MACRO_ADDR_W-1:0] pin_waddr;
      logic [ MACRO_WIDTH-1:0] pin_wdata;
      logic [        ROWS-1:0] read_row_r;
      logic [ MACRO_WIDTH-1:0] macro_rdata  [ROWS];
      logic [ MACRO_WIDTH-1:0] column_rdata;

      // Decode the macro rows of both ports
      assign wide_raddr = WIDE_W'(i_raddr);
      assign wide_waddr = WIDE_W'(i_waddr);

      always_comb begin
        for (int row = 0; row < ROWS; row++) begin
          read_select[row]  = i_re && ((wide_raddr >> MACRO_ADDR_W) == WIDE_W'(row));
          write_select[row] = i_we && ((wide_waddr >> MACRO_ADDR_W) == WIDE_W'(row));
        end
      end

      // Drive the pins of this column from its own flops. Synthesis keeps the copies apart, so
      // that every flop drives the macros of one column only.
      if (REGISTERED_INPUTS) begin : g_pins
        (* keep *)logic [        ROWS-1:0] re_r;
        (* keep *)logic [MACRO_ADDR_W-1:0] raddr_r;
        (* keep *)logic [        ROWS-1:0] we_r;
        (* keep *)logic [MACRO_ADDR_W-1:0] waddr_r;
        (* keep *)logic [ MACRO_WIDTH-1:0] wdata_r;

        always_ff @(posedge i_clk) begin
          re_r    <= read_select;
          raddr_r <= wide_raddr[MACRO_ADDR_W-1:0];
          we_r    <= write_select;
          waddr_r <= wide_waddr[MACRO_ADDR_W-1:0];
          wdata_r <= MACRO_WIDTH'(i_wdata[LSB+:SLICE_W]);
        end

        assign pin_re    = re_r;
        assign pin_raddr = raddr_r;
        assign pin_we    = we_r;
        assign pin_waddr = waddr_r;
        assign pin_wdata = wdata_r;
      end else begin : g_pins
        assign pin_re    = read_select;
        assign pin_raddr = wide_raddr[MACRO_ADDR_W-1:0];
        assign pin_we    = write_select;
        assign pin_waddr = wide_waddr[MACRO_ADDR_W-1:0];
        assign pin_wdata = MACRO_WIDTH'(i_wdata[LSB+:SLICE_W]);
      end

      // Remember which row was read
      always_ff @(posedge i_clk) begin
        read_row_r <= pin_re;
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
          15: begin : g_shape
            fakeregfile_128x64 u_macro (
                .rclk     (i_clk),
                .ren_in   (pin_re[row]),
                .raddr_in (pin_raddr),
                .rdata_out(macro_rdata[row]),
                .wclk     (i_clk),
                .wen_in   (pin_we[row]),
                .waddr_in (pin_waddr),
                .wdata_in (pin_wdata),
                .wmask_in ('1)
            );
          end
          16: begin : g_shape
            fakeregfile_64x64 u_macro (
                .rclk     (i_clk),
                .ren_in   (pin_re[row]),
                .raddr_in (pin_raddr),
                .rdata_out(macro_rdata[row]),
                .wclk     (i_clk),
                .wen_in   (pin_we[row]),
                .waddr_in (pin_waddr),
                .wdata_in (pin_wdata),
                .wmask_in ('1)
            );
          end
          17: begin : g_shape
            fakeregfile_32x46 u_macro (
                .rclk     (i_clk),
                .ren_in   (pin_re[row]),
                .raddr_in (pin_raddr),
                .rdata_out(macro_rdata[row]),
                .wclk     (i_clk),
                .wen_in   (pin_we[row]),
                .waddr_in (pin_waddr),
                .wdata_in (pin_wdata),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end
`endif
  end else begin : g_array
    logic              request_re;
    logic [ADDR_W-1:0] request_raddr;
    logic              request_we;
    logic [ADDR_W-1:0] request_waddr;
    logic [ WIDTH-1:0] request_wdata;
    logic              read_r;
    logic [ WIDTH-1:0] mem           [DEPTH];

    // Register the requests when asked to
    if (REGISTERED_INPUTS) begin : g_request
      always_ff @(posedge i_clk) begin
        request_re    <= i_re;
        request_raddr <= i_raddr;
        request_we    <= i_we;
        request_waddr <= i_waddr;
        request_wdata <= i_wdata;
      end
    end else begin : g_request
      assign request_re    = i_re;
      assign request_raddr = i_raddr;
      assign request_we    = i_we;
      assign request_waddr = i_waddr;
      assign request_wdata = i_wdata;
    end

    // Read and write one word each per cycle, read data one cycle later
    always_ff @(posedge i_clk) begin
      if (request_re) begin
        read_data <= mem[request_raddr];
      end
      if (request_we) begin
        mem[request_waddr] <= request_wdata;
      end
      read_r <= request_re && !(request_we && (request_waddr == request_raddr));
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
  // Both ports on one word leave the read data undefined
  a_no_collision :
  assert property (@(posedge i_clk) !(i_re && i_we && (i_raddr == i_waddr)))
  else $error("apv_ram_1r1w read of the word being written");

  // Check addresses only where the depth leaves unused codes
  if (DEPTH != (1 << ADDR_W)) begin : g_range_check
    a_raddr_range :
    assert property (@(posedge i_clk) !i_re || ({1'b0, i_raddr} < (ADDR_W + 1)'(DEPTH)))
    else $error("apv_ram_1r1w read address out of range");
    a_waddr_range :
    assert property (@(posedge i_clk) !i_we || ({1'b0, i_waddr} < (ADDR_W + 1)'(DEPTH)))
    else $error("apv_ram_1r1w write address out of range");
  end
`endif

endmodule
