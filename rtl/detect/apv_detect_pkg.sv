// Detection pipeline types

package apv_detect_pkg;

  import apv_pkg::*;

  // Window sums hold up to 16 column sums of 12 bits
  localparam int unsigned SUM_W = 16;
  localparam int unsigned DELTA_W = SUM_W + 1;
  localparam int unsigned SCALED_W = 24;

  // Rows in flight share a small table of their evaluation contexts
  localparam int unsigned ROW_SLOTS = 4;
  localparam int unsigned ROW_SLOT_W = 2;

  // Beats held in front of the censor stage while a row primes. A row's first beat leaves seven
  // cycles after it enters (three more beats of the prime block, then its four register stages),
  // so at most seven beats are held. The eighth place takes the push that meets that first
  // pop, because the FIFO refuses a push when full.
  localparam int unsigned HOLD_DEPTH = 8;

  // Window line: test beat at TEST_POS, one older beat behind it, five newer ahead
  localparam int unsigned LINE_DEPTH = 7;
  localparam int unsigned TEST_POS = 5;

  // Output queue of FIFO entries
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_PTR_W = 3;
  localparam int unsigned QUEUE_COUNT_W = 4;
  localparam int unsigned BEAT_ENTRIES = 4;
  localparam int unsigned QUEUE_ROWS = QUEUE_DEPTH / BEAT_ENTRIES;

  // Run ends waiting for the end of frame entries before them. A run end needs a numbered frame
  // of at least 16 beats since the last one, and waits at most about 25 cycles past that frame's
  // last cells, so no more than three wait at once.
  localparam int unsigned STOP_DEPTH = 4;
  localparam int unsigned STOP_COUNT_W = 3;

  // Match the three cycles from a start of frame at ingest to the cells beat issued with it,
  // less the cycle of the run end register in ingest
  localparam int unsigned STOP_DELAY = 2;

  // Run and re-prime counters of the censoring pass
  localparam int unsigned RUN_W = 4;
  localparam int unsigned REPRIME_W = 5;

  // Beat fields that detection carries. Column sums are formed again from the pixels where they
  // are needed, and the row number stays in the row table.
  typedef struct packed {
    logic                             row_first;
    logic                             row_last;
    logic                             frame_last_row;
    logic [BEAT_W-1:0]                beat;
    logic [2:0][LANES-1:0][PIX_W-1:0] pix;
    logic [LANES-1:0]                 sat;
  } det_cells_t;

  // One beat tagged with the table slot of its row
  typedef struct packed {
    logic [ROW_SLOT_W-1:0] slot;
    det_cells_t            cells;
  } det_beat_t;

  // One beat with its window sums at every cell
  typedef struct packed {
    det_beat_t                   beat;
    logic [LANES-1:0][SUM_W-1:0] level;
    logic [LANES-1:0][SUM_W-1:0] deviation;
  } det_sums_t;

  // Local maxima are never neighbours, so a beat holds at most two peak candidates
  localparam int unsigned CANDS = 2;
  localparam int unsigned LANE_W = $clog2(LANES);

  // Beat data carried through the threshold pipeline
  typedef struct packed {
    logic [ROW_SLOT_W-1:0] slot;
    logic                  sof;
    logic                  eof;
    logic [BEAT_W-1:0]     beat;
  } test_tag_t;

  // Peak candidate of one beat, a local maximum with its cross
  typedef struct packed {
    logic                  valid;
    logic [LANE_W-1:0]     lane;
    logic [4:0][PIX_W-1:0] cross_pix;
    logic                  sat;
  } det_cand_t;

  // Threshold result of one candidate
  typedef struct packed {
    logic  peak;
    peak_t data;
  } det_peak_t;

  // Add the three rows of one column, as ingest forms its column sums
  function automatic logic [COLSUM_W-1:0] column_sum(
      input logic [PIX_W-1:0] up, input logic [PIX_W-1:0] centre, input logic [PIX_W-1:0] down);
    column_sum = COLSUM_W'(up) + COLSUM_W'(centre) + COLSUM_W'(down);
  endfunction

  // Reference window size in cells
  function automatic logic [4:0] ref_cells(input logic ref16);
    ref_cells = ref16 ? 5'd16 : 5'd8;
  endfunction

  // Last beat of a row that still takes the prime block mean
  function automatic logic [BEAT_W-1:0] prime_last_beat(input logic ref16);
    prime_last_beat = ref16 ? BEAT_W'(6) : BEAT_W'(4);
  endfunction

  // Window sum to mean
  function automatic logic [COLSUM_W-1:0] window_mean(input logic [SUM_W-1:0] sum,
                                                      input logic ref16);
    window_mean = ref16 ? COLSUM_W'(sum >> 4) : COLSUM_W'(sum >> 3);
  endfunction

endpackage
