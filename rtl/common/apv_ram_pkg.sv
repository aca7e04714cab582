// RAM macro shapes and tiling

package apv_ram_pkg;

  // Arrays above this size go to macros
  localparam int unsigned RAM_FLOP_MAX_BITS = 4096;

  // Macro shapes of the PDK, one-port first
  typedef enum int unsigned {
    RAM_SHAPE_RAM7_2048X39,
    RAM_SHAPE_RAM7_256X256,
    RAM_SHAPE_RAM7_64X256,
    RAM_SHAPE_RAM7_256X32,
    RAM_SHAPE_RAM7_256X34,
    RAM_SHAPE_RAM7_128X64,
    RAM_SHAPE_RAM7_64X21,
    RAM_SHAPE_RAM7_64X25,
    RAM_SHAPE_RAM7_64X28,
    RAM_SHAPE_RAM_256X128,
    RAM_SHAPE_RAM_256X64,
    RAM_SHAPE_RAM_32X46,
    RAM_SHAPE_RAM_512X8,
    RAM_SHAPE_RAM_64X20,
    RAM_SHAPE_RAM_64X22,
    RAM_SHAPE_REGFILE_128X64,
    RAM_SHAPE_REGFILE_64X64,
    RAM_SHAPE_REGFILE_32X46,
    RAM_SHAPE_AUTO
  } ram_shape_e;

  localparam int unsigned RAM_SHAPES = 18;

  // verilog_format: off
  localparam int unsigned RAM_SHAPE_DEPTH[RAM_SHAPES] = '{
      2048, 256,  64, 256, 256, 128, 64, 64, 64, 256, 256, 32, 512, 64, 64, 128, 64, 32};
  localparam int unsigned RAM_SHAPE_WIDTH[RAM_SHAPES] = '{
        39, 256, 256,  32,  34,  64, 21, 25, 28, 128,  64, 46,   8, 20, 22,  64, 64, 46};
  localparam bit RAM_SHAPE_TWO_PORT[RAM_SHAPES] = '{
         0,   0,   0,   0,   0,   0,  0,  0,  0,   0,   0,  0,   0,  0,  0,   1,  1,  1};
  // verilog_format: on

  // Charge every macro 24,576 bits for its halo, pins and supply straps. This weight makes one
  // 256x256 macro win over a 256x128 and 256x32 pair at equal cost, and still lets five 256x64
  // macros win over two mostly empty 2048x39 macros.
  localparam int unsigned RAM_MACRO_COST_BITS = 24576;

  typedef struct packed {
    int unsigned main_shape;
    int unsigned rest_shape;
    int unsigned main_columns;
    int unsigned columns;
  } ram_tiling_t;

  // Shape arguments index the tables above and use only their low bits
  /* verilator lint_off UNUSEDSIGNAL */

  // Count the macro rows of one column
  function automatic int unsigned ram_rows(int unsigned depth, int unsigned shape);
    return (depth + RAM_SHAPE_DEPTH[shape] - 1) / RAM_SHAPE_DEPTH[shape];
  endfunction

  // Cost one column of macros
  function automatic int unsigned ram_column_cost(int unsigned depth, int unsigned shape);
    return ram_rows(depth, shape) *
        (RAM_SHAPE_DEPTH[shape] * RAM_SHAPE_WIDTH[shape] + RAM_MACRO_COST_BITS);
  endfunction

  // Pick full columns of one shape, closed by at most one column of another
  function automatic ram_tiling_t ram_tiling(int unsigned depth, int unsigned width, bit two_port,
                                             ram_shape_e hint);
    ram_tiling_t best;
    int unsigned best_cost;
    int unsigned best_macros;

    // Take a forced shape as it is
    if (hint != RAM_SHAPE_AUTO) begin
      best.main_shape = int'(hint);
      best.rest_shape = RAM_SHAPES;
      best.main_columns = (width + RAM_SHAPE_WIDTH[hint] - 1) / RAM_SHAPE_WIDTH[hint];
      best.columns = best.main_columns;
      return best;
    end

    best = '0;
    best_cost = '1;
    best_macros = '1;
    for (int unsigned main = 0; main < RAM_SHAPES; main++) begin
      if (RAM_SHAPE_TWO_PORT[main] != two_port) begin
        continue;
      end
      for (int unsigned rest = 0; rest <= RAM_SHAPES; rest++) begin
        int unsigned full;
        int unsigned left;
        int unsigned cost;
        int unsigned macros;
        if (rest == RAM_SHAPES) begin
          full   = (width + RAM_SHAPE_WIDTH[main] - 1) / RAM_SHAPE_WIDTH[main];
          cost   = full * ram_column_cost(depth, main);
          macros = full * ram_rows(depth, main);
        end else begin
          full = width / RAM_SHAPE_WIDTH[main];
          left = width - full * RAM_SHAPE_WIDTH[main];
          if (RAM_SHAPE_TWO_PORT[rest] != two_port || full == 0 || left == 0 ||
              RAM_SHAPE_WIDTH[rest] < left) begin
            continue;
          end
          cost   = full * ram_column_cost(depth, main) + ram_column_cost(depth, rest);
          macros = full * ram_rows(depth, main) + ram_rows(depth, rest);
        end
        if (cost < best_cost || (cost == best_cost && macros < best_macros)) begin
          best_cost = cost;
          best_macros = macros;
          best.main_shape = main;
          best.rest_shape = rest;
          best.main_columns = full;
          best.columns = full + ((rest == RAM_SHAPES) ? 0 : 1);
        end
      end
    end
    return best;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
`ifndef FORMAL
  // Fill a word with random bits for undefined read data in simulation
  localparam int unsigned RAM_NOISE_W = 1024;

  function automatic logic [RAM_NOISE_W-1:0] ram_noise(int unsigned width);
    logic [RAM_NOISE_W-1:0] word;
    word = '0;
    for (int unsigned chunk = 0; chunk * 32 < width && chunk * 32 < RAM_NOISE_W; chunk++) begin
      word[chunk*32+:32] = $urandom;
    end
    return word;
  endfunction
`endif
`endif

endpackage
