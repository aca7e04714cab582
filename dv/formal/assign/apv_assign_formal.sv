// Claim ownership proof harness

module apv_assign_formal
  import apv_pkg::*;
#(
    parameter int unsigned TRACKS = 8,
    parameter int unsigned PARTICLES = 8,
    parameter int unsigned KEY_BITS = KEY_W
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_clear_valid,
    input logic        [COUNT_W-1:0] i_clear_count,
    input logic                      i_claim_valid,
    input claim_t                    i_claim,
    input logic                      i_lookup_valid,
    input lookup_req_t               i_lookup,
    input logic                      i_next_round
);

  localparam int unsigned TIDX_W = $clog2(TRACKS);
  localparam int unsigned PIDX_W = $clog2(PARTICLES);

  logic                      clear_done;
  logic                      claim_ready;
  logic                      applied;
  logic                      lookup_ready;
  logic                      lookup_rsp_valid;
  lookup_rsp_t               lookup_rsp;

  // Environment state
  logic                      first_r = 1'b1;
  logic                      cleared_r;
  logic        [ROUND_W-1:0] round_r;
  logic        [ TRACKS-1:0] claimed_r;
  logic        [ TRACKS-1:0] permit_r;
  logic        [        3:0] inflight_r;
  logic                      lookup1_valid_r;
  logic                      lookup2_valid_r;
  logic        [ TIDX_W-1:0] lookup1_track_r;
  logic        [ TIDX_W-1:0] lookup2_track_r;
  logic        [ TRACKS-1:0] round1_claimed_r;
  logic        [ TRACKS-1:0] round2_claimed_r;
  logic                      claim_fire;
  logic                      lookup_fire;
  logic                      idle;
  logic                      claim_allowed;
  logic        [ TIDX_W-1:0] claim_track;

  apv_assign #(
      .MAX_TRACKS   (TRACKS),
      .MAX_PARTICLES(PARTICLES)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear_valid     (i_clear_valid),
      .i_clear_count     (i_clear_count),
      .o_clear_done      (clear_done),
      .i_claim_valid     (i_claim_valid),
      .o_claim_ready     (claim_ready),
      .i_claim           (i_claim),
      .o_applied         (applied),
      .i_lookup_valid    (i_lookup_valid),
      .o_lookup_ready    (lookup_ready),
      .i_lookup          (i_lookup),
      .o_lookup_rsp_valid(lookup_rsp_valid),
      .o_lookup_rsp      (lookup_rsp)
  );

  assign claim_fire = i_claim_valid && claim_ready;
  assign lookup_fire = i_lookup_valid && lookup_ready;
  assign idle = (inflight_r == '0) && !lookup1_valid_r && !lookup2_valid_r;
  assign claim_track = i_claim.track[TIDX_W-1:0];

  // Round 1 admits every track once, later rounds only tracks whose state asked for them
  assign claim_allowed = cleared_r && clear_done && !claimed_r[claim_track]
      && ((round_r == 2'd1) || permit_r[claim_track]);

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // Follow the linking protocol
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cleared_r        <= 1'b0;
      round1_claimed_r <= '0;
      round2_claimed_r <= '0;
      round_r          <= 2'd1;
      claimed_r        <= '0;
      permit_r         <= '0;
      inflight_r       <= '0;
      lookup1_valid_r  <= 1'b0;
      lookup2_valid_r  <= 1'b0;
      lookup1_track_r  <= '0;
      lookup2_track_r  <= '0;
    end else begin
      inflight_r <= inflight_r + {3'd0, claim_fire} - {3'd0, applied};
      lookup1_valid_r <= lookup_fire && (i_lookup.kind == LOOKUP_STATE);
      lookup1_track_r <= i_lookup.index[TIDX_W-1:0];
      lookup2_valid_r <= lookup1_valid_r;
      lookup2_track_r <= lookup1_track_r;
      if (claim_fire && (round_r == 2'd1)) round1_claimed_r[claim_track] <= 1'b1;
      if (claim_fire && (round_r == 2'd2)) round2_claimed_r[claim_track] <= 1'b1;
      if (i_clear_valid) begin
        round1_claimed_r <= '0;
        round2_claimed_r <= '0;
        cleared_r <= 1'b1;
        round_r <= 2'd1;
        claimed_r <= '0;
        permit_r <= '0;
      end else if (i_next_round) begin
        round_r   <= round_r + 1'b1;
        claimed_r <= '0;
        permit_r  <= '0;
      end else begin
        if (claim_fire) begin
          claimed_r[claim_track] <= 1'b1;
          permit_r[claim_track]  <= 1'b0;
        end
        if (lookup2_valid_r && lookup_rsp_valid && !lookup_rsp.state.holds) begin
          if ((round_r == 2'd2 && lookup_rsp.state.pend2)
              || (round_r == 2'd3 && lookup_rsp.state.pend3)) begin
            permit_r[lookup2_track_r] <= 1'b1;
          end
        end
      end
    end
  end

  // Reset first, then a free mix of clears, rounds, claims and look-ups
  m_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);

  m_clear_idle :
  assume property (@(posedge i_clk)
      !i_clear_valid || (idle && !i_claim_valid && !i_lookup_valid
                         && (i_clear_count == COUNT_W'(PARTICLES))));

  m_round_idle :
  assume property (@(posedge i_clk)
      !i_next_round || (idle && !i_claim_valid && !i_lookup_valid && !i_clear_valid
                        && (round_r != 2'd3)));

  m_claim_legal :
  assume property (@(posedge i_clk)
      !i_claim_valid || (claim_ready && claim_allowed && (i_claim.round == round_r)
                         && (i_claim.track < TRK_W'(TRACKS))
                         && ({1'b0, i_claim.key} < (KEY_W + 1)'(1 << KEY_BITS))
                         && (i_claim.particle < PART_W'(PARTICLES))));

  m_lookup_legal :
  assume property (@(posedge i_clk)
      !i_lookup_valid || (lookup_ready && (i_lookup.index < PART_W'(PARTICLES))));

  // Show that the assumptions leave every round reachable
  c_round2_claim :
  cover property (@(posedge i_clk) i_rst_n && (round_r == 2'd2) && claim_fire && applied);

  c_round3_claim :
  cover property (@(posedge i_clk) i_rst_n && (round_r == 2'd3) && claim_fire);

  c_third_claim :
  cover property (@(posedge i_clk) i_rst_n && (round_r == 2'd3) && claim_fire
                  && round1_claimed_r[claim_track] && round2_claimed_r[claim_track]);

  // Bookkeeping of the harness itself
  a_applied_counted :
  assert property (@(posedge i_clk) !i_rst_n || (inflight_r != 4'd0) || !applied);

  a_inflight_bound :
  assert property (@(posedge i_clk) !i_rst_n || (inflight_r <= 4'd6));

endmodule
