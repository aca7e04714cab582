// Search lane types

package apv_search_pkg;

  import apv_pkg::*;

  // Lane and context sizes
  localparam int unsigned SEARCH_LANES = 2;
  localparam int unsigned SEARCH_CONTEXTS = 6;
  localparam int unsigned CTX_W = 3;
  localparam int unsigned CAND_N = 4;
  localparam int unsigned CAND_COUNT_W = 3;
  localparam int unsigned CAND_SEL_W = 2;

  // Signed centres cover 3c - 2p - v for every legal position and velocity
  localparam int unsigned Q_W = 19;
  localparam int unsigned RADIUS_W = 10;
  localparam int unsigned BIN_COORD_W = Q_W - OFF_W;

  // Walked records lie within 511 + radius of the centre, which 11 bits of delta cover
  localparam int unsigned DELTA_W = 11;
  localparam int unsigned SQUARE_W = 2 * DELTA_W;
  localparam int unsigned DIST2_W = SQUARE_W + 1;

  typedef enum logic [3:0] {
    CTX_FREE      = 4'd0,
    CTX_SETUP     = 4'd1,
    CTX_BOX       = 4'd2,
    CTX_HEAD      = 4'd3,
    CTX_HEAD_WAIT = 4'd4,
    CTX_REC       = 4'd5,
    CTX_REC_WAIT  = 4'd6,
    CTX_DRAIN     = 4'd7,
    CTX_LINK      = 4'd8,
    CTX_LINK_WAIT = 4'd9,
    CTX_CAND      = 4'd10,
    CTX_CAND_ADD  = 4'd11,
    CTX_NEXT      = 4'd12,
    CTX_FINISH    = 4'd13
  } ctx_state_e;

  typedef enum logic [1:0] {
    WALK_K  = 2'd0,
    WALK_K1 = 2'd1,
    WALK_K2 = 2'd2
  } walk_frame_e;

  typedef enum logic {
    PHASE_COLLECT = 1'b0,
    PHASE_COST    = 1'b1
  } phase_e;

  // One kept candidate
  typedef struct packed {
    logic [BIRTH_DIST_W-1:0] distance;
    logic [PART_W-1:0]       index;
    logic [POS_W-1:0]        x;
    logic [POS_W-1:0]        y;
    logic [AMP_W-1:0]        amp;
    logic                    sat;
    logic                    fallback;
    logic                    matched;
    logic [DIST_W-1:0]       cost;
  } cand_t;

  // One job context
  typedef struct packed {
    ctx_state_e              state;
    job_kind_e               kind;
    logic [JOB_TAG_W-1:0]    tag;
    logic [TRK_W-1:0]        track;
    logic [ROUND_W-1:0]      round;
    logic [RANK_W-1:0]       rank;
    logic signed [Q_W-1:0]   qx;
    logic signed [Q_W-1:0]   qy;
    logic signed [Q_W-1:0]   base_x;
    logic signed [Q_W-1:0]   base_y;
    phase_e                  phase;
    walk_frame_e             frame;
    logic [BINX_W-1:0]       bx;
    logic [BINY_W-1:0]       by;
    logic [BINX_W-1:0]       bx_lo;
    logic [BINX_W-1:0]       bx_hi;
    logic [BINY_W-1:0]       by_hi;
    logic [PART_W-1:0]       index;
    logic                    floor_valid;
    logic [BIRTH_DIST_W-1:0] floor_dist;
    logic [PART_W-1:0]       floor_index;
    logic [CAND_COUNT_W-1:0] count;
    logic [CAND_SEL_W-1:0]   sel;
    logic                    found;
    cand_t [CAND_N-1:0]      cand;
  } ctx_t;

  // Candidate keys of one context, captured a stage ahead of its list update
  typedef struct packed {
    logic [CAND_COUNT_W-1:0]             count;
    logic                                floor_valid;
    logic [BIRTH_DIST_W-1:0]             floor_dist;
    logic [PART_W-1:0]                   floor_index;
    logic [CAND_N-1:0][BIRTH_DIST_W-1:0] distance;
    logic [CAND_N-1:0][PART_W-1:0]       index;
    logic                                matched;
    logic [DIST_W-1:0]                   cost;
  } keys_t;

  // Decided change to one candidate list
  typedef struct packed {
    logic [CTX_W-1:0]        ctx;
    logic [CAND_SEL_W-1:0]   sel;
    logic                    insert;
    logic [CAND_SEL_W-1:0]   position;
    logic [CAND_COUNT_W-1:0] count;
    cand_t                   fresh;
    logic                    match;
    logic [DIST_W-1:0]       cost;
  } update_t;

  // Record read back during a walk, on its way to the distance pipeline
  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    job_kind_e             kind;
    phase_e                phase;
    logic [CAND_SEL_W-1:0] sel;
    logic [PART_W-1:0]     index;
    logic [POS_W-1:0]      x;
    logic [POS_W-1:0]      y;
    logic [AMP_W-1:0]      amp;
    logic                  sat;
    logic                  fallback;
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
    job_kind_e               kind;
    logic [JOB_TAG_W-1:0]    tag;
    logic [TRK_W-1:0]        track;
    logic [ROUND_W-1:0]      round;
    logic [RANK_W-1:0]       rank;
    logic [CAND_COUNT_W-1:0] count;
    logic                    found;
    logic [CAND_SEL_W-1:0]   sel;
    cand_t [CAND_N-1:0]      cand;
  } result_t;

endpackage
