// SRAM macro model helpers

package apv_sram_model_pkg;

  localparam int unsigned MAX_WIDTH = 256;

  // Build a random word of the given width, 32 bits a draw from the low end
  function automatic logic [MAX_WIDTH-1:0] random_word(input int unsigned width);
    logic [MAX_WIDTH-1:0] word = '0;
    for (int unsigned chunk = 0; (chunk < MAX_WIDTH / 32) && (chunk * 32 < width); chunk++) begin
      word[chunk*32+:32] = $urandom;
    end
    return word;
  endfunction

endpackage
