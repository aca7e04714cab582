// Search lane types

package apv_search_pkg;

  import apv_pkg::*;

  // Lane and context sizes
  localparam int unsigned SEARCH_LANES = 2;
  localparam int unsigned SEARCH_CONTEXTS = 8;
  localparam int unsigned LANE_PORTS = 2;
  localparam int unsigned SEARCH_STORE_PORTS = SEARCH_LANES * LANE_PORTS;
  localparam int unsigned RECORD_QUEUE_DEPTH = 8;
  localparam int unsigned CTX_W = $clog2(SEARCH_CONTEXTS);
  localparam int unsigned TRACK_CANDS = 4;
  localparam int unsigned CAND_N = ONE_POINT_CANDS;
  localparam int unsigned CAND_COUNT_W = $clog2(CAND_N + 1);
  localparam int unsigned CAND_SEL_W = $clog2(CAND_N);
  localparam int unsigned TRACK_COUNT_W = $clog2(TRACK_CANDS + 1);
  localparam int unsigned TRACK_SEL_W = $clog2(TRACK_CANDS);

  // Signed centres cover 3c - 2p - v for every legal position and velocity
  localparam int unsigned Q_W = 19;
  localparam int unsigned RADIUS_W = 10;
  localparam int unsigned DIAGONAL_W = RADIUS_W + 1;
  localparam int unsigned OFFSET_W = RADIUS_W + 1;
  localparam int unsigned ROW_W = 3;
  localparam int unsigned BIN_COORD_W = Q_W - OFF_W;
  localparam int unsigned HEAD_LANE_W = $clog2(PS_HEADS_PER_WORD);

  // Walked records lie within 511 + radius of the centre, which 11 bits of delta cover
  localparam int unsigned DELTA_W = 11;
  localparam int unsigned SQUARE_W = 2 * DELTA_W;
  localparam int unsigned DIST2_W = SQUARE_W + 1;

  // Rank order of a candidate: key, then particle index
  localparam int unsigned ORDER_W = KEY_W + PART_W;

  typedef enum logic [3:0] {
    CTX_FREE      = 4'd0,
    CTX_SETUP     = 4'd1,
    CTX_BOX       = 4'd2,
    CTX_HEAD      = 4'd3,
    CTX_HEAD_WAIT = 4'd4,
    CTX_REC       = 4'd5,
    CTX_REC_WAIT  = 4'd6,
    CTX_DRAIN     = 4'd7,
    CTX_CAND      = 4'd8,
    CTX_CAND_ADD  = 4'd9,
    CTX_FINISH    = 4'd10,
    CTX_ROW       = 4'd11
  } ctx_state_e;

  typedef enum logic {
    WALK_K1 = 1'b0,
    WALK_K2 = 1'b1
  } walk_frame_e;

  typedef enum logic {
    PHASE_COLLECT = 1'b0,
    PHASE_COST    = 1'b1
  } phase_e;

  // One near particle or candidate, placed by its offset from the walk centre
  typedef struct packed {
    logic [DIST_W-1:0] distance;
    logic [PART_W-1:0] index;
    logic signed [OFFSET_W-1:0] dx;
    logic signed [OFFSET_W-1:0] dy;
  } cand_t;

  // Walk state of one job context; its candidate list is held apart
  typedef struct packed {
    ctx_state_e               state;
    job_kind_e                kind;
    logic [TRK_W-1:0]         track;
    logic [ROUND_W-1:0]       round;
    logic [RANK_W-1:0]        rank;
    logic signed [Q_W-1:0]    qx;
    logic signed [Q_W-1:0]    qy;
    logic signed [Q_W-1:0]    base_x;
    logic signed [Q_W-1:0]    base_y;
    phase_e                   phase;
    walk_frame_e              frame;
    logic [BINX_W-1:0]        bx;
    logic [BINY_W-1:0]        by;
    logic [BINX_W-1:0]        bx_lo;
    logic [BINX_W-1:0]        bx_hi;
    logic [BINY_W-1:0]        by_hi;
    logic signed [ROW_W-1:0]  row;
    logic [PART_W-1:0]        index;
    head_t                    pair;
    logic                     pair_valid;
    logic [CAND_COUNT_W-1:0]  count;
    logic [CAND_SEL_W-1:0]    sel;
    logic [TRACK_COUNT_W-1:0] kept;
  } walk_t;

  // Candidate keys of one context, captured a stage ahead of its list update
  typedef struct packed {
    logic [CAND_COUNT_W-1:0]       count;
    logic [CAND_N-1:0][DIST_W-1:0] distance;
    logic [CAND_N-1:0][PART_W-1:0] index;
    logic                          matched;
  } keys_t;

  // Decided change to one candidate list
  typedef struct packed {
    logic [CTX_W-1:0]        ctx;
    logic [CAND_SEL_W-1:0]   sel;
    logic [TRACK_SEL_W-1:0]  slot;
    logic                    insert;
    logic [CAND_SEL_W-1:0]   position;
    logic [CAND_COUNT_W-1:0] count;
    cand_t                   fresh;
    logic                    match;
    logic [DIST_W-1:0]       cost;
  } update_t;

  // Record read back during a walk, waiting for the distance pipeline
  typedef struct packed {
    logic [CTX_W-1:0]  ctx;
    logic [PART_W-1:0] index;
    logic [POS_W-1:0]  x;
    logic [POS_W-1:0]  y;
  } record_t;

  // Record on its way through the distance pipeline
  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    job_kind_e              kind;
    phase_e                 phase;
    logic [CAND_SEL_W-1:0]  sel;
    logic [TRACK_SEL_W-1:0] slot;
    logic [PART_W-1:0]      index;
  } sample_t;

  // Store request waiting for its response
  typedef struct packed {
    logic             valid;
    logic             stale;
    logic [CTX_W-1:0] ctx;
    ps_op_e           op;
  } pending_t;

  // Finished job towards the ranking stage
  typedef struct packed {
    logic [TRK_W-1:0]                    track;
    logic [ROUND_W-1:0]                  round;
    logic [RANK_W-1:0]                   rank;
    logic [TRACK_COUNT_W-1:0]            count;
    logic [TRACK_CANDS-1:0][ORDER_W-1:0] order;
  } result_t;

endpackage
