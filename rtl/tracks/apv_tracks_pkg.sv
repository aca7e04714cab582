// Track unit types

package apv_tracks_pkg;

  import apv_pkg::*;

  // The track table wrapper registers its inputs, so read data returns two cycles after the request
  localparam int unsigned TABLE_LATENCY = 2;
  localparam int unsigned PY_W = POS_W - 1;

  // A scan keeps one read in flight for every cycle of its round trip (table read, registered
  // look-up port, look-up, state queue), so that it reads a track every cycle
  localparam int unsigned SCAN_DEPTH = 9;

  localparam int unsigned HISTORY = 32;
  localparam int unsigned HISTORY_W = 5;
  localparam int unsigned RUN_ENDS = 4;
  localparam int unsigned OUT_RECORDS = 32;
  localparam int unsigned OUT_MARGIN = 8;
  localparam int unsigned OUT_HEAD = 4;
  localparam int unsigned OUT_RAM_DEPTH = 64;
  localparam int unsigned REC_W = 128;
  localparam int unsigned EVT_W = 16;
  localparam logic signed [VEL_W-1:0] VEL_MAX = 11'sd1023;
  localparam logic [AGE_W-1:0] AGE_MAX = 12'd4095;

  // Track table entry, 78 bits. Positions y fit in 15 bits because the height is at most 1,024
  // rows. The mark holds the parity of the batch that last moved or started the track, so that
  // a cut walk can find the tracks it never reached. A free entry keeps the next free slot in px.
  typedef struct packed {
    logic [POS_W-1:0]        px;
    logic [PY_W-1:0]         py;
    logic                    mark;
    logic                    one_point;
    logic signed [VEL_W-1:0] vx;
    logic signed [VEL_W-1:0] vy;
    logic [GEN_W-1:0]        gen;
    logic [AGE_W-1:0]        age;
    logic [GAP_W-1:0]        gap;
    logic                    valid;
  } track_t;

  localparam int unsigned TRACK_BITS = $bits(track_t);

  typedef enum logic [1:0] {
    TABLE_READ  = 2'd0,
    TABLE_WRITE = 2'd1,
    TABLE_FREE  = 2'd2,
    TABLE_ALLOC = 2'd3
  } table_op_e;

  typedef struct packed {
    table_op_e        op;
    logic [TRK_W-1:0] slot;
    track_t           entry;
  } table_req_t;

  // Engines that own the shared ports
  typedef enum logic [1:0] {
    PHASE_NONE  = 2'd0,
    PHASE_CLAIM = 2'd1,
    PHASE_SWEEP = 2'd2,
    PHASE_WALK  = 2'd3
  } phase_e;

  typedef enum logic [1:0] {
    SWEEP_COAST = 2'd0,
    SWEEP_SKIP  = 2'd1,
    SWEEP_STOP  = 2'd2,
    SWEEP_CUT   = 2'd3
  } sweep_mode_e;

  // One track as a table scan returns it
  typedef struct packed {
    logic [TRK_W-1:0] slot;
    track_t           entry;
    round_state_t     state;
  } scan_item_t;

  // One particle of the walk
  typedef struct packed {
    logic [PART_W-1:0] index;
    logic [POS_W-1:0]  x;
    logic [POS_W-1:0]  y;
    logic [AMP_W-1:0]  amp;
    logic              sat;
    logic              fallback;
  } particle_t;

  typedef logic [REC_W-1:0] rec_t;

  // Geometry and gap of the last frame of a run, kept with its run end because a stop linking
  // can start after the frame's slot has been reused
  typedef struct packed {
    logic [DIM_W-1:0] width;
    logic [DIM_W-1:0] height;
    logic [GAP_W-1:0] gap;
  } run_end_cfg_t;

  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    run_end_cfg_t       cfg;
  } run_end_t;

  // Track ID is the generation joined to the 13-bit slot
  function automatic logic [31:0] track_id(input logic [GEN_W-1:0] gen,
                                           input logic [TRK_W-1:0] slot);
    track_id = {11'd0, gen, slot};
  endfunction

  // Format a TRK, NEW or END record
  function automatic rec_t track_record(
      input rec_type_e kind, input logic [3:0] flags, input logic [FRAME_W-1:0] frame,
      input logic [GEN_W-1:0] gen, input logic [TRK_W-1:0] slot, input logic [POS_W-1:0] x,
      input logic [POS_W-1:0] y, input logic [AMP_W-1:0] amp, input logic [AGE_W-1:0] age);
    track_record = {kind, flags, frame, track_id(gen, slot), x, y, 6'd0, amp, 4'd0, age};
  endfunction

  // Format the end-of-batch record
  function automatic rec_t batch_record(
      input logic [3:0] flags, input logic [FRAME_W-1:0] frame,
      input logic [EVT_W-1:0] detect_drops, input logic [EVT_W-1:0] link_drops,
      input logic [EVT_W-1:0] trk_count, input logic [EVT_W-1:0] new_count,
      input logic [EVT_W-1:0] end_count, input logic [EVT_W-1:0] stored);
    batch_record = {
      REC_EOB, flags, frame, detect_drops, link_drops, trk_count, new_count, end_count, stored
    };
  endfunction

  // Saturate a position difference to the velocity range
  function automatic logic signed [VEL_W-1:0] velocity(input logic [POS_W-1:0] to_pos,
                                                       input logic [POS_W-1:0] from_pos);
    logic signed [POS_W:0] diff;
    diff = $signed({1'b0, to_pos}) - $signed({1'b0, from_pos});
    if (diff > (POS_W + 1)'(VEL_MAX)) begin
      velocity = VEL_MAX;
    end else if (diff < -(POS_W + 1)'(VEL_MAX)) begin
      velocity = -VEL_MAX;
    end else begin
      velocity = diff[VEL_W-1:0];
    end
  endfunction

  // Move a coordinate by a velocity and clamp it into 0..limit
  function automatic logic [POS_W-1:0] coast_position(input logic [POS_W-1:0] pos,
                                                      input logic signed [VEL_W-1:0] vel,
                                                      input logic [POS_W-1:0] limit);
    logic signed [POS_W+1:0] sum;
    sum = $signed({2'b00, pos}) + (POS_W + 2)'(vel);
    if (sum < 0) begin
      coast_position = '0;
    end else if (sum > $signed({2'b00, limit})) begin
      coast_position = limit;
    end else begin
      coast_position = sum[POS_W-1:0];
    end
  endfunction

  // Squared radius in (1/32 pixel)^2 from a small float, by table and shift
  function automatic logic [31:0] radius_sq(input fp_t radius);
    logic [7:0] square;
    int         shift;
    case (radius.mantissa)
      3'd0: square = 8'd64;
      3'd1: square = 8'd81;
      3'd2: square = 8'd100;
      3'd3: square = 8'd121;
      3'd4: square = 8'd144;
      3'd5: square = 8'd169;
      3'd6: square = 8'd196;
      default: square = 8'd225;
    endcase
    shift = 2 * int'(radius.exponent) + 4;
    if (shift >= 0) begin
      radius_sq = {24'd0, square} << shift;
    end else begin
      radius_sq = {24'd0, square} >> (-shift);
    end
  endfunction

endpackage
