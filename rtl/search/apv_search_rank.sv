// Search result ranking

module apv_search_rank
  import apv_pkg::*;
  import apv_search_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_flush,
    input  logic    i_valid,
    output logic    o_ready,
    input  result_t i_result,
    output logic    o_claim_valid,
    input  logic    i_claim_ready,
    output claim_t  o_claim,
    output logic    o_birth_valid,
    input  logic    i_birth_ready,
    output birth_t  o_birth,
    output logic    o_empty
);

  localparam int unsigned ORDER_W = KEY_W + PART_W;
  localparam int unsigned POSITION_W = CAND_SEL_W + 1;

  typedef struct packed {
    job_kind_e                      kind;
    logic [TRK_W-1:0]               track;
    logic [ROUND_W-1:0]             round;
    logic [RANK_W-1:0]              rank;
    logic [CAND_COUNT_W-1:0]        count;
    logic [CAND_N-1:0]              present;
    logic [CAND_N-1:0][ORDER_W-1:0] order;
    birth_t                         birth;
  } ranking_t;

  logic                              first_valid_r;
  ranking_t                          first_r;
  ranking_t                          first_nxt;
  logic                              second_valid_r;
  ranking_t                          second_r;
  logic     [CAND_N-1:0][CAND_N-1:0] before_r;
  logic     [CAND_N-1:0][CAND_N-1:0] before_nxt;

  logic                              claim_valid_r;
  claim_t                            claim_r;
  claim_t                            claim_nxt;
  logic                              birth_valid_r;
  birth_t                            birth_r;

  logic                              first_take;
  logic                              second_take;
  logic                              out_load;

  // Build rank keys and the birth result
  always_comb begin
    first_nxt       = '0;
    first_nxt.kind  = i_result.kind;
    first_nxt.track = i_result.track;
    first_nxt.round = i_result.round;
    first_nxt.rank  = i_result.rank;
    first_nxt.count = i_result.count;
    for (int slot = 0; slot < CAND_N; slot++) begin
      first_nxt.present[slot] = (CAND_COUNT_W'(slot) < i_result.count);
      if (i_result.cand[slot].matched) begin
        first_nxt.order[slot] = {1'b0, i_result.cand[slot].cost, i_result.cand[slot].index};
      end else begin
        first_nxt.order[slot] = {
          1'b1, i_result.cand[slot].distance[DIST_W-1:0], i_result.cand[slot].index
        };
      end
    end
    first_nxt.birth.tag   = i_result.tag;
    first_nxt.birth.found = i_result.found;
    if (i_result.found) begin
      first_nxt.birth.orphan   = i_result.cand[i_result.sel].index;
      first_nxt.birth.ox       = i_result.cand[i_result.sel].x;
      first_nxt.birth.oy       = i_result.cand[i_result.sel].y;
      first_nxt.birth.amp      = i_result.cand[i_result.sel].amp;
      first_nxt.birth.sat      = i_result.cand[i_result.sel].sat;
      first_nxt.birth.fallback = i_result.cand[i_result.sel].fallback;
    end
  end

  // Compare every pair of keys
  always_comb begin
    before_nxt = '0;
    for (int row = 0; row < CAND_N; row++) begin
      for (int col = 0; col < CAND_N; col++) begin
        if (row != col) begin
          before_nxt[row][col] = first_r.present[row] && (first_r.order[row] < first_r.order[col]);
        end
      end
    end
  end

  // Pick the entry whose place in the ranked list equals the rank
  always_comb begin
    logic [POSITION_W-1:0] position;
    claim_nxt          = '0;
    claim_nxt.track    = second_r.track;
    claim_nxt.round    = second_r.round;
    claim_nxt.rank     = second_r.rank;
    claim_nxt.has_cand = ({1'b0, second_r.rank} < second_r.count);
    for (int slot = 0; slot < CAND_N; slot++) begin
      position = '0;
      for (int other = 0; other < CAND_N; other++) begin
        position = position + POSITION_W'(before_r[other][slot]);
      end
      if (second_r.present[slot] && position == POSITION_W'(second_r.rank)) begin
        claim_nxt.particle = second_r.order[slot][PART_W-1:0];
        claim_nxt.key      = second_r.order[slot][ORDER_W-1:PART_W];
      end
    end
    if (!claim_nxt.has_cand) begin
      claim_nxt.particle = '0;
      claim_nxt.key      = '0;
    end
  end

  // Advance the two stages and the output registers
  always_comb begin
    out_load = 1'b0;
    if (second_valid_r) begin
      if (second_r.kind == JOB_TRACK) begin
        out_load = !claim_valid_r || i_claim_ready;
      end else begin
        out_load = !birth_valid_r || i_birth_ready;
      end
    end
    second_take = first_valid_r && (!second_valid_r || out_load);
    first_take  = i_valid && (!first_valid_r || second_take);
  end

  assign o_ready = !first_valid_r || second_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      first_valid_r  <= 1'b0;
      second_valid_r <= 1'b0;
      claim_valid_r  <= 1'b0;
      birth_valid_r  <= 1'b0;
    end else begin
      if (first_take) begin
        first_valid_r <= 1'b1;
      end else if (second_take) begin
        first_valid_r <= 1'b0;
      end
      if (second_take) begin
        second_valid_r <= 1'b1;
      end else if (out_load) begin
        second_valid_r <= 1'b0;
      end
      if (out_load && second_r.kind == JOB_TRACK) begin
        claim_valid_r <= 1'b1;
      end else if (i_claim_ready) begin
        claim_valid_r <= 1'b0;
      end
      if (out_load && second_r.kind == JOB_BIRTH) begin
        birth_valid_r <= 1'b1;
      end else if (i_birth_ready) begin
        birth_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (first_take) begin
      first_r <= first_nxt;
    end
    if (second_take) begin
      second_r <= first_r;
      before_r <= before_nxt;
    end
    if (out_load && second_r.kind == JOB_TRACK) begin
      claim_r <= claim_nxt;
    end
    if (out_load && second_r.kind == JOB_BIRTH) begin
      birth_r <= second_r.birth;
    end
  end

  assign o_claim_valid = claim_valid_r;
  assign o_claim       = claim_r;
  assign o_birth_valid = birth_valid_r;
  assign o_birth       = birth_r;
  assign o_empty       = !first_valid_r && !second_valid_r && !claim_valid_r && !birth_valid_r;

`ifndef SYNTHESIS
  a_claim_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_claim_valid && !i_claim_ready |=> o_claim_valid && $stable(
      o_claim
  ))
  else $error("apv_search_rank claim changed under back-pressure");

  a_birth_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_birth_valid && !i_birth_ready |=> o_birth_valid && $stable(
      o_birth
  ))
  else $error("apv_search_rank birth changed under back-pressure");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_result.count <= CAND_COUNT_W'(CAND_N))
  else $error("apv_search_rank more candidates than slots");

  a_one_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_load && second_r.kind == JOB_TRACK && claim_nxt.has_cand
      |-> second_r.present[second_r.rank])
  else $error("apv_search_rank ranked entry missing");
`endif

endmodule
