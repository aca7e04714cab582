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
  logic                       flags_write_r;
  logic         [ TIDX_W-1:0] flags_addr_r;
  logic         [FLAGS_W-1:0] flags_wdata_r;

  // Clearing
  logic                       clear_busy_r;
  logic         [ PIDX_W-1:0] clear_index_r;
  logic         [ PIDX_W-1:0] clear_last_r;
  logic                       clear_write;
  logic         [COUNT_W-1:0] clear_count;

  // Claim buffer, head and tail
  logic                       claim_fire;
  logic                       claim_ready_r;
  logic                       head_valid_r;
  logic                       head_valid_nxt;
  claim_t                     head_r;
  claim_t                     head_nxt;
  logic                       tail_valid_r;
  logic                       tail_valid_nxt;
  claim_t                     tail_r;
  claim_t                     tail_nxt;

  // Claim pipeline: issue, read, compare, apply
  logic                       issue;
  logic                       table_write_nxt;
  logic                       table_write_r;
  logic                       table_we_r;
  logic                       table_claim_en_r;
  logic         [ PIDX_W-1:0] table_claim_addr_r;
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
  logic         [ PIDX_W-1:0] c_particle_r;
  logic         [  KEY_W-1:0] c_key_r;
  logic                       c_evict_r;
  logic         [ TIDX_W-1:0] c_victim_r;
  claim_entry_t               c_entry;

  // Eviction writes, two cycles behind the apply stage
  logic                       ev1_valid_r;
  logic         [ TIDX_W-1:0] ev1_track_r;
  logic         [ROUND_W-1:0] ev1_round_r;
  logic                       ev2_valid_r;
  logic         [ TIDX_W-1:0] ev2_track_r;

  // Look-up pipeline
  logic                       lookup_ready_r;
  logic                       lookup_ready_nxt;
  logic                       clear_busy_nxt;
  logic         [ PIDX_W-1:0] clear_index_nxt;
  logic                       lookup_fire;
  logic                       lk1_valid_r;
  lookup_kind_e               lk1_kind_r;
  logic                       lk_rsp_valid_r;
  lookup_rsp_t                lk_rsp_r;

  assign c_entry = '{valid: 1'b1, holder: c_track_r, key: c_key_r};

  // Both readies are flops, so neither the table read data nor the other units' handshakes
  // reach them in the same cycle. The reset term only keeps them low while in reset.
  assign o_claim_ready = i_rst_n && claim_ready_r;
  assign claim_fire = i_claim_valid && o_claim_ready;

  assign o_lookup_ready = i_rst_n && lookup_ready_r;
  assign lookup_fire = i_lookup_valid && o_lookup_ready;

  assign o_clear_done = !clear_busy_r && !i_clear_valid;

  // Clear entries 0 to count-1
  assign clear_count = (i_clear_count > COUNT_W'(MAX_PARTICLES)) ? COUNT_W'(MAX_PARTICLES)
                                                                  : i_clear_count;
  assign clear_write = clear_busy_r && !table_write_r;

  always_comb begin
    clear_busy_nxt  = clear_busy_r;
    clear_index_nxt = clear_index_r;
    if (i_clear_valid) begin
      clear_busy_nxt  = (clear_count != '0);
      clear_index_nxt = '0;
    end else if (clear_write) begin
      clear_busy_nxt  = (clear_index_r != clear_last_r);
      clear_index_nxt = clear_index_r + 1'b1;
    end
  end

  // Issue the head claim when no write or clearing holds the table
  assign issue = head_valid_r && !table_write_r && !clear_busy_r;

  // Queue accepted claims in two entries
  always_comb begin
    head_valid_nxt = head_valid_r;
    head_nxt       = head_r;
    tail_valid_nxt = tail_valid_r;
    tail_nxt       = tail_r;
    if (issue) begin
      head_valid_nxt = tail_valid_r;
      head_nxt       = tail_r;
      tail_valid_nxt = 1'b0;
    end
    if (claim_fire) begin
      if (!head_valid_nxt) begin
        head_valid_nxt = 1'b1;
        head_nxt       = i_claim;
      end else begin
        tail_valid_nxt = 1'b1;
        tail_nxt       = i_claim;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r  <= 1'b0;
      tail_valid_r  <= 1'b0;
      claim_ready_r <= 1'b1;
    end else begin
      head_valid_r  <= head_valid_nxt;
      tail_valid_r  <= tail_valid_nxt;
      claim_ready_r <= !tail_valid_nxt && !clear_busy_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
    tail_r <= tail_nxt;
  end

  // Let look-ups in only when no claim is queued, in flight or waiting to write its flags
  always_comb begin
    lookup_ready_nxt = !head_valid_nxt && !issue && !b_valid_r && !(c_valid_r && c_evict_r)
                     && !ev1_valid_r && !clear_busy_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_ready_r <= 1'b1;
    end else begin
      lookup_ready_r <= lookup_ready_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_busy_r  <= 1'b0;
      clear_index_r <= '0;
      clear_last_r  <= '0;
    end else begin
      clear_busy_r  <= clear_busy_nxt;
      clear_index_r <= clear_index_nxt;
      if (i_clear_valid) begin
        clear_last_r <= PIDX_W'(clear_count - 1'b1);
      end
    end
  end

  // Choose the next cycle's write, clearing or claim read a cycle early. The table pins then
  // come from flops through one mux, because they load all the macros of the table.
  assign table_write_nxt = b_valid_r && b_win;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_we_r       <= 1'b0;
      table_claim_en_r <= 1'b0;
    end else begin
      table_we_r <= table_write_nxt || clear_busy_nxt;
      table_claim_en_r <= table_write_nxt || clear_busy_nxt || (head_valid_nxt && head_nxt.has_cand);
    end
  end

  always_ff @(posedge i_clk) begin
    if (table_write_nxt) begin
      table_claim_addr_r <= b_claim_r.particle[PIDX_W-1:0];
    end else if (clear_busy_nxt) begin
      table_claim_addr_r <= clear_index_nxt;
    end else begin
      table_claim_addr_r <= head_nxt.particle[PIDX_W-1:0];
    end
  end

  // Drive the claim table
  assign table_en = table_claim_en_r || (lookup_fire && (i_lookup.kind == LOOKUP_HOLDER));
  assign table_we = table_we_r;
  assign table_addr = table_claim_en_r ? table_claim_addr_r : i_lookup.index[PIDX_W-1:0];
  assign table_wdata = table_write_r ? c_entry : '0;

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
      b_valid_r <= issue;
    end
  end

  // A claim right behind one on the same particle takes the entry being written
  always_ff @(posedge i_clk) begin
    if (issue) begin
      b_claim_r   <= head_r;
      b_forward_r <= b_valid_r && b_claim_r.has_cand && (b_claim_r.particle == head_r.particle);
    end
  end

  // Compare (key, holder) with (key, track)
  always_comb begin
    b_entry = (b_forward_r && table_write_r) ? c_entry : claim_entry_t'(table_rdata);
    b_win = b_claim_r.has_cand
        && (!b_entry.valid || ({b_entry.key, b_entry.holder} > {b_claim_r.key, b_claim_r.track}));
    b_evict = b_win && b_entry.valid;
  end

  // Apply stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r     <= 1'b0;
      c_evict_r     <= 1'b0;
      table_write_r <= 1'b0;
    end else begin
      c_valid_r     <= b_valid_r;
      c_evict_r     <= b_valid_r && b_evict;
      table_write_r <= table_write_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      c_track_r    <= b_claim_r.track;
      c_round_r    <= b_claim_r.round;
      c_rank_r     <= b_claim_r.rank;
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
  end

  // Write the claimant's rank
  always_comb begin
    rank_en   = c_valid_r || (lookup_fire && (i_lookup.kind == LOOKUP_STATE));
    rank_we   = c_valid_r;
    rank_addr = c_valid_r ? c_track_r[TIDX_W-1:0] : i_lookup.index[TIDX_W-1:0];
  end

  // Prepare the claimant's flags, or the evicted track's flags, a cycle before the write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flags_write_r <= 1'b0;
    end else begin
      flags_write_r <= b_valid_r || ev1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_valid_r) begin
      flags_addr_r <= b_claim_r.track[TIDX_W-1:0];
      if (b_win) begin
        flags_wdata_r <= FLAGS_HOLD;
      end else begin
        flags_wdata_r <= {
          1'b0,
          b_claim_r.has_cand && (b_claim_r.round == 2'd1),
          b_claim_r.has_cand && (b_claim_r.round == 2'd2)
        };
      end
    end else begin
      flags_addr_r  <= ev1_track_r;
      flags_wdata_r <= {1'b0, ev1_round_r == 2'd1, ev1_round_r == 2'd2};
    end
  end

  // Write the flags, or read them for a look-up
  assign flags_en = flags_write_r || (lookup_fire && (i_lookup.kind == LOOKUP_STATE));
  assign flags_we = flags_write_r;
  assign flags_addr = flags_write_r ? flags_addr_r : i_lookup.index[TIDX_W-1:0];
  assign flags_wdata = flags_wdata_r;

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
      i_clear_valid |-> !clear_busy_r && !head_valid_r && !b_valid_r && !c_valid_r && !ev1_valid_r
                        && !ev2_valid_r)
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> ##2 c_valid_r)
  else $error("apv_assign claim not applied");

  a_table_write_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      table_write_r |-> table_en && table_we && (table_addr == c_particle_r))
  else $error("apv_assign claim write not on the table port");

  a_table_clear_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clear_busy_r && !table_write_r |-> table_en && table_we && (table_addr == clear_index_r))
  else $error("apv_assign clearing write not on the table port");

  a_table_read_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> !table_we && (table_en == head_r.has_cand)
                && (!head_r.has_cand || (table_addr == head_r.particle[PIDX_W-1:0])))
  else $error("apv_assign claim read not on the table port");

  a_flags_write_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flags_write_r == (c_valid_r || ev2_valid_r))
  else $error("apv_assign flags write out of step with the apply stage");

  a_flags_write_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flags_write_r |-> flags_addr == (c_valid_r ? c_track_r[TIDX_W-1:0] : ev2_track_r))
  else $error("apv_assign flags written to the wrong track");

  a_buffer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_valid_r |-> head_valid_r)
  else $error("apv_assign claim buffer tail without head");

  a_buffer_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claim_fire |-> !tail_valid_r || issue)
  else $error("apv_assign claim accepted into a full buffer");

  a_issue_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !lookup_fire && !table_we)
  else $error("apv_assign claim read met a look-up or a table write");

  a_lookup_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lookup_fire |-> !head_valid_r && !b_valid_r && !c_valid_r && !ev2_valid_r && !table_we)
  else $error("apv_assign look-up met a claim in flight");

  a_eviction_applied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c_valid_r && c_evict_r |-> ##2 ev2_valid_r)
  else $error("apv_assign eviction not applied");
`endif
`endif

endmodule
