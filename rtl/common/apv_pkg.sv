// Arua-PTV shared types

package apv_pkg;

  // Frame and pixel widths
  localparam int unsigned LANES = 4;
  localparam int unsigned PIX_W = 10;
  localparam int unsigned COLSUM_W = 12;
  localparam int unsigned X_W = 11;
  localparam int unsigned Y_W = 10;
  localparam int unsigned DIM_W = 11;
  localparam int unsigned BEAT_W = 9;
  localparam int unsigned FRAME_W = 24;
  localparam logic [PIX_W-1:0] PIX_SATURATED = 10'd1023;

  // Fitted positions are unsigned 11.5 fixed point
  localparam int unsigned FRAC_W = 5;
  localparam int unsigned POS_W = 16;
  localparam int unsigned AMP_W = 10;

  // Bins are 16x16 pixels, so a position splits into bin and 4.5 offset
  localparam int unsigned OFF_W = 9;
  localparam int unsigned BINX_W = 7;
  localparam int unsigned BINY_W = 6;
  localparam int unsigned BIN_W = 13;
  localparam int unsigned BINS_X = 80;
  localparam int unsigned BINS_Y = 64;

  // Particles, tracks and slots
  localparam int unsigned PART_W = 13;
  localparam int unsigned COUNT_W = 14;
  localparam int unsigned TRK_W = 13;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned VEL_W = 11;
  localparam int unsigned AGE_W = 12;
  localparam int unsigned GEN_W = 8;
  localparam int unsigned GAP_W = 2;
  localparam int unsigned RANK_W = 2;
  localparam int unsigned ROUND_W = 2;
  localparam int unsigned DIST_W = 20;
  localparam int unsigned KEY_W = DIST_W + 2;
  localparam int unsigned ONE_POINT_CANDS = 8;
  localparam int unsigned DROP_W = 20;

  // Peak FIFO and store
  localparam int unsigned PEAK_FIFO_PEAKS = 640;
  localparam int unsigned PEAK_FIFO_DEPTH = 680;
  localparam int unsigned PS_READ_LATENCY = 3;
  localparam int unsigned PS_READS_IN_FLIGHT = 5;
  localparam int unsigned PS_HEADS_PER_WORD = 4;
  localparam int unsigned LOOKUP_LATENCY = 3;

  // Detection pipeline constants that the model reproduces
  localparam int unsigned CENSOR_LAG_BEATS = 4;
  localparam int unsigned REPRIME_RUN = 8;

  // Register map
  localparam int unsigned AXIL_ADDR_W = 8;
  localparam logic [31:0] APV_ID_VALUE = 32'h4150_5610;

  // Small floating factor (1 + m/8) * 2^e, e two's complement
  typedef struct packed {
    logic signed [3:0] exponent;
    logic [2:0]        mantissa;
  } fp_t;

  typedef struct packed {
    logic [DIM_W-1:0] width;
    logic [DIM_W-1:0] height;
    logic [PIX_W-1:0] black;
  } geom_t;

  typedef struct packed {
    logic             ref16;
    logic [1:0]       guard;
    fp_t              censor;
    fp_t              edge_factor;
    fp_t              k;
    logic [PIX_W-1:0] min_amp;
  } detect_t;

  typedef struct packed {
    fp_t        r1;
    fp_t        r2;
    fp_t        rb;
    logic [2:0] max_cand;
    logic [1:0] gap;
  } link_t;

  // Register set as committed at a start of frame
  typedef struct packed {
    geom_t   geom;
    detect_t detect;
    link_t   link;
    logic    run;
  } cfg_t;

  // Context of one received frame, captured at its start-of-frame beat
  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic [DIM_W-1:0]   width;
    logic [DIM_W-1:0]   height;
    link_t              link;
  } frame_ctx_t;

  typedef struct packed {
    frame_ctx_t ctx;
    detect_t    detect;
  } eval_ctx_t;

  // One evaluated beat from ingest to detect
  typedef struct packed {
    logic                             frame_bit;
    logic                             row_first;
    logic                             row_last;
    logic                             frame_last_row;
    logic [Y_W-1:0]                   y;
    logic [BEAT_W-1:0]                beat;
    logic [LANES-1:0][COLSUM_W-1:0]   colsum;
    logic [2:0][LANES-1:0][PIX_W-1:0] pix;
    logic [LANES-1:0]                 sat;
  } cells_t;

  // Peak FIFO entries
  typedef enum logic [1:0] {
    ENTRY_PEAK = 2'd0,
    ENTRY_SOF  = 2'd1,
    ENTRY_EOF  = 2'd2,
    ENTRY_STOP = 2'd3
  } entry_kind_e;

  typedef enum logic [2:0] {
    CROSS_CENTRE = 3'd0,
    CROSS_LEFT   = 3'd1,
    CROSS_RIGHT  = 3'd2,
    CROSS_UP     = 3'd3,
    CROSS_DOWN   = 3'd4
  } cross_e;

  typedef struct packed {
    logic [X_W-1:0]        x;
    logic [Y_W-1:0]        y;
    logic [4:0][PIX_W-1:0] cross_pix;
    logic                  sat;
    logic                  border;
  } peak_t;

  localparam int unsigned ENTRY_PAYLOAD_W = $bits(peak_t);

  typedef struct packed {
    logic              truncated;
    logic [DROP_W-1:0] fifo_drops;
  } eof_info_t;

  typedef struct packed {
    entry_kind_e                kind;
    logic [ENTRY_PAYLOAD_W-1:0] payload;
  } fifo_entry_t;

  // Fitted record from fit to pstore
  typedef struct packed {
    logic [POS_W-1:0] x;
    logic [POS_W-1:0] y;
    logic [AMP_W-1:0] amp;
    logic             sat;
    logic             fallback;
  } fit_rec_t;

  typedef struct packed {
    logic              truncated;
    logic [DROP_W-1:0] fifo_drops;
    logic [DROP_W-1:0] cap_drops;
  } fit_eof_t;

  typedef struct packed {
    entry_kind_e                   kind;
    logic [$bits(frame_ctx_t)-1:0] payload;
  } fit_out_t;

  // Stored particle record
  typedef struct packed {
    logic [OFF_W-1:0]  xoff;
    logic [OFF_W-1:0]  yoff;
    logic [AMP_W-1:0]  amp;
    logic              sat;
    logic              fallback;
    logic [PART_W-1:0] next;
  } prec_t;

  typedef struct packed {
    logic              nonempty;
    logic [PART_W-1:0] index;
  } head_t;

  typedef enum logic [1:0] {
    SLOT_EMPTY   = 2'd0,
    SLOT_FILLING = 2'd1,
    SLOT_CLOSED  = 2'd2
  } slot_state_e;

  typedef struct packed {
    slot_state_e        state;
    logic [FRAME_W-1:0] frame;
    logic [DIM_W-1:0]   width;
    logic [DIM_W-1:0]   height;
    logic [COUNT_W-1:0] count;
    link_t              link;
    logic               truncated;
    logic [DROP_W-1:0]  fifo_drops;
    logic [DROP_W-1:0]  cap_drops;
  } slot_desc_t;

  // Particle store access port
  typedef enum logic {
    PS_HEAD = 1'b0,
    PS_REC  = 1'b1
  } ps_op_e;

  typedef struct packed {
    ps_op_e            op;
    logic [SLOT_W-1:0] slot;
    logic [PART_W-1:0] addr;
  } ps_req_t;

  typedef struct packed {
    head_t head;
    prec_t rec;
  } ps_rsp_t;

  // Linking context, stable while one linking runs
  typedef struct packed {
    logic [FRAME_W-1:0]      frame_k;
    logic [SLOT_W-1:0]       slot_k1;
    logic [SLOT_W-1:0]       slot_k2;
    logic [DIM_W-1:0]        width;
    logic [DIM_W-1:0]        height;
    logic [DIST_W-1:0]       r1_sq;
    logic [DIST_W-1:0]       r2_sq;
    logic [DIST_W-1:0]       rb_sq;
    logic [2:0]              max_cand;
    logic                    empty_k1;
    logic                    empty_k2;
  } link_ctx_t;

  // Cycle counts of one finished linking
  typedef struct packed {
    logic [31:0]        cycles;
    logic [31:0]        search;
    logic [31:0]        coast;
    logic [31:0]        update;
    logic [COUNT_W-1:0] tracks;
  } link_perf_t;

  // Claim key: one-point bit, no-match bit, squared distance
  typedef struct packed {
    logic              one_point;
    logic              no_match;
    logic [DIST_W-1:0] distance;
  } key_t;

  // Search jobs and results. A one-point track has a position and no velocity yet.
  typedef enum logic {
    JOB_ESTABLISHED = 1'b0,
    JOB_ONE_POINT   = 1'b1
  } job_kind_e;

  typedef struct packed {
    job_kind_e               kind;
    logic [TRK_W-1:0]        track;
    logic [ROUND_W-1:0]      round;
    logic [RANK_W-1:0]       rank;
    logic [POS_W-1:0]        px;
    logic [POS_W-1:0]        py;
    logic signed [VEL_W-1:0] vx;
    logic signed [VEL_W-1:0] vy;
  } job_t;

  typedef struct packed {
    logic [TRK_W-1:0]   track;
    logic [ROUND_W-1:0] round;
    logic [RANK_W-1:0]  rank;
    logic               has_cand;
    logic [PART_W-1:0]  particle;
    key_t               key;
  } claim_t;

  // Claim table entry, 36 bits, and per-track round state, 5 bits
  typedef struct packed {
    logic             valid;
    logic [TRK_W-1:0] holder;
    key_t             key;
  } claim_entry_t;

  typedef struct packed {
    logic [RANK_W-1:0] rank;
    logic              holds;
    logic              pend2;
    logic              pend3;
  } round_state_t;

  typedef enum logic {
    LOOKUP_STATE  = 1'b0,
    LOOKUP_HOLDER = 1'b1
  } lookup_kind_e;

  typedef struct packed {
    lookup_kind_e      kind;
    logic [PART_W-1:0] index;
  } lookup_req_t;

  typedef struct packed {
    round_state_t state;
    claim_entry_t claim;
  } lookup_rsp_t;

  // Output records, two 64-bit beats each
  typedef enum logic [3:0] {
    REC_TRK = 4'd1,
    REC_NEW = 4'd2,
    REC_END = 4'd3,
    REC_EOB = 4'd4
  } rec_type_e;

  typedef enum logic [3:0] {
    END_LOST = 4'd1,
    END_LATE = 4'd2,
    END_STOP = 4'd3
  } end_reason_e;

  // Counter events towards the register block
  typedef struct packed {
    logic       frame;
    logic       input_error;
    logic [1:0] peaks;
    logic [1:0] drop_fifo;
    logic       drop_cap;
    logic       born;
    logic       ended;
    logic       drop_unlinked;
    logic       drop_table;
    logic       late;
    logic       drop_late;
    logic       acct_lost;
    logic       batch_done;
  } stat_evt_t;

  // Scale a value by a factor: sum of at most four shifted copies, then the exponent
  function automatic logic [23:0] fp_scale(input logic [15:0] value, input fp_t factor);
    logic [19:0] product;
    logic [35:0] wide;
    int          shift;
    product = ({4'd0, value} << 3)
            + (factor.mantissa[2] ? {4'd0, value} << 2 : 20'd0)
            + (factor.mantissa[1] ? {4'd0, value} << 1 : 20'd0)
            + (factor.mantissa[0] ? {4'd0, value} : 20'd0);
    shift = int'(factor.exponent) - 3;
    if (shift >= 0) begin
      wide = {16'd0, product} << shift;
    end else begin
      wide = {16'd0, product} >> (-shift);
    end
    fp_scale = (|wide[35:24]) ? 24'hFF_FFFF : wide[23:0];
  endfunction

endpackage
