// Claim ownership proof harness

module apv_assign_formal
  import apv_pkg::*;
#(
    parameter int unsigned TRACKS = 8,
    parameter int unsigned PARTICLES = 8,
    parameter int unsigned TRACKS_PER_WORD = 4,
    parameter int unsigned KEY_BITS = DIST_W
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_clear_valid,
    input logic        [COUNT_W-1:0] i_clear_count,
    input logic                      i_abort,
    input logic                      i_claim_valid,
    input claim_t                    i_claim,
    input logic                      i_lookup_valid,
    input lookup_req_t               i_lookup,
    input logic                      i_next_round
);

  localparam int unsigned TIDX_W = $clog2(TRACKS);
  localparam int unsigned PIDX_W = $clog2(PARTICLES);
  localparam int unsigned WORDS = TRACKS / TRACKS_PER_WORD;
  localparam int unsigned WIDX_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned STATE_W = $bits(round_state_t);

  logic                                         clear_done;
  logic                                         claim_ready;
  logic                                         applied;
  logic                                         lookup_ready;
  logic                                         lookup_rsp_valid;
  lookup_rsp_t                                  lookup_rsp;
  logic        [       COUNT_W-1:0]             held_count;

  // Environment state
  logic                                         first_r = 1'b1;
  logic                                         cleared_r;
  logic                                         clearing_r;
  logic        [       ROUND_W-1:0]             round_r;
  logic        [        TRACKS-1:0]             claimed_r;
  logic        [        TRACKS-1:0]             permit_r;
  logic        [               3:0]             inflight_r;
  logic        [LOOKUP_LATENCY-1:0]             lookup_valid_r;
  logic        [LOOKUP_LATENCY-1:0][TIDX_W-1:0] lookup_track_r;
  logic        [        TRACKS-1:0]             round1_claimed_r;
  logic        [        TRACKS-1:0]             round2_claimed_r;
  logic                                         claim_fire;
  logic                                         claim_keep;
  logic                                         lookup_fire;
  logic                                         idle;
  logic                                         claim_allowed;
  logic        [        TIDX_W-1:0]             claim_track;

  apv_assign #(
      .MAX_TRACKS     (TRACKS),
      .MAX_PARTICLES  (PARTICLES),
      .TRACKS_PER_WORD(TRACKS_PER_WORD)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear_valid     (i_clear_valid),
      .i_clear_count     (i_clear_count),
      .o_clear_done      (clear_done),
      .i_abort           (i_abort),
      .i_claim_valid     (i_claim_valid),
      .o_claim_ready     (claim_ready),
      .i_claim           (i_claim),
      .o_applied         (applied),
      .o_held_count      (held_count),
      .i_lookup_valid    (i_lookup_valid),
      .o_lookup_ready    (lookup_ready),
      .i_lookup          (i_lookup),
      .o_lookup_rsp_valid(lookup_rsp_valid),
      .o_lookup_rsp      (lookup_rsp)
  );

  assign claim_fire = i_claim_valid && claim_ready;
  assign claim_keep = claim_fire && !i_abort;
  assign lookup_fire = i_lookup_valid && lookup_ready;
  assign idle = (inflight_r == '0) && (lookup_valid_r == '0);
  assign claim_track = i_claim.track[TIDX_W-1:0];

  // Round 1 admits every track once, later rounds only tracks whose state asked for them
  assign claim_allowed = cleared_r && clear_done && !claimed_r[claim_track]
      && ((round_r == 2'd1) || permit_r[claim_track]);

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // Wait for one clear to finish before the next
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r <= 1'b0;
    end else begin
      clearing_r <= i_clear_valid || (clearing_r && !clear_done);
    end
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
      lookup_valid_r   <= '0;
      lookup_track_r   <= '0;
    end else begin
      inflight_r <= inflight_r + {3'd0, claim_keep} - {3'd0, applied};
      lookup_valid_r <= {
        lookup_valid_r[LOOKUP_LATENCY-2:0], lookup_fire && (i_lookup.kind == LOOKUP_STATE)
      };
      lookup_track_r <= {lookup_track_r[LOOKUP_LATENCY-2:0], i_lookup.index[TIDX_W-1:0]};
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
        if (lookup_valid_r[LOOKUP_LATENCY-1] && lookup_rsp_valid && !lookup_rsp.state.holds
            && !claimed_r[lookup_track_r[LOOKUP_LATENCY-1]]
            && !(claim_fire && (claim_track == lookup_track_r[LOOKUP_LATENCY-1]))) begin
          if ((round_r == 2'd2 && lookup_rsp.state.pend2)
              || (round_r == 2'd3 && lookup_rsp.state.pend3)) begin
            permit_r[lookup_track_r[LOOKUP_LATENCY-1]] <= 1'b1;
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
      !i_clear_valid || (idle && !clearing_r && !i_claim_valid && !i_lookup_valid
                         && (i_clear_count == COUNT_W'(PARTICLES))));

  m_round_idle :
  assume property (@(posedge i_clk)
      !i_next_round || (idle && !i_claim_valid && !i_lookup_valid && !i_clear_valid
                        && (round_r != 2'd3)));

  m_claim_legal :
  assume property (@(posedge i_clk)
      !i_claim_valid || (claim_ready && claim_allowed && (i_claim.round == round_r)
                         && (i_claim.track < TRK_W'(TRACKS))
                         && ({1'b0, i_claim.key[DIST_W-1:0]} < (DIST_W + 1)'(1 << KEY_BITS))
                         && (i_claim.particle < PART_W'(PARTICLES))));

  m_lookup_legal :
  assume property (@(posedge i_clk)
      !i_lookup_valid || (lookup_ready && ((i_lookup.kind == LOOKUP_STATE)
                                           ? (i_lookup.index < PART_W'(TRACKS))
                                           : (i_lookup.index < PART_W'(PARTICLES)))));

  // Show that the assumptions leave every round reachable
  c_round2_claim :
  cover property (@(posedge i_clk) i_rst_n && (round_r == 2'd2) && claim_fire && applied);

  c_round3_claim :
  cover property (@(posedge i_clk) i_rst_n && (round_r == 2'd3) && claim_fire);

  c_third_claim :
  cover property (@(posedge i_clk) i_rst_n && (round_r == 2'd3) && claim_fire
                  && round1_claimed_r[claim_track] && round2_claimed_r[claim_track]);

  // Show that a claim can be dropped by an abort while earlier ones are still in flight
  c_claim_dropped :
  cover property (@(posedge i_clk) i_rst_n && claim_fire && i_abort && (inflight_r != '0));

  // Show that forwarding meets both the claim table and a packed word
  c_entry_forward :
  cover property (@(posedge i_clk) i_rst_n && u_dut.stage_r[2] && u_dut.entry_last_valid_r
                  && (u_dut.entry_last_particle_r == u_dut.read2_r.particle[PIDX_W-1:0]));

  c_victim_word_shared :
  cover property (@(posedge i_clk) i_rst_n && u_dut.stage_r[6] && u_dut.victim_r[6].valid
                  && u_dut.word_last_valid_r
                  && (u_dut.word_last_index_r
                      == WIDX_W'(u_dut.victim_r[6].track / TRACKS_PER_WORD))
                  && (u_dut.word_last_r != u_dut.state_rdata));

  c_claimant_after_victim :
  cover property (@(posedge i_clk) i_rst_n && u_dut.stage_r[2] && u_dut.stage_r[6]);

  // Effective RAM contents: the word in memory, or the write registered for it
  logic [PARTICLES-1:0][   $bits(claim_entry_t)-1:0] table_word;
  logic [    WORDS-1:0][TRACKS_PER_WORD*STATE_W-1:0] state_word;

  always_comb begin
    for (int part = 0; part < PARTICLES; part++) begin
      table_word[part] = u_dut.u_table_ram.g_array.mem[part];
      if (u_dut.u_table_ram.g_array.request_en && u_dut.u_table_ram.g_array.request_we
          && (u_dut.u_table_ram.g_array.request_addr == PIDX_W'(part))) begin
        table_word[part] = u_dut.u_table_ram.g_array.request_wdata;
      end
    end
    for (int word = 0; word < WORDS; word++) begin
      state_word[word] = u_dut.u_state_ram.g_array.mem[word];
      if (u_dut.u_state_ram.g_array.request_en && u_dut.u_state_ram.g_array.request_we
          && (u_dut.u_state_ram.g_array.request_addr == WIDX_W'(word))) begin
        state_word[word] = u_dut.u_state_ram.g_array.request_wdata;
      end
    end
  end

  // Invariants that make the ownership properties inductive
  logic table_shadow_wrong;
  logic state_shadow_wrong;
  logic word_last_wrong;
  logic entry_last_wrong;
  logic unclaimed_holds;
  logic [TIDX_W-1:0] write_target;
  logic write_pending;

  assign write_pending = u_dut.stage_r[3] || (u_dut.stage_r[7] && u_dut.victim_r[7].valid);
  assign write_target = u_dut.stage_r[3] ? u_dut.entry_last_r.holder[TIDX_W-1:0]
                                         : u_dut.victim_r[7].track;

  always_comb begin
    claim_entry_t entry;
    table_shadow_wrong = 1'b0;
    state_shadow_wrong = 1'b0;
    word_last_wrong = 1'b0;
    entry_last_wrong = 1'b0;
    unclaimed_holds = 1'b0;
    for (int part = 0; part < PARTICLES; part++) begin
      entry = claim_entry_t'(table_word[part]);
      if (u_dut.g_ownership.known_r[part]
          && ((entry.valid != u_dut.g_ownership.held_r[part])
              || (entry.valid && (entry.holder != u_dut.g_ownership.holder_r[part])))) begin
        table_shadow_wrong = 1'b1;
      end
      // A track that may still claim in this round holds nothing
      if (u_dut.g_ownership.known_r[part] && u_dut.g_ownership.held_r[part]
          && (u_dut.g_ownership.holder_r[part] < TRK_W'(TRACKS))
          && (((round_r == 2'd1) && !claimed_r[u_dut.g_ownership.holder_r[part][TIDX_W-1:0]])
              || permit_r[u_dut.g_ownership.holder_r[part][TIDX_W-1:0]])) begin
        unclaimed_holds = 1'b1;
      end
    end
    for (int track = 0; track < TRACKS; track++) begin
      if ((round_r == 2'd0) || (permit_r[track] && claimed_r[track])) begin
        unclaimed_holds = 1'b1;
      end
      if (u_dut.g_ownership.state_known_r[track] && !u_dut.g_ownership.written_r[track]) begin
        state_shadow_wrong = 1'b1;
      end
      if (u_dut.g_ownership.written_r[track]
          && (state_word[track/TRACKS_PER_WORD][(track%TRACKS_PER_WORD)*STATE_W+:STATE_W]
              != u_dut.g_ownership.state_r[track])) begin
        state_shadow_wrong = 1'b1;
      end
      if (u_dut.word_last_valid_r && u_dut.g_ownership.written_r[track]
          && (u_dut.word_last_index_r == WIDX_W'(track / TRACKS_PER_WORD))
          && !(write_pending && (write_target == TIDX_W'(track)))
          && (u_dut.word_last_r[(track%TRACKS_PER_WORD)*STATE_W+:STATE_W]
              != u_dut.g_ownership.state_r[track])) begin
        word_last_wrong = 1'b1;
      end
    end
    if (u_dut.entry_last_valid_r && !u_dut.entry_last_r.valid) begin
      entry_last_wrong = 1'b1;
    end
    if (u_dut.entry_last_valid_r && !u_dut.stage_r[3]
        && (!u_dut.g_ownership.known_r[u_dut.entry_last_particle_r]
            || !u_dut.g_ownership.held_r[u_dut.entry_last_particle_r]
            || (u_dut.g_ownership.holder_r[u_dut.entry_last_particle_r]
                != u_dut.entry_last_r.holder))) begin
      entry_last_wrong = 1'b1;
    end
  end

  a_table_shadow :
  assert property (@(posedge i_clk) !i_rst_n || !table_shadow_wrong);

  a_state_shadow :
  assert property (@(posedge i_clk) !i_rst_n || !state_shadow_wrong);

  a_word_last :
  assert property (@(posedge i_clk) !i_rst_n || !word_last_wrong);

  a_entry_last :
  assert property (@(posedge i_clk) !i_rst_n || !entry_last_wrong);

  a_unclaimed_holds :
  assert property (@(posedge i_clk) !i_rst_n || !unclaimed_holds);

  // Every claim in flight follows the protocol, and its track holds nothing before it applies
  logic   [5:0] flight_valid;
  claim_t [5:0] flight_claim;
  logic         flight_wrong;
  logic         victim_wrong;

  assign flight_valid = {
    u_dut.head_valid_r,
    u_dut.tail_valid_r,
    u_dut.stage_r[1],
    u_dut.stage_r[2],
    u_dut.stage_r[3],
    1'b0
  };
  assign flight_claim = {
    u_dut.head_r,
    u_dut.tail_r,
    u_dut.read1_r,
    u_dut.read2_r,
    claim_t'({u_dut.entry_last_r.holder, round_r, 2'd0, 1'b0, PART_W'(0), KEY_W'(0)}),
    claim_t'('0)
  };

  always_comb begin
    flight_wrong = 1'b0;
    for (int first = 1; first < 6; first++) begin
      if (flight_valid[first]) begin
        if ((flight_claim[first].track >= TRK_W'(TRACKS))
            || !claimed_r[flight_claim[first].track[TIDX_W-1:0]]
            || (flight_claim[first].round != round_r)) begin
          flight_wrong = 1'b1;
        end
        if ((first > 1) && flight_claim[first].has_cand
            && ((flight_claim[first].particle >= PART_W'(PARTICLES))
                || ({1'b0, flight_claim[first].key[DIST_W-1:0]}
                    >= (DIST_W + 1)'(1 << KEY_BITS)))) begin
          flight_wrong = 1'b1;
        end
        for (int second = 1; second < first; second++) begin
          if (flight_valid[second] && (flight_claim[second].track == flight_claim[first].track)) begin
            flight_wrong = 1'b1;
          end
        end
        for (int part = 0; part < PARTICLES; part++) begin
          if (u_dut.g_ownership.known_r[part] && u_dut.g_ownership.held_r[part]
              && (u_dut.g_ownership.holder_r[part] == flight_claim[first].track)) begin
            flight_wrong = 1'b1;
          end
        end
      end
    end
  end

  // A victim keeps its particle up to the table write and its hold up to its own write
  always_comb begin
    victim_wrong = 1'b0;
    for (int stage = 3; stage < 8; stage++) begin
      if (u_dut.victim_r[stage].valid) begin
        if (!u_dut.stage_r[stage] || (u_dut.victim_r[stage].round != round_r)
            || !u_dut.g_ownership.state_known_r[u_dut.victim_r[stage].track]
            || !u_dut.g_ownership.state_r[u_dut.victim_r[stage].track].holds) begin
          victim_wrong = 1'b1;
        end
        if (stage == 3) begin
          if (!u_dut.apply_win_r || !u_dut.g_ownership.known_r[u_dut.apply_particle_r]
              || !u_dut.g_ownership.held_r[u_dut.apply_particle_r]
              || (u_dut.g_ownership.holder_r[u_dut.apply_particle_r]
                  != TRK_W'(u_dut.victim_r[stage].track))) begin
            victim_wrong = 1'b1;
          end
        end else begin
          for (int part = 0; part < PARTICLES; part++) begin
            if (u_dut.g_ownership.known_r[part] && u_dut.g_ownership.held_r[part]
                && (u_dut.g_ownership.holder_r[part] == TRK_W'(u_dut.victim_r[stage].track))) begin
              victim_wrong = 1'b1;
            end
          end
        end
      end
    end
  end

  // Claims issue on even cycles only, so stages in flight share one parity
  logic parity_wrong;

  always_comb begin
    parity_wrong = 1'b0;
    for (int stage = 1; stage < 8; stage++) begin
      if (u_dut.stage_r[stage] && (u_dut.even_r != ((stage % 2) == 0))) begin
        parity_wrong = 1'b1;
      end
    end
  end

  a_parity :
  assert property (@(posedge i_clk) !i_rst_n || !parity_wrong);

  a_flight :
  assert property (@(posedge i_clk) !i_rst_n || !flight_wrong);

  a_victim :
  assert property (@(posedge i_clk) !i_rst_n || !victim_wrong);

  // Clearing writes entries in order, and claims wait for it
  logic clear_wrong;

  always_comb begin
    clear_wrong = 1'b0;
    for (int part = 0; part < PARTICLES; part++) begin
      if (u_dut.clear_busy_r
          && ((u_dut.g_ownership.known_r[part] != (PIDX_W'(part) < u_dut.clear_index_r))
              || (u_dut.g_ownership.known_r[part] && u_dut.g_ownership.held_r[part]))) begin
        clear_wrong = 1'b1;
      end
      if (cleared_r && !u_dut.clear_busy_r && !u_dut.g_ownership.known_r[part]) begin
        clear_wrong = 1'b1;
      end
    end
    if ((u_dut.clear_busy_r || !cleared_r) && ((held_count != '0) || (inflight_r != '0))) begin
      clear_wrong = 1'b1;
    end
    if (u_dut.clear_busy_r && (!clearing_r || !cleared_r)) begin
      clear_wrong = 1'b1;
    end
    if (u_dut.clear_busy_r && (u_dut.clear_last_r != PIDX_W'(PARTICLES - 1))) begin
      clear_wrong = 1'b1;
    end
  end

  a_clear_order :
  assert property (@(posedge i_clk) !i_rst_n || !clear_wrong);

  // Bookkeeping of the harness itself
  a_applied_counted :
  assert property (@(posedge i_clk) !i_rst_n || (inflight_r != 4'd0) || !applied);

  a_inflight_bound :
  assert property (@(posedge i_clk) !i_rst_n || (inflight_r <= 4'd6));

  // Count every accepted claim in the buffer or in a pipeline stage until it is applied
  a_inflight_exact :
  assert property (@(posedge i_clk) !i_rst_n || (inflight_r == 4'($countones(
      {u_dut.head_valid_r, u_dut.tail_valid_r, u_dut.stage_r}
  ))));

endmodule
