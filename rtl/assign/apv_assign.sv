// Claim table and round state

module apv_assign
  import apv_pkg::*;
#(
    parameter int unsigned MAX_TRACKS = 8192,
    parameter int unsigned MAX_PARTICLES = 8192
) (
    input logic i_clk,
    input logic i_rst_n,

    // Table clearing before round 1
    input  logic               i_clear_valid,
    input  logic [COUNT_W-1:0] i_clear_count,
    output logic               o_clear_done,

    // Claims from the search lanes
    input  logic   i_claim_valid,
    output logic   o_claim_ready,
    input  claim_t i_claim,
    output logic   o_applied,

    // Look-ups from the track sequencer
    input  logic        i_lookup_valid,
    output logic        o_lookup_ready,
    input  lookup_req_t i_lookup,
    output logic        o_lookup_rsp_valid,
    output lookup_rsp_t o_lookup_rsp
);

  localparam int unsigned PIDX_W = (MAX_PARTICLES > 1) ? $clog2(MAX_PARTICLES) : 1;
  localparam int unsigned TIDX_W = (MAX_TRACKS > 1) ? $clog2(MAX_TRACKS) : 1;
  localparam int unsigned ENTRY_W = $bits(claim_entry_t);
  localparam int unsigned FLAGS_W = $bits(round_state_t) - RANK_W;
  localparam logic [FLAGS_W-1:0] FLAGS_HOLD = 3'b100;

  // Claim table port
  logic                       table_en;
  logic                       table_we;
  logic         [ PIDX_W-1:0] table_addr;
  claim_entry_t               table_wdata;
  logic         [ENTRY_W-1:0] table_rdata;

  // Round state ports, rank and flags kept apart
  logic                       rank_en;
  logic                       rank_we;
  logic         [ TIDX_W-1:0] rank_addr;
  logic         [ RANK_W-1:0] rank_rdata;
  logic                       flags_en;
  logic                       flags_we;
  logic         [ TIDX_W-1:0] flags_addr;
  logic         [FLAGS_W-1:0] flags_wdata;
  logic         [FLAGS_W-1:0] flags_rdata;

  // Clearing
  logic                       clear_busy_r;
  logic         [ PIDX_W-1:0] clear_index_r;
  logic         [ PIDX_W-1:0] clear_last_r;
  logic                       clear_write;
  logic         [COUNT_W-1:0] clear_count;

  // Claim pipeline: read, compare, apply
  logic                       claim_fire;
  logic                       b_valid_r;
  claim_t                     b_claim_r;
  logic                       b_forward_r;
  claim_entry_t               b_entry;
  logic                       b_win;
  logic                       b_evict;
  logic                       c_valid_r;
  logic         [  TRK_W-1:0] c_track_r;
  logic         [ROUND_W-1:0] c_round_r;
  logic         [ RANK_W-1:0] c_rank_r;
  logic                       c_has_cand_r;
  logic         [ PIDX_W-1:0] c_particle_r;
  logic         [  KEY_W-1:0] c_key_r;
  logic                       c_win_r;
  logic                       c_evict_r;
  logic         [ TIDX_W-1:0] c_victim_r;
  logic                       c_table_we;
  claim_entry_t               c_entry;

  // Eviction writes, two cycles behind the apply stage
  logic                       ev1_valid_r;
  logic         [ TIDX_W-1:0] ev1_track_r;
  logic         [ROUND_W-1:0] ev1_round_r;
  logic                       ev2_valid_r;
  logic         [ TIDX_W-1:0] ev2_track_r;
  logic         [ROUND_W-1:0] ev2_round_r;

  // Look-up pipeline
  logic                       lookup_fire;
  logic                       lk1_valid_r;
  lookup_kind_e               lk1_kind_r;
  logic                       lk_rsp_valid_r;
  lookup_rsp_t                lk_rsp_r;

  assign c_table_we = c_valid_r && c_win_r;
  assign c_entry = '{valid: 1'b1, holder: c_track_r, key: c_key_r};

  // Accept claims while no table write or clearing holds the RAM
  assign o_claim_ready = i_rst_n && !i_clear_valid && !clear_busy_r && !c_table_we;
  assign claim_fire = i_claim_valid && o_claim_ready;

  // Look-ups wait until every claim has been written
  assign o_lookup_ready = i_rst_n && !i_claim_valid && !i_clear_valid && !clear_busy_r
                        && !b_valid_r && !c_valid_r && !ev1_valid_r && !ev2_valid_r;
  assign lookup_fire = i_lookup_valid && o_lookup_ready;

  assign o_clear_done = !clear_busy_r && !i_clear_valid;

  // Clear entries 0 to count-1
  assign clear_count = (i_clear_count > COUNT_W'(MAX_PARTICLES)) ? COUNT_W'(MAX_PARTICLES)
                                                                  : i_clear_count;
  assign clear_write = clear_busy_r && !c_table_we;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_busy_r  <= 1'b0;
      clear_index_r <= '0;
      clear_last_r  <= '0;
    end else if (i_clear_valid) begin
      clear_busy_r  <= (clear_count != '0);
      clear_index_r <= '0;
      clear_last_r  <= PIDX_W'(clear_count - 1'b1);
    end else if (clear_write) begin
      clear_busy_r  <= (clear_index_r != clear_last_r);
      clear_index_r <= clear_index_r + 1'b1;
    end
  end

  // Drive the claim table
  always_comb begin
    table_en    = 1'b0;
    table_we    = 1'b0;
    table_addr  = claim_fire ? i_claim.particle[PIDX_W-1:0] : i_lookup.index[PIDX_W-1:0];
    table_wdata = '0;
    if (c_table_we) begin
      table_en    = 1'b1;
      table_we    = 1'b1;
      table_addr  = c_particle_r;
      table_wdata = c_entry;
    end else if (clear_write) begin
      table_en   = 1'b1;
      table_we   = 1'b1;
      table_addr = clear_index_r;
    end else if (claim_fire) begin
      table_en = i_claim.has_cand;
    end else if (lookup_fire) begin
      table_en = (i_lookup.kind == LOOKUP_HOLDER);
    end
  end

  apv_ram_sp #(
      .DEPTH(MAX_PARTICLES),
      .WIDTH(ENTRY_W)
  ) u_table_ram (
      .i_clk  (i_clk),
      .i_en   (table_en),
      .i_we   (table_we),
      .i_addr (table_addr),
      .i_wdata(table_wdata),
      .o_rdata(table_rdata)
  );

  // Read stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= claim_fire;
    end
  end

  // A claim right behind one on the same particle takes the entry being written
  always_ff @(posedge i_clk) begin
    if (claim_fire) begin
      b_claim_r   <= i_claim;
      b_forward_r <= b_valid_r && b_claim_r.has_cand && (b_claim_r.particle == i_claim.particle);
    end
  end

  // Compare (key, holder) with (key, track)
  always_comb begin
    b_entry = (b_forward_r && c_table_we) ? c_entry : claim_entry_t'(table_rdata);
    b_win = b_claim_r.has_cand
        && (!b_entry.valid || ({b_entry.key, b_entry.holder} > {b_claim_r.key, b_claim_r.track}));
    b_evict = b_win && b_entry.valid;
  end

  // Apply stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
      c_win_r   <= 1'b0;
      c_evict_r <= 1'b0;
    end else begin
      c_valid_r <= b_valid_r;
      c_win_r   <= b_valid_r && b_win;
      c_evict_r <= b_valid_r && b_evict;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      c_track_r    <= b_claim_r.track;
      c_round_r    <= b_claim_r.round;
      c_rank_r     <= b_claim_r.rank;
      c_has_cand_r <= b_claim_r.has_cand;
      c_particle_r <= b_claim_r.particle[PIDX_W-1:0];
      c_key_r      <= b_claim_r.key;
      c_victim_r   <= b_entry.holder[TIDX_W-1:0];
    end
  end

  // Delay the evicted track's flags into the cycle that the table write leaves free
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev1_valid_r <= 1'b0;
      ev2_valid_r <= 1'b0;
    end else begin
      ev1_valid_r <= c_valid_r && c_evict_r;
      ev2_valid_r <= ev1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ev1_track_r <= c_victim_r;
    ev1_round_r <= c_round_r;
    ev2_track_r <= ev1_track_r;
    ev2_round_r <= ev1_round_r;
  end

  // Write the claimant's rank
  always_comb begin
    rank_en   = c_valid_r || (lookup_fire && (i_lookup.kind == LOOKUP_STATE));
    rank_we   = c_valid_r;
    rank_addr = c_valid_r ? c_track_r[TIDX_W-1:0] : i_lookup.index[TIDX_W-1:0];
  end

  // Write the claimant's flags, or the evicted track's flags
  always_comb begin
    flags_en    = 1'b0;
    flags_we    = 1'b0;
    flags_addr  = i_lookup.index[TIDX_W-1:0];
    flags_wdata = '0;
    if (c_valid_r) begin
      flags_en   = 1'b1;
      flags_we   = 1'b1;
      flags_addr = c_track_r[TIDX_W-1:0];
      if (c_win_r) begin
        flags_wdata = FLAGS_HOLD;
      end else begin
        flags_wdata = {
          1'b0, c_has_cand_r && (c_round_r == 2'd1), c_has_cand_r && (c_round_r == 2'd2)
        };
      end
    end else if (ev2_valid_r) begin
      flags_en    = 1'b1;
      flags_we    = 1'b1;
      flags_addr  = ev2_track_r;
      flags_wdata = {1'b0, ev2_round_r == 2'd1, ev2_round_r == 2'd2};
    end else if (lookup_fire) begin
      flags_en = (i_lookup.kind == LOOKUP_STATE);
    end
  end

  apv_ram_sp #(
      .DEPTH(MAX_TRACKS),
      .WIDTH(RANK_W)
  ) u_rank_ram (
      .i_clk  (i_clk),
      .i_en   (rank_en),
      .i_we   (rank_we),
      .i_addr (rank_addr),
      .i_wdata(c_rank_r),
      .o_rdata(rank_rdata)
  );

  apv_ram_sp #(
      .DEPTH(MAX_TRACKS),
      .WIDTH(FLAGS_W)
  ) u_flags_ram (
      .i_clk  (i_clk),
      .i_en   (flags_en),
      .i_we   (flags_we),
      .i_addr (flags_addr),
      .i_wdata(flags_wdata),
      .o_rdata(flags_rdata)
  );

  assign o_applied = (c_valid_r && !c_evict_r) || ev2_valid_r;

  // Answer look-ups two cycles after acceptance
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lk1_valid_r    <= 1'b0;
      lk_rsp_valid_r <= 1'b0;
    end else begin
      lk1_valid_r    <= lookup_fire;
      lk_rsp_valid_r <= lk1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lookup_fire) begin
      lk1_kind_r <= i_lookup.kind;
    end
    if (lk1_valid_r) begin
      lk_rsp_r <= '0;
      if (lk1_kind_r == LOOKUP_STATE) begin
        lk_rsp_r.state <= round_state_t'({rank_rdata, flags_rdata});
      end else begin
        lk_rsp_r.claim <= claim_entry_t'(table_rdata);
      end
    end
  end

  assign o_lookup_rsp_valid = lk_rsp_valid_r;
  assign o_lookup_rsp = lk_rsp_r;

`ifndef SYNTHESIS
  // Ownership checks on a shadow of the RAM writes, small tables only
  localparam bit OWNERSHIP_CHECK = (MAX_PARTICLES <= 64) && (MAX_TRACKS <= 64);

  if (OWNERSHIP_CHECK) begin : g_ownership
    logic [MAX_PARTICLES-1:0]            known_r;
    logic [MAX_PARTICLES-1:0]            held_r;
    logic [MAX_PARTICLES-1:0][TRK_W-1:0] holder_r;
    logic [   MAX_TRACKS-1:0]            flags_known_r;
    logic [   MAX_TRACKS-1:0]            holds_r;
    logic                                shared_holder;
    logic                                holder_unaware;
    logic                                hold_without_particle;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        known_r       <= '0;
        held_r        <= '0;
        holder_r      <= '0;
        flags_known_r <= '0;
        holds_r       <= '0;
      end else begin
        // A clear starts a new linking, so earlier entries and flags no longer count
        if (i_clear_valid) begin
          known_r       <= '0;
          flags_known_r <= '0;
        end
        if (table_en && table_we) begin
          known_r[table_addr]  <= 1'b1;
          held_r[table_addr]   <= table_wdata.valid;
          holder_r[table_addr] <= table_wdata.holder;
        end
        if (flags_en && flags_we) begin
          flags_known_r[flags_addr] <= 1'b1;
          holds_r[flags_addr]       <= flags_wdata[FLAGS_W-1];
        end
      end
    end

    // Find a track that holds two particles, or a holder whose flags say it holds nothing
    always_comb begin
      shared_holder  = 1'b0;
      holder_unaware = 1'b0;
      for (int first = 0; first < MAX_PARTICLES; first++) begin
        for (int second = first + 1; second < MAX_PARTICLES; second++) begin
          if (known_r[first] && held_r[first] && known_r[second] && held_r[second]
              && (holder_r[first] == holder_r[second])) begin
            shared_holder = 1'b1;
          end
        end
        if (known_r[first] && held_r[first]) begin
          if (({1'b0, holder_r[first]} >= (TRK_W + 1)'(MAX_TRACKS))
              || !flags_known_r[holder_r[first][TIDX_W-1:0]]
              || !holds_r[holder_r[first][TIDX_W-1:0]]) begin
            holder_unaware = 1'b1;
          end
        end
      end
    end

    // Find a track whose flags show a hold but that holds no particle
    always_comb begin
      hold_without_particle = 1'b0;
      for (int track = 0; track < MAX_TRACKS; track++) begin
        logic found;
        found = 1'b0;
        for (int part = 0; part < MAX_PARTICLES; part++) begin
          if (known_r[part] && held_r[part] && (holder_r[part] == TRK_W'(track))) begin
            found = 1'b1;
          end
        end
        if (flags_known_r[track] && holds_r[track] && !found
            && !(ev1_valid_r && (ev1_track_r == TIDX_W'(track)))
            && !(ev2_valid_r && (ev2_track_r == TIDX_W'(track)))) begin
          hold_without_particle = 1'b1;
        end
      end
    end

    a_one_particle_per_track :
    assert property (@(posedge i_clk) !i_rst_n || !shared_holder)
    else $error("apv_assign track holds two particles");

    a_holder_holds :
    assert property (@(posedge i_clk) !i_rst_n || !holder_unaware)
    else $error("apv_assign particle held by a track whose flags show no hold");

    a_hold_has_particle :
    assert property (@(posedge i_clk) !i_rst_n || !hold_without_particle)
    else $error("apv_assign track flags show a hold but no particle names it");
  end

`ifndef FORMAL
  a_claim_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_claim_valid && !o_claim_ready |=> i_claim_valid && $stable(
      i_claim
  ))
  else $error("apv_assign claim changed while stalled");

  a_claim_round :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      claim_fire |-> (i_claim.round != '0) && ({1'b0, i_claim.track} < (TRK_W + 1)'(MAX_TRACKS)))
  else $error("apv_assign claim with round 0 or track out of range");

  a_claim_particle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      claim_fire && i_claim.has_cand |-> {1'b0, i_claim.particle} < (PART_W + 1)'(MAX_PARTICLES))
  else $error("apv_assign claim on a particle out of range");

  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear_valid |-> !clear_busy_r && !b_valid_r && !c_valid_r && !ev1_valid_r && !ev2_valid_r)
  else $error("apv_assign clear while claims are in flight");

  a_clear_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear_valid |-> i_clear_count <= COUNT_W'(MAX_PARTICLES))
  else $error("apv_assign clear count past MAX_PARTICLES");

  a_evict_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ev2_valid_r |-> !c_valid_r)
  else $error("apv_assign eviction write met a claim write");

  a_lookup_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_fire |-> ##2 o_lookup_rsp_valid)
  else $error("apv_assign look-up response missing");

  a_lookup_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lookup_rsp_valid |-> $past(
      lookup_fire, 2
  ))
  else $error("apv_assign look-up response without a look-up");

  a_claim_reaches_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claim_fire |-> ##2 c_valid_r)
  else $error("apv_assign claim not applied");

  a_eviction_applied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_valid_r && c_evict_r |-> ##2 ev2_valid_r)
  else $error("apv_assign eviction not applied");
`endif
`endif

endmodule
