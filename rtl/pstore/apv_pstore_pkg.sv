// Particle store record layout

package apv_pstore_pkg;
  import apv_pkg::*;

  // The two low amplitude bits and the fit flags leave the 39-bit record word
  localparam int unsigned AMP_LOW_W = 2;

  typedef struct packed {
    logic [OFF_W-1:0]           xoff;
    logic [OFF_W-1:0]           yoff;
    logic [AMP_W-AMP_LOW_W-1:0] amp_high;
    logic [PART_W-1:0]          next;
  } rec_main_t;

  typedef struct packed {
    logic [AMP_LOW_W-1:0] amp_low;
    logic                 sat;
    logic                 fallback;
  } rec_side_t;

  localparam int unsigned REC_MAIN_W = $bits(rec_main_t);
  localparam int unsigned REC_SIDE_W = $bits(rec_side_t);

  typedef struct packed {
    rec_main_t main;
    rec_side_t side;
  } rec_parts_t;

  function automatic rec_parts_t rec_split(input prec_t rec);
    rec_split.main = '{
        xoff: rec.xoff,
        yoff: rec.yoff,
        amp_high: rec.amp[AMP_W-1:AMP_LOW_W],
        next: rec.next
    };
    rec_split.side = '{amp_low: rec.amp[AMP_LOW_W-1:0], sat: rec.sat, fallback: rec.fallback};
  endfunction

  function automatic prec_t rec_join(input rec_main_t main, input rec_side_t side);
    rec_join = '{
        xoff: main.xoff,
        yoff: main.yoff,
        amp: {main.amp_high, side.amp_low},
        sat: side.sat,
        fallback: side.fallback,
        next: main.next
    };
  endfunction

endpackage
