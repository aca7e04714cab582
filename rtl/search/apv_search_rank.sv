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
    output logic    o_empty,
    output logic    o_empty_nxt
);

  localparam int unsigned POSITION_W = TRACK_SEL_W + 1;

  logic                                       first_valid_r;
  result_t                                    first_r;
  logic                                       second_valid_r;
  result_t                                    second_r;
  logic    [TRACK_CANDS-1:0]                  present;
  logic    [TRACK_CANDS-1:0][TRACK_CANDS-1:0] before_r;
  logic    [TRACK_CANDS-1:0][TRACK_CANDS-1:0] before_nxt;

  logic                                       first_valid_nxt;
  logic                                       second_valid_nxt;
  logic                                       claim_valid_nxt;
  logic                                       claim_valid_r;
  claim_t                                     claim_r;
  claim_t                                     claim_nxt;

  logic                                       first_take;
  logic                                       second_take;
  logic                                       out_load;
  logic    [  TRACK_SEL_W:0]                  pick_hits;

  // Compare every pair of keys
  always_comb begin
    before_nxt = '0;
    for (int row = 0; row < TRACK_CANDS; row++) begin
      present[row] = (TRACK_COUNT_W'(row) < first_r.count);
    end
    for (int row = 0; row < TRACK_CANDS; row++) begin
      for (int col = 0; col < TRACK_CANDS; col++) begin
        if (row != col) begin
          before_nxt[row][col] = present[row] && (first_r.order[row] < first_r.order[col]);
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
    claim_nxt.has_cand = (TRACK_COUNT_W'(second_r.rank) < second_r.count);
    pick_hits          = '0;
    for (int slot = 0; slot < TRACK_CANDS; slot++) begin
      position = '0;
      for (int other = 0; other < TRACK_CANDS; other++) begin
        position = position + POSITION_W'(before_r[other][slot]);
      end
      if (TRACK_COUNT_W'(slot) < second_r.count && position == POSITION_W'(second_r.rank)) begin
        claim_nxt.particle = second_r.order[slot][PART_W-1:0];
        claim_nxt.key      = second_r.order[slot][ORDER_W-1:PART_W];
        pick_hits          = pick_hits + 1'b1;
      end
    end
    if (!claim_nxt.has_cand) begin
      claim_nxt.particle = '0;
      claim_nxt.key      = '0;
    end
  end

  // Advance the two stages and the output register
  assign out_load    = second_valid_r && (!claim_valid_r || i_claim_ready);
  assign second_take = first_valid_r && (!second_valid_r || out_load);
  assign first_take  = i_valid && (!first_valid_r || second_take);
  assign o_ready     = !first_valid_r || second_take;

  always_comb begin
    first_valid_nxt  = first_valid_r;
    second_valid_nxt = second_valid_r;
    claim_valid_nxt  = claim_valid_r;
    if (first_take) begin
      first_valid_nxt = 1'b1;
    end else if (second_take) begin
      first_valid_nxt = 1'b0;
    end
    if (second_take) begin
      second_valid_nxt = 1'b1;
    end else if (out_load) begin
      second_valid_nxt = 1'b0;
    end
    if (out_load) begin
      claim_valid_nxt = 1'b1;
    end else if (i_claim_ready) begin
      claim_valid_nxt = 1'b0;
    end
    if (i_flush) begin
      first_valid_nxt  = 1'b0;
      second_valid_nxt = 1'b0;
      claim_valid_nxt  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_valid_r  <= 1'b0;
      second_valid_r <= 1'b0;
      claim_valid_r  <= 1'b0;
    end else begin
      first_valid_r  <= first_valid_nxt;
      second_valid_r <= second_valid_nxt;
      claim_valid_r  <= claim_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (first_take) begin
      first_r <= i_result;
    end
    if (second_take) begin
      second_r <= first_r;
      before_r <= before_nxt;
    end
    if (out_load) begin
      claim_r <= claim_nxt;
    end
  end

  assign o_claim_valid = claim_valid_r;
  assign o_claim       = claim_r;
  assign o_empty       = !first_valid_r && !second_valid_r && !claim_valid_r;
  assign o_empty_nxt   = !first_valid_nxt && !second_valid_nxt && !claim_valid_nxt;

`ifndef SYNTHESIS
  a_claim_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_claim_valid && !i_claim_ready |=> o_claim_valid && $stable(
      o_claim
  ))
  else $error("apv_search_rank claim changed under back-pressure");

  a_empty_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_empty == $past(
      o_empty_nxt
  ))
  else $error("apv_search_rank next empty flag out of step with the stages");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_result.count <= TRACK_COUNT_W'(TRACK_CANDS))
  else $error("apv_search_rank more candidates than slots");

  a_one_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_load && claim_nxt.has_cand |-> pick_hits == (TRACK_SEL_W + 1)'(1))
  else $error("apv_search_rank ranked entry missing");
`endif

endmodule
