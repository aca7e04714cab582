// Claim table and round state

module apv_assign
  import apv_pkg::*;
#(
    parameter int unsigned MAX_TRACKS = 8192,
    parameter int unsigned MAX_PARTICLES = 8192,
    parameter int unsigned TRACKS_PER_WORD = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Table clearing before round 1
    input  logic               i_clear_valid,
    input  logic [COUNT_W-1:0] i_clear_count,
    output logic               o_clear_done,

    // Claims from the search lanes, dropped while the linking is aborted
    input  logic                 i_abort,
    input  logic                 i_claim_valid,
    output logic                 o_claim_ready,
    input  claim_t               i_claim,
    output logic                 o_applied,
    output logic   [COUNT_W-1:0] o_held_count,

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
  localparam int unsigned STATE_W = $bits(round_state_t);
  localparam int unsigned FIELD_W = $clog2(TRACKS_PER_WORD);
  localparam int unsigned WORDS = MAX_TRACKS / TRACKS_PER_WORD;
  localparam int unsigned WORD_W = TRACKS_PER_WORD * STATE_W;
  localparam int unsigned WIDX_W = (WORDS > 1) ? $clog2(WORDS) : 1;

  // Claim pipeline stages, counted in cycles after issue. Every read of either RAM is presented
  // on an even cycle and every write on an odd one, so a claim fits in one two-cycle slot.
  localparam int unsigned STAGES = 8;
  localparam int unsigned STAGE_DECIDE = 2;
  localparam int unsigned STAGE_APPLY = 3;
  localparam int unsigned STAGE_VICTIM_READ = 4;
  localparam int unsigned STAGE_VICTIM_MERGE = 6;
  localparam int unsigned STAGE_VICTIM_WRITE = 7;

  typedef logic [WORD_W-1:0] word_t;

  typedef struct packed {
    logic               valid;
    logic [TIDX_W-1:0]  track;
    logic [ROUND_W-1:0] round;
  } victim_t;

  // Claim table port
  logic                              table_en;
  logic                              table_we;
  logic         [        PIDX_W-1:0] table_addr;
  claim_entry_t                      table_wdata;
  logic         [       ENTRY_W-1:0] table_rdata;

  // Round state port
  logic                              state_en;
  logic                              state_we;
  logic         [        WIDX_W-1:0] state_addr;
  word_t                             state_rdata;

  // Clearing
  logic                              clear_busy_r;
  logic                              clear_busy_nxt;
  logic         [        PIDX_W-1:0] clear_index_r;
  logic         [        PIDX_W-1:0] clear_index_nxt;
  logic         [        PIDX_W-1:0] clear_last_r;
  logic         [       COUNT_W-1:0] clear_count;

  // Claim buffer, head and tail
  logic                              claim_fire;
  logic                              claim_keep;
  logic                              claim_ready_r;
  logic                              head_valid_r;
  logic                              head_valid_nxt;
  claim_t                            head_r;
  claim_t                            head_nxt;
  logic                              tail_valid_r;
  logic                              tail_valid_nxt;
  claim_t                            tail_r;
  claim_t                            tail_nxt;

  // Claim pipeline
  logic                              even_r;
  logic                              victim_slot;
  logic                              issue;
  logic         [        STAGES-1:1] stage_r;
  logic         [        STAGES-1:1] stage_nxt;
  claim_t                            read1_r;
  claim_t                            read2_r;
  victim_t      [        STAGES-1:3] victim_r;

  // Decide stage
  claim_entry_t                      decide_entry;
  logic                              decide_win;
  logic                              decide_evict;
  round_state_t                      decide_state;
  word_t                             decide_base;

  // Apply stage
  logic         [        PIDX_W-1:0] apply_particle_r;
  logic                              apply_win_r;

  // Victim merge stage
  victim_t                           merge_victim;
  word_t                             merge_base;
  round_state_t                      merge_state;

  // Last decided entry and last built word. Each is written on the cycle after it is built,
  // and a read presented in the cycle it was built misses that write, so the read takes it
  // from here instead.
  claim_entry_t                      entry_last_r;
  logic         [        PIDX_W-1:0] entry_last_particle_r;
  logic                              entry_last_valid_r;
  word_t                             word_last_r;
  word_t                             word_last_nxt;
  logic         [        WIDX_W-1:0] word_last_index_r;
  logic         [        WIDX_W-1:0] word_last_index_nxt;
  logic                              word_last_valid_r;
  logic                              word_build;

  logic         [       COUNT_W-1:0] held_count_r;

  // Look-up pipeline
  logic                              lookup_ready_r;
  logic                              lookup_ready_nxt;
  logic                              lookup_fire;
  logic         [LOOKUP_LATENCY-1:1] lookup_stage_r;
  lookup_kind_e                      lookup_kind_r         [LOOKUP_LATENCY-1];
  logic         [       FIELD_W-1:0] lookup_field_r        [LOOKUP_LATENCY-1];
  logic                              lookup_rsp_valid_r;
  lookup_rsp_t                       lookup_rsp_r;

  if ((TRACKS_PER_WORD < 2) || ((1 << FIELD_W) != TRACKS_PER_WORD)
      || ((MAX_TRACKS % TRACKS_PER_WORD) != 0)) begin : g_packing_check
    $error("apv_assign TRACKS_PER_WORD must be a power of two from 2 up that divides MAX_TRACKS");
  end

  // Split a track index into word and field
  /* verilator lint_off UNUSEDSIGNAL */  // track indices wider than the table
  function automatic logic [WIDX_W-1:0] word_of(input logic [TRK_W-1:0] track);
    return WIDX_W'(track[TIDX_W-1:0] >> FIELD_W);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */  // the upper bits select the word
  function automatic logic [FIELD_W-1:0] field_of(input logic [TRK_W-1:0] track);
    return track[FIELD_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Replace one track's state in a word
  function automatic word_t put_state(input word_t word, input logic [FIELD_W-1:0] field,
                                      input round_state_t state);
    word_t result;
    result = word;
    for (int index = 0; index < TRACKS_PER_WORD; index++) begin
      if (field == FIELD_W'(index)) begin
        result[index*STATE_W+:STATE_W] = state;
      end
    end
    return result;
  endfunction

  // Read one track's state from a word
  function automatic round_state_t get_state(input word_t word, input logic [FIELD_W-1:0] field);
    round_state_t result;
    result = '0;
    for (int index = 0; index < TRACKS_PER_WORD; index++) begin
      if (field == FIELD_W'(index)) begin
        result = word[index*STATE_W+:STATE_W];
      end
    end
    return result;
  endfunction

  // Every output comes from a flop, so no input of the unit reaches one in the same cycle. The
  // readies reset low and rise in the second cycle after reset, when no request can be due yet.
  assign o_claim_ready = claim_ready_r;
  assign claim_fire = i_claim_valid && o_claim_ready;

  // Take a claim offered in an abort cycle and discard it. Search sends its claims from a flop,
  // so one can still be on the port in the first cycle of an abort.
  assign claim_keep = claim_fire && !i_abort;

  assign o_lookup_ready = lookup_ready_r;
  assign lookup_fire = i_lookup_valid && o_lookup_ready;

  // The requester never samples done in the cycle of its own clear pulse
  assign o_clear_done = !clear_busy_r;

  // Clear entries 0 to count-1
  assign clear_count = (i_clear_count > COUNT_W'(MAX_PARTICLES)) ? COUNT_W'(MAX_PARTICLES)
                                                                  : i_clear_count;

  always_comb begin
    clear_busy_nxt  = clear_busy_r;
    clear_index_nxt = clear_index_r;
    if (i_clear_valid) begin
      clear_busy_nxt  = (clear_count != '0);
      clear_index_nxt = '0;
    end else if (clear_busy_r) begin
      clear_busy_nxt  = (clear_index_r != clear_last_r);
      clear_index_nxt = clear_index_r + 1'b1;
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

  // Issue on even cycles. An eviction takes the next free slot for its victim's read.
  assign victim_slot = stage_r[STAGE_VICTIM_READ] && victim_r[STAGE_VICTIM_READ].valid;
  assign issue = head_valid_r && !clear_busy_r && even_r && !victim_slot;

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
    if (claim_keep) begin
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
      claim_ready_r <= 1'b0;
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

  // Step the slot parity and the stage valids
  assign stage_nxt = {stage_r[STAGES-2:1], issue};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      even_r  <= 1'b1;
      stage_r <= '0;
    end else begin
      even_r  <= !even_r;
      stage_r <= stage_nxt;
    end
  end

  // Carry the claim to the decide stage
  always_ff @(posedge i_clk) begin
    if (issue) begin
      read1_r <= head_r;
    end
    if (stage_r[1]) begin
      read2_r <= read1_r;
    end
  end

  // Let look-ups in only when no claim is queued or has a port slot left
  assign lookup_ready_nxt = !head_valid_nxt && (stage_nxt == '0) && !clear_busy_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_ready_r <= 1'b0;
    end else begin
      lookup_ready_r <= lookup_ready_nxt;
    end
  end

  // Compare (key, holder) with (key, track). The claim issued two cycles earlier writes its
  // entry one cycle after this claim's read, so that entry comes from the last decided one.
  always_comb begin
    if (entry_last_valid_r && (entry_last_particle_r == read2_r.particle[PIDX_W-1:0])) begin
      decide_entry = entry_last_r;
    end else begin
      decide_entry = claim_entry_t'(table_rdata);
    end
    decide_win = read2_r.has_cand
        && (!decide_entry.valid
            || ({decide_entry.key, decide_entry.holder} > {read2_r.key, read2_r.track}));
    decide_evict = decide_win && decide_entry.valid;
  end

  // Build the claimant's state
  always_comb begin
    if (word_last_valid_r && (word_last_index_r == word_of(read2_r.track))) begin
      decide_base = word_last_r;
    end else begin
      decide_base = state_rdata;
    end
    decide_state.rank  = read2_r.rank;
    decide_state.holds = decide_win;
    decide_state.pend2 = !decide_win && read2_r.has_cand && (read2_r.round == 2'd1);
    decide_state.pend3 = !decide_win && read2_r.has_cand && (read2_r.round == 2'd2);
  end

  // Build the victim's state, keeping its rank
  always_comb begin
    merge_victim = victim_r[STAGE_VICTIM_MERGE];
    if (word_last_valid_r && (word_last_index_r == word_of(TRK_W'(merge_victim.track)))) begin
      merge_base = word_last_r;
    end else begin
      merge_base = state_rdata;
    end
    merge_state       = get_state(merge_base, field_of(TRK_W'(merge_victim.track)));
    merge_state.holds = 1'b0;
    merge_state.pend2 = (merge_victim.round == 2'd1);
    merge_state.pend3 = (merge_victim.round == 2'd2);
  end

  // Pick the word built this cycle, claimant or victim
  always_comb begin
    word_build          = 1'b0;
    word_last_nxt       = word_last_r;
    word_last_index_nxt = word_last_index_r;
    if (stage_r[STAGE_DECIDE]) begin
      word_build          = 1'b1;
      word_last_nxt       = put_state(decide_base, field_of(read2_r.track), decide_state);
      word_last_index_nxt = word_of(read2_r.track);
    end else if (stage_r[STAGE_VICTIM_MERGE] && merge_victim.valid) begin
      word_build = 1'b1;
      word_last_nxt = put_state(merge_base, field_of(TRK_W'(merge_victim.track)), merge_state);
      word_last_index_nxt = word_of(TRK_W'(merge_victim.track));
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_build) begin
      word_last_r       <= word_last_nxt;
      word_last_index_r <= word_last_index_nxt;
    end
  end

  // The round state is never cleared, so its last word stays valid across linkings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_last_valid_r  <= 1'b0;
      entry_last_valid_r <= 1'b0;
    end else begin
      if (word_build) begin
        word_last_valid_r <= 1'b1;
      end
      if (i_clear_valid) begin
        entry_last_valid_r <= 1'b0;
      end else if (stage_r[STAGE_DECIDE]) begin
        entry_last_valid_r <= decide_win;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[STAGE_DECIDE]) begin
      entry_last_r          <= '{valid: 1'b1, holder: read2_r.track, key: read2_r.key};
      entry_last_particle_r <= read2_r.particle[PIDX_W-1:0];
      apply_particle_r      <= read2_r.particle[PIDX_W-1:0];
      apply_win_r           <= decide_win;
    end
  end

  // Carry the victim of every claim to its read, merge and write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      victim_r <= '0;
    end else begin
      victim_r[STAGES-1:STAGE_APPLY+1] <= victim_r[STAGES-2:STAGE_APPLY];
      victim_r[STAGE_APPLY].valid <= stage_r[STAGE_DECIDE] && decide_evict;
      victim_r[STAGE_APPLY].track <= decide_entry.holder[TIDX_W-1:0];
      victim_r[STAGE_APPLY].round <= read2_r.round;
    end
  end

  // Count particles that became held since the clear. The count moves at the decide stage, so
  // it is exact whenever every accepted claim has had its o_applied pulse.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear_valid) begin
      held_count_r <= '0;
    end else if (stage_r[STAGE_DECIDE] && decide_win && !decide_evict) begin
      held_count_r <= held_count_r + 1'b1;
    end
  end

  assign o_held_count = held_count_r;

  // Drive the claim table: clearing, claim write, claim read or holder look-up
  always_comb begin
    table_en    = 1'b0;
    table_we    = 1'b0;
    table_addr  = i_lookup.index[PIDX_W-1:0];
    table_wdata = entry_last_r;
    if (clear_busy_r) begin
      table_en    = 1'b1;
      table_we    = 1'b1;
      table_addr  = clear_index_r;
      table_wdata = '0;
    end else if (stage_r[STAGE_APPLY]) begin
      table_en   = apply_win_r;
      table_we   = 1'b1;
      table_addr = apply_particle_r;
    end else if (issue) begin
      table_en   = head_r.has_cand;
      table_addr = head_r.particle[PIDX_W-1:0];
    end else if (lookup_fire) begin
      table_en = (i_lookup.kind == LOOKUP_HOLDER);
    end
  end

  // Drive the round state: reads of claimant and victim words, the write of the word built
  // the cycle before, or a look-up
  always_comb begin
    state_en   = 1'b0;
    state_we   = 1'b0;
    state_addr = word_of(i_lookup.index);
    if (issue) begin
      state_en   = 1'b1;
      state_addr = word_of(head_r.track);
    end else if (victim_slot) begin
      state_en   = 1'b1;
      state_addr = word_of(TRK_W'(victim_r[STAGE_VICTIM_READ].track));
    end else if (stage_r[STAGE_APPLY]
                 || (stage_r[STAGE_VICTIM_WRITE] && victim_r[STAGE_VICTIM_WRITE].valid)) begin
      state_en   = 1'b1;
      state_we   = 1'b1;
      state_addr = word_last_index_r;
    end else if (lookup_fire) begin
      state_en = (i_lookup.kind == LOOKUP_STATE);
    end
  end

  apv_ram_sp #(
      .DEPTH            (MAX_PARTICLES),
      .WIDTH            (ENTRY_W),
      .REGISTERED_INPUTS(1'b1)
  ) u_table_ram (
      .i_clk  (i_clk),
      .i_en   (table_en),
      .i_we   (table_we),
      .i_addr (table_addr),
      .i_wdata(table_wdata),
      .o_rdata(table_rdata)
  );

  apv_ram_sp #(
      .DEPTH            (WORDS),
      .WIDTH            (WORD_W),
      .REGISTERED_INPUTS(1'b1)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_en   (state_en),
      .i_we   (state_we),
      .i_addr (state_addr),
      .i_wdata(word_last_r),
      .o_rdata(state_rdata)
  );

  assign o_applied = stage_r[STAGE_VICTIM_WRITE];

  // Answer look-ups from the read data, one cycle after it arrives
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_stage_r     <= '0;
      lookup_rsp_valid_r <= 1'b0;
    end else begin
      lookup_stage_r     <= {lookup_stage_r[LOOKUP_LATENCY-2:1], lookup_fire};
      lookup_rsp_valid_r <= lookup_stage_r[LOOKUP_LATENCY-1];
    end
  end

  always_ff @(posedge i_clk) begin
    lookup_kind_r[0]  <= i_lookup.kind;
    lookup_field_r[0] <= field_of(TRK_W'(i_lookup.index));
    for (int stage = 1; stage < LOOKUP_LATENCY - 1; stage++) begin
      lookup_kind_r[stage]  <= lookup_kind_r[stage-1];
      lookup_field_r[stage] <= lookup_field_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (lookup_stage_r[LOOKUP_LATENCY-1]) begin
      lookup_rsp_r <= '0;
      if (lookup_kind_r[LOOKUP_LATENCY-2] == LOOKUP_STATE) begin
        lookup_rsp_r.state <= get_state(state_rdata, lookup_field_r[LOOKUP_LATENCY-2]);
      end else begin
        lookup_rsp_r.claim <= claim_entry_t'(table_rdata);
      end
    end
  end

  assign o_lookup_rsp_valid = lookup_rsp_valid_r;
  assign o_lookup_rsp = lookup_rsp_r;

`ifndef SYNTHESIS
  // Ownership checks on a shadow of the RAM writes, small tables only
  localparam bit OWNERSHIP_CHECK = (MAX_PARTICLES <= 64) && (MAX_TRACKS <= 64);

  if (OWNERSHIP_CHECK) begin : g_ownership
    logic         [MAX_PARTICLES-1:0]            known_r;
    logic         [MAX_PARTICLES-1:0]            held_r;
    logic         [MAX_PARTICLES-1:0][TRK_W-1:0] holder_r;
    logic         [   MAX_TRACKS-1:0]            state_known_r;
    logic         [   MAX_TRACKS-1:0]            written_r;
    round_state_t [   MAX_TRACKS-1:0]            state_r;
    logic         [       TIDX_W-1:0]            state_target;
    logic         [      COUNT_W-1:0]            held_total;
    logic         [   MAX_TRACKS-1:0]            releasing;
    logic                                        shared_holder;
    logic                                        holder_unaware;
    logic                                        hold_without_particle;
    logic                                        neighbour_lost;
    logic                                        count_wrong;

    // Name the track whose state the round state write carries
    assign state_target = stage_r[STAGE_APPLY] ? entry_last_r.holder[TIDX_W-1:0]
                                               : victim_r[STAGE_VICTIM_WRITE].track;

    // A victim's release reaches its state four cycles after the table write that evicted it
    always_comb begin
      releasing = '0;
      for (int stage = STAGE_APPLY + 1; stage < STAGES; stage++) begin
        if (stage_r[stage] && victim_r[stage].valid) begin
          releasing[victim_r[stage].track] = 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        known_r       <= '0;
        held_r        <= '0;
        holder_r      <= '0;
        state_known_r <= '0;
        written_r     <= '0;
        state_r       <= '0;
      end else begin
        // A clear starts a new linking, so earlier entries and states no longer count
        if (i_clear_valid) begin
          known_r       <= '0;
          state_known_r <= '0;
        end
        if (table_en && table_we) begin
          known_r[table_addr]  <= 1'b1;
          held_r[table_addr]   <= table_wdata.valid;
          holder_r[table_addr] <= table_wdata.holder;
        end
        if (state_en && state_we) begin
          state_known_r[state_target] <= 1'b1;
          written_r[state_target]     <= 1'b1;
          state_r[state_target]       <= get_state(word_last_r, field_of(TRK_W'(state_target)));
        end
      end
    end

    // Find a track that holds two particles, or a holder whose state says it holds nothing
    always_comb begin
      shared_holder  = 1'b0;
      holder_unaware = 1'b0;
      held_total     = '0;
      for (int first = 0; first < MAX_PARTICLES; first++) begin
        for (int second = first + 1; second < MAX_PARTICLES; second++) begin
          if (known_r[first] && held_r[first] && known_r[second] && held_r[second]
              && (holder_r[first] == holder_r[second])) begin
            shared_holder = 1'b1;
          end
        end
        if (known_r[first] && held_r[first]) begin
          held_total = held_total + 1'b1;
          if (({1'b0, holder_r[first]} >= (TRK_W + 1)'(MAX_TRACKS))
              || !state_known_r[holder_r[first][TIDX_W-1:0]]
              || !state_r[holder_r[first][TIDX_W-1:0]].holds) begin
            holder_unaware = 1'b1;
          end
        end
      end
    end

    // Find a track whose state shows a hold but that holds no particle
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
        if (state_known_r[track] && state_r[track].holds && !found && !releasing[track]) begin
          hold_without_particle = 1'b1;
        end
      end
    end

    // Find a round state write that changes a track other than its own
    always_comb begin
      neighbour_lost = 1'b0;
      if (state_en && state_we) begin
        for (int track = 0; track < MAX_TRACKS; track++) begin
          if ((word_of(
                  TRK_W'(track)
              ) == state_addr) && (TIDX_W'(track) != state_target) && written_r[track] &&
                  (get_state(
                  word_last_r, field_of(TRK_W'(track))
              ) != state_r[track])) begin
            neighbour_lost = 1'b1;
          end
        end
      end
    end

    // Compare the held count with the table, counting a new hold from its decision on
    assign count_wrong = held_count_r
        != held_total + COUNT_W'(stage_r[STAGE_APPLY] && apply_win_r && !victim_r[STAGE_APPLY].valid);

    a_one_particle_per_track :
    assert property (@(posedge i_clk) !i_rst_n || !shared_holder)
    else $error("apv_assign track holds two particles");

    a_holder_holds :
    assert property (@(posedge i_clk) !i_rst_n || !holder_unaware)
    else $error("apv_assign particle held by a track whose state shows no hold");

    a_hold_has_particle :
    assert property (@(posedge i_clk) !i_rst_n || !hold_without_particle)
    else $error("apv_assign track state shows a hold but no particle names it");

    a_packed_neighbours :
    assert property (@(posedge i_clk) !i_rst_n || !neighbour_lost)
    else $error("apv_assign round state write changed another track of its word");

    a_held_count :
    assert property (@(posedge i_clk) !i_rst_n || !count_wrong)
    else $error("apv_assign held count differs from the valid entries");
  end

`ifndef FORMAL
  a_claim_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      i_claim_valid && !o_claim_ready |=> i_claim_valid && $stable(
      i_claim
  ))
  else $error("apv_assign claim changed while stalled");

  logic [1:0] buffer_fill;
  logic [1:0] buffer_fill_nxt;

  assign buffer_fill     = 2'(head_valid_r) + 2'(tail_valid_r);
  assign buffer_fill_nxt = 2'(head_valid_nxt) + 2'(tail_valid_nxt);

  a_abort_drops_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |-> buffer_fill_nxt <= buffer_fill)
  else $error("apv_assign claim kept in an abort cycle");

  a_claim_round :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      claim_fire |-> (i_claim.round != '0) && ({1'b0, i_claim.track} < (TRK_W + 1)'(MAX_TRACKS)))
  else $error("apv_assign claim with round 0 or track out of range");

  a_claim_particle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      claim_fire && i_claim.has_cand |-> {1'b0, i_claim.particle} < (PART_W + 1)'(MAX_PARTICLES))
  else $error("apv_assign claim on a particle out of range");

  a_not_ready_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_claim_ready && !o_lookup_ready)
  else $error("apv_assign port ready in the cycle after a reset edge");

  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear_valid |-> !clear_busy_r && !head_valid_r && (stage_r == '0))
  else $error("apv_assign clear while claims are in flight");

  a_clear_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear_count <= COUNT_W'(MAX_PARTICLES) || !i_clear_valid)
  else $error("apv_assign clear count past MAX_PARTICLES");

  a_reads_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (issue || victim_slot) |-> even_r && !stage_r[1] && !stage_r[STAGE_APPLY]
                                 && !(stage_r[STAGE_VICTIM_WRITE] && victim_r[STAGE_VICTIM_WRITE].valid))
  else $error("apv_assign claim read off its slot");

  a_table_port_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {clear_busy_r, stage_r[STAGE_APPLY], issue, lookup_fire}
  ))
  else $error("apv_assign two requests met on the claim table port");

  a_state_port_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        issue,
        victim_slot,
        stage_r[STAGE_APPLY],
        stage_r[STAGE_VICTIM_WRITE] && victim_r[STAGE_VICTIM_WRITE].valid,
        lookup_fire
      }
  ))
  else $error("apv_assign two requests met on the round state port");

  a_lookup_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lookup_fire |-> ##LOOKUP_LATENCY o_lookup_rsp_valid)
  else $error("apv_assign look-up response missing");

  a_lookup_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lookup_rsp_valid |-> $past(
      lookup_fire, LOOKUP_LATENCY
  ))
  else $error("apv_assign look-up response without a look-up");

  a_claim_applied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> ##STAGE_VICTIM_WRITE o_applied)
  else $error("apv_assign claim not applied");

  a_buffer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_valid_r |-> head_valid_r)
  else $error("apv_assign claim buffer tail without head");

  a_buffer_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claim_fire |-> !tail_valid_r || issue)
  else $error("apv_assign claim accepted into a full buffer");

  a_lookup_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lookup_fire |-> !head_valid_r && (stage_r == '0) && !clear_busy_r)
  else $error("apv_assign look-up met a claim in flight");

  a_held_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_held_count <= COUNT_W'(MAX_PARTICLES))
  else $error("apv_assign held count past MAX_PARTICLES");
`endif
`endif

endmodule
