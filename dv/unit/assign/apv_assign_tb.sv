// Claim table testbench

`timescale 1ns / 1ps

module apv_assign_tb;
  import apv_pkg::*;

  parameter int unsigned MAX_TRACKS = 64;
  parameter int unsigned MAX_PARTICLES = 64;
  parameter int unsigned TRACKS_PER_WORD = 8;
  parameter int unsigned SCENARIOS = 40;
  parameter int unsigned ORDERS = 4;

  localparam int unsigned MAX_CAND = 4;
  localparam int unsigned KEY_NO_MATCH = 1 << 20;
  localparam int unsigned KEY_ONE_POINT = 1 << 21;
  localparam int unsigned R1_SQ_MAX = 57600;
  localparam int unsigned RB_SQ_MAX = 589824;
  localparam int unsigned KEY_ESTABLISHED_MAX = KEY_NO_MATCH + R1_SQ_MAX;
  localparam int unsigned KEY_ONE_POINT_MAX = KEY_ONE_POINT + RB_SQ_MAX;

  // One-point keys at 11, 12 and 24 pixels, in (1/32 px)^2
  localparam int unsigned KEY_AT_11PX = KEY_ONE_POINT + 123904;
  localparam int unsigned KEY_AT_12PX = KEY_ONE_POINT + 147456;
  localparam int unsigned KEY_AT_24PX = KEY_ONE_POINT + 589824;

  logic                      clk;
  logic                      rst_n;
  logic                      clear_valid;
  logic        [COUNT_W-1:0] clear_count;
  logic                      clear_done;
  logic                      abort;
  logic                      claim_valid;
  logic                      claim_ready;
  claim_t                    claim;
  logic                      applied;
  logic        [COUNT_W-1:0] held_count;
  logic                      lookup_valid;
  logic                      lookup_ready;
  lookup_req_t               lookup;
  logic                      lookup_rsp_valid;
  lookup_rsp_t               lookup_rsp;

  int unsigned               cycle;
  int unsigned               errors;
  int unsigned               applied_count;
  int unsigned               sent_count;
  int unsigned               checks;
  int unsigned               dropped_count;

  // Tracks whose claim is offered in an abort cycle in the running round
  bit                        drop_track       [   MAX_TRACKS];
  int unsigned               abort_noise;

  // Scenario: ranked candidate lists per track
  int unsigned               particles;
  bit                        active           [   MAX_TRACKS];
  int unsigned               cand_count       [   MAX_TRACKS];
  int unsigned               cand_particle    [   MAX_TRACKS] [MAX_CAND];
  int unsigned               cand_key         [   MAX_TRACKS] [MAX_CAND];

  // Claim table as the design must show it to a look-up between claims
  bit                        live_valid       [MAX_PARTICLES];
  int unsigned               live_holder      [MAX_PARTICLES];
  int unsigned               live_key         [MAX_PARTICLES];
  bit                        probing;
  int unsigned               probes;

  // Reference model of the claim rounds
  bit                        model_valid      [MAX_PARTICLES];
  int unsigned               model_holder     [MAX_PARTICLES];
  int unsigned               model_key        [MAX_PARTICLES];
  int unsigned               model_rank       [   MAX_TRACKS];
  bit                        model_holds      [   MAX_TRACKS];
  bit                        model_pend2      [   MAX_TRACKS];
  bit                        model_pend3      [   MAX_TRACKS];
  bit                        model_known      [   MAX_TRACKS];

  apv_assign #(
      .MAX_TRACKS     (MAX_TRACKS),
      .MAX_PARTICLES  (MAX_PARTICLES),
      .TRACKS_PER_WORD(TRACKS_PER_WORD)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_clear_valid     (clear_valid),
      .i_clear_count     (clear_count),
      .o_clear_done      (clear_done),
      .i_abort           (abort),
      .i_claim_valid     (claim_valid),
      .o_claim_ready     (claim_ready),
      .i_claim           (claim),
      .o_applied         (applied),
      .o_held_count      (held_count),
      .i_lookup_valid    (lookup_valid),
      .o_lookup_ready    (lookup_ready),
      .i_lookup          (lookup),
      .o_lookup_rsp_valid(lookup_rsp_valid),
      .o_lookup_rsp      (lookup_rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Count applied claims in mid-cycle
  always @(negedge clk) begin
    if (rst_n && applied) applied_count++;
  end

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR  cycle %0d: %s", cycle, message);
  endfunction

  // Apply one claim to the model, as the claim rounds are specified
  function automatic void model_claim(input claim_t request);
    int unsigned track = int'(request.track);
    int unsigned round = int'(request.round);
    int unsigned part = int'(request.particle);
    int unsigned key = int'(request.key);
    bit          wins;
    model_known[track] = 1'b1;
    model_rank[track]  = int'(request.rank);
    if (!request.has_cand) begin
      model_holds[track] = 1'b0;
      model_pend2[track] = 1'b0;
      model_pend3[track] = 1'b0;
      return;
    end
    wins = !model_valid[part] || (model_key[part] > key)
        || ((model_key[part] == key) && (model_holder[part] > track));
    if (wins) begin
      if (model_valid[part]) begin
        model_holds[model_holder[part]] = 1'b0;
        model_pend2[model_holder[part]] = (round == 1);
        model_pend3[model_holder[part]] = (round == 2);
      end
      model_valid[part]  = 1'b1;
      model_holder[part] = track;
      model_key[part]    = key;
      model_holds[track] = 1'b1;
      model_pend2[track] = 1'b0;
      model_pend3[track] = 1'b0;
    end else begin
      model_holds[track] = 1'b0;
      model_pend2[track] = (round == 1);
      model_pend3[track] = (round == 2);
    end
  endfunction

  // Apply one claim to the table copy in acceptance order
  function automatic void live_claim(input claim_t request);
    int unsigned part = int'(request.particle);
    if (!request.has_cand) return;
    if (!live_valid[part] || (live_key[part] > int'(request.key))
        || ((live_key[part] == int'(request.key)) && (live_holder[part] > int'(request.track)))) begin
      live_valid[part]  = 1'b1;
      live_holder[part] = int'(request.track);
      live_key[part]    = int'(request.key);
    end
  endfunction

  function automatic int unsigned model_held();
    int unsigned count = 0;
    for (int part = 0; part < int'(particles); part++) count += int'(model_valid[part]);
    return count;
  endfunction

  // Build one claim
  function automatic claim_t make_claim(input int unsigned track, input int unsigned round,
                                        input int unsigned rank, input int unsigned part,
                                        input int unsigned key);
    claim_t request = '0;
    request.track = TRK_W'(track);
    request.round = ROUND_W'(round);
    request.rank = RANK_W'(rank);
    request.has_cand = 1'b1;
    request.particle = PART_W'(part);
    request.key = KEY_W'(key);
    return request;
  endfunction

  // Draw a key of the requested style: established matched, established without a match at
  // the largest r1, established without a match, or one-point
  function automatic int unsigned draw_key(input int unsigned style);
    case (style)
      0: return $urandom_range(7);
      1: return KEY_ESTABLISHED_MAX;
      2: return KEY_NO_MATCH + $urandom_range(R1_SQ_MAX);
      3: return KEY_ONE_POINT + $urandom_range(RB_SQ_MAX);
      default: return $urandom_range(R1_SQ_MAX);
    endcase
  endfunction

  // Build ranked candidate lists for a scenario, one-point and established tracks mixed
  task automatic make_scenario(input int unsigned style);
    int unsigned density;
    particles = (style == 1) ? $urandom_range(3, 1) : $urandom_range(MAX_PARTICLES, 1);
    density   = $urandom_range(100, 30);
    for (int track = 0; track < MAX_TRACKS; track++) begin
      int unsigned count;
      bit          one_point;
      active[track] = ($urandom_range(99) < density);
      one_point = ($urandom_range(3) == 0);
      count = $urandom_range(MAX_CAND);
      if (count > particles) count = particles;
      cand_count[track] = active[track] ? count : 0;
      for (int rank = 0; rank < int'(cand_count[track]); rank++) begin
        bit fresh;
        do begin
          cand_particle[track][rank] = $urandom_range(particles - 1);
          fresh = 1'b1;
          for (int other = 0; other < rank; other++) begin
            if (cand_particle[track][other] == cand_particle[track][rank]) fresh = 1'b0;
          end
        end while (!fresh);
        if (one_point) begin
          cand_key[track][rank] = (style == 3) ? KEY_ONE_POINT + $urandom_range(7) : draw_key(3);
        end else begin
          case (style)
            2: cand_key[track][rank] = draw_key($urandom_range(1) + 1);
            3: cand_key[track][rank] = draw_key(0);
            default: cand_key[track][rank] = draw_key($urandom_range(4));
          endcase
        end
      end

      // Rank by (key, particle index)
      for (int pass = 0; pass < int'(cand_count[track]); pass++) begin
        for (int rank = 0; rank + 1 < int'(cand_count[track]); rank++) begin
          if ((cand_key[track][rank] > cand_key[track][rank+1])
              || ((cand_key[track][rank] == cand_key[track][rank+1])
                  && (cand_particle[track][rank] > cand_particle[track][rank+1]))) begin
            int unsigned swap_key = cand_key[track][rank];
            int unsigned swap_part = cand_particle[track][rank];
            cand_key[track][rank] = cand_key[track][rank+1];
            cand_particle[track][rank] = cand_particle[track][rank+1];
            cand_key[track][rank+1] = swap_key;
            cand_particle[track][rank+1] = swap_part;
          end
        end
      end
    end
  endtask

  // Clear the table and check the done timing
  task automatic clear_table(input int unsigned count);
    int unsigned start;
    clear_valid = 1'b1;
    clear_count = COUNT_W'(count);
    start = cycle;
    @(negedge clk);
    clear_valid = 1'b0;
    #1;
    if ((count != 0) && clear_done) fail("clear done high in the cycle after the pulse");
    if (held_count != '0) fail($sformatf("held count %0d after a clear", held_count));
    while (!clear_done) begin
      if (claim_ready) fail("claim ready while clearing");
      @(negedge clk);
    end
    if (cycle - start != count + 1) begin
      fail($sformatf("clear of %0d entries took %0d cycles", count, cycle - start));
    end
    for (int part = 0; part < int'(count); part++) begin
      model_valid[part] = 1'b0;
      live_valid[part]  = 1'b0;
    end
  endtask

  // Leave the claim port idle for a cycle, sometimes with the abort high
  task automatic idle_cycle();
    abort = ($urandom_range(99) < abort_noise);
    @(negedge clk);
    abort = 1'b0;
  endtask

  // Send claims in the given order, a random gap before some. A claim of a dropped track is
  // offered with the abort high and must leave no trace, and some gap cycles carry an abort too.
  task automatic send_claims(ref claim_t order[$], input int unsigned gap_percent);
    foreach (order[index]) begin
      bit dropped;
      dropped = drop_track[int'(order[index].track)];
      while ($urandom_range(99) < gap_percent) idle_cycle();
      claim_valid = 1'b1;
      claim = order[index];
      abort = dropped;
      #1;
      while (!claim_ready) begin
        @(negedge clk);
        #1;
      end
      // Apply the claim after any look-up of the same cycle has taken its expectation, because
      // a look-up accepted together with a claim is answered before that claim
      #1;
      if (!dropped) live_claim(order[index]);
      @(negedge clk);
      claim_valid = 1'b0;
      abort = 1'b0;
      if (dropped) dropped_count++;
      else sent_count++;
    end
  endtask

  task automatic wait_applied();
    int unsigned timeout = 0;
    while (applied_count != sent_count) begin
      @(negedge clk);
      timeout++;
      if (timeout > 100) begin
        fail($sformatf("%0d claims sent, %0d applied", sent_count, applied_count));
        applied_count = sent_count;
      end
    end
  endtask

  // One look-up, its response checked LOOKUP_LATENCY cycles after acceptance
  task automatic do_lookup(input lookup_kind_e kind, input int unsigned index,
                           output lookup_rsp_t rsp);
    int unsigned accepted;
    lookup_valid = 1'b1;
    lookup.kind  = kind;
    lookup.index = PART_W'(index);
    #1;
    while (!lookup_ready) begin
      @(negedge clk);
      #1;
    end
    accepted = cycle;
    @(negedge clk);
    lookup_valid = 1'b0;
    repeat (LOOKUP_LATENCY - 1) begin
      if (lookup_rsp_valid) fail("look-up response ahead of its latency");
      @(negedge clk);
    end
    if (!lookup_rsp_valid || (cycle != accepted + LOOKUP_LATENCY)) begin
      fail($sformatf("look-up response missing %0d cycles after acceptance", LOOKUP_LATENCY));
    end
    rsp = lookup_rsp;
  endtask

  task automatic check_state(input string where, input int unsigned track);
    lookup_rsp_t rsp;
    do_lookup(LOOKUP_STATE, track, rsp);
    checks++;
    if ((int'(rsp.state.rank) != int'(model_rank[track])) || (rsp.state.holds != model_holds[track])
        || (rsp.state.pend2 != model_pend2[track]) || (rsp.state.pend3 != model_pend3[track])) begin
      fail($sformatf(
           "%s: track %0d state rank %0d holds %0b pend %0b%0b, model %0d %0b %0b%0b",
           where,
           track,
           rsp.state.rank,
           rsp.state.holds,
           rsp.state.pend2,
           rsp.state.pend3,
           model_rank[track],
           model_holds[track],
           model_pend2[track],
           model_pend3[track]
           ));
    end
  endtask

  // The round state is never cleared, so a track whose every claim was dropped since reset has
  // none to compare
  task automatic check_states(input string where);
    for (int track = 0; track < MAX_TRACKS; track++) begin
      if (active[track] && model_known[track]) check_state(where, track);
    end
  endtask

  task automatic check_holder(input string where, input int unsigned part);
    lookup_rsp_t rsp;
    do_lookup(LOOKUP_HOLDER, part, rsp);
    checks++;
    if ((rsp.claim.valid != model_valid[part]) || (model_valid[part]
        && ((int'(rsp.claim.holder) != int'(model_holder[part]))
            || (int'(rsp.claim.key) != int'(model_key[part]))))) begin
      fail($sformatf(
           "%s: particle %0d entry %0b/%0d/%0d, model %0b/%0d/%0d",
           where,
           part,
           rsp.claim.valid,
           rsp.claim.holder,
           rsp.claim.key,
           model_valid[part],
           model_holder[part],
           model_key[part]
           ));
    end
  endtask

  task automatic check_holders(input string where);
    for (int part = 0; part < int'(particles); part++) check_holder(where, part);
  endtask

  // The held count is stable once every accepted claim is applied
  task automatic check_held_count(input string where);
    checks++;
    if (int'(held_count) != int'(model_held())) begin
      fail($sformatf("%s: held count %0d, model %0d", where, held_count, model_held()));
    end
  endtask

  // Look up holders while claims arrive, each answer showing every claim taken before it
  task automatic probe_holders();
    lookup_rsp_t rsp;
    while (probing) begin
      int unsigned part = $urandom_range(particles - 1);
      bit          expect_valid;
      int unsigned expect_holder;
      int unsigned expect_key;
      lookup_valid = 1'b1;
      lookup.kind  = LOOKUP_HOLDER;
      lookup.index = PART_W'(part);
      #1;
      while (!lookup_ready && probing) begin
        @(negedge clk);
        #1;
      end
      if (!lookup_ready) begin
        lookup_valid = 1'b0;
        break;
      end
      expect_valid  = live_valid[part];
      expect_holder = live_holder[part];
      expect_key    = live_key[part];
      @(negedge clk);
      lookup_valid = 1'b0;
      repeat (LOOKUP_LATENCY - 1) @(negedge clk);
      if (!lookup_rsp_valid) fail("look-up response missing during claims");
      rsp = lookup_rsp;
      probes++;
      if ((rsp.claim.valid != expect_valid) || (expect_valid
          && ((int'(rsp.claim.holder) != int'(expect_holder))
              || (int'(rsp.claim.key) != int'(expect_key))))) begin
        fail($sformatf(
             "look-up during claims: particle %0d entry %0b/%0d/%0d, expected %0b/%0d/%0d",
             part,
             rsp.claim.valid,
             rsp.claim.holder,
             rsp.claim.key,
             expect_valid,
             expect_holder,
             expect_key
             ));
      end
    end
  endtask

  // Send one round's claims back to back in the given order and check the outcome
  task automatic run_round(ref claim_t order[$], input string where);
    foreach (order[index]) model_claim(order[index]);
    send_claims(order, 0);
    wait_applied();
    check_held_count(where);
    check_states(where);
    check_holders(where);
  endtask

  // Run the three rounds in a random order and compare every round with the model. A share of
  // the claims can be dropped by an abort, and the model then never sees them.
  task automatic run_linking(input int unsigned gap_percent, input string name,
                             input int unsigned drop_percent = 0);
    claim_t order[$];
    clear_table(particles);
    for (int round = 1; round <= 3; round++) begin
      order.delete();
      for (int track = 0; track < MAX_TRACKS; track++) begin
        claim_t request;
        int unsigned rank;
        if (!active[track]) continue;
        if ((round == 2 && !model_pend2[track]) || (round == 3 && !model_pend3[track])) continue;
        rank = (round == 1) ? 0 : model_rank[track] + 1;
        request = '0;
        request.track = TRK_W'(track);
        request.round = ROUND_W'(round);
        request.rank = RANK_W'(rank);
        request.has_cand = (rank < cand_count[track]);
        if (request.has_cand) begin
          request.particle = PART_W'(cand_particle[track][rank]);
          request.key = KEY_W'(cand_key[track][rank]);
        end
        order.push_back(request);
      end

      // Model in track order, the design in a shuffled order
      foreach (order[index]) begin
        drop_track[int'(order[index].track)] = ($urandom_range(99) < drop_percent);
        if (!drop_track[int'(order[index].track)]) model_claim(order[index]);
      end
      order.shuffle();
      if (gap_percent > 0) begin
        probing = 1'b1;
        fork
          begin
            send_claims(order, gap_percent);
            probing = 1'b0;
          end
          probe_holders();
        join
      end else begin
        send_claims(order, gap_percent);
      end
      wait_applied();
      for (int track = 0; track < MAX_TRACKS; track++) drop_track[track] = 1'b0;
      check_held_count($sformatf("%s round %0d", name, round));
      check_states($sformatf("%s round %0d", name, round));
    end
    check_holders(name);
  endtask

  // Claims on one particle back to back: each evicts, each fails, then ties on the key
  task automatic same_particle_bursts();
    claim_t order[$];
    int unsigned tracks = (MAX_TRACKS < 16) ? MAX_TRACKS : 16;
    for (int track = 0; track < MAX_TRACKS; track++) active[track] = (track < int'(tracks));
    particles = 2;
    for (int pattern = 0; pattern < 3; pattern++) begin
      int unsigned start;
      clear_table(particles);
      order.delete();
      for (int step = 0; step < int'(tracks); step++) begin
        claim_t request = '0;
        request.round = 2'd1;
        request.has_cand = 1'b1;
        request.particle = '0;
        case (pattern)
          0: begin
            request.track = TRK_W'(step);
            request.key   = KEY_W'(KEY_ONE_POINT_MAX - step);
          end
          1: begin
            request.track = TRK_W'(step);
            request.key   = KEY_W'(100 + step);
          end
          default: begin
            request.track = TRK_W'(tracks - 1 - step);
            request.key   = KEY_W'(KEY_ESTABLISHED_MAX);
          end
        endcase
        order.push_back(request);
      end
      foreach (order[index]) model_claim(order[index]);
      start = cycle;
      send_claims(order, 0);
      $display("burst %0d: %0d claims on one particle accepted in %0d cycles", pattern, tracks,
               cycle - start);

      // Hold the claim rate: one claim per two-cycle slot, and one more slot for each eviction.
      // Pattern 1 fails every claim, the other two evict every holder.
      if (cycle - start > ((pattern == 1) ? 2 : 4) * tracks + 4) begin
        fail($sformatf("burst %0d took %0d cycles for %0d claims", pattern, cycle - start, tracks));
      end
      wait_applied();
      check_held_count($sformatf("burst %0d", pattern));
      check_states($sformatf("burst %0d", pattern));
      check_holders($sformatf("burst %0d", pattern));
    end
  endtask

  // An eviction followed at once by a claim on the particle whose index is the evicted track.
  // The evicted track, its neighbours in the packed word and the claimant's neighbours claim
  // next, so every read-modify-write of the round state meets one still in flight.
  task automatic eviction_then_neighbour();
    claim_t order[$];
    int unsigned claimant = 42 % MAX_TRACKS;
    int unsigned evicted = 17 % MAX_TRACKS;
    int unsigned contested = (MAX_PARTICLES > 900) ? 900 : MAX_PARTICLES - 1;
    int unsigned followers[4];
    followers[0] = (evicted + 1) % MAX_TRACKS;
    followers[1] = (evicted + MAX_TRACKS - 1) % MAX_TRACKS;
    followers[2] = (claimant + 1) % MAX_TRACKS;
    followers[3] = (claimant + MAX_TRACKS - 1) % MAX_TRACKS;
    for (int variant = 0; variant < 4; variant++) begin
      string where = $sformatf(
          "eviction then claim on particle %0d, variant %0d", evicted, variant
      );
      for (int track = 0; track < MAX_TRACKS; track++) active[track] = 1'b0;
      active[claimant] = 1'b1;
      active[evicted]  = 1'b1;
      for (int index = 0; index < 4; index++) active[followers[index]] = 1'b1;
      particles = MAX_PARTICLES;
      clear_table(particles);

      // Round 1: the evicted track takes the particle, then loses it to the claimant
      order.delete();
      order.push_back(make_claim(evicted, 1, 0, contested, KEY_NO_MATCH + 500));
      order.push_back(make_claim(claimant, 1, 0, contested, 300));
      for (int index = 0; index <= variant; index++) begin
        order.push_back(make_claim(followers[index], 1, 0, evicted, 1000 + index));
      end
      for (int index = variant + 1; index < 4; index++) begin
        order.push_back(
            make_claim(
            followers[index], 1, 0, (evicted + 5 + index) % particles, KEY_ONE_POINT + index));
      end
      run_round(order, {where, " round 1"});
      if (!model_pend2[evicted]) fail("finding 13 case did not evict its track");

      // Round 2: the evicted track retries on the particle named after itself
      order.delete();
      order.push_back(make_claim(evicted, 2, 1, evicted, 2));
      run_round(order, {where, " round 2"});
    end
  endtask

  // Three one-point keys that need all 20 distance bits, 11, 12 and 24 pixels, on one particle
  // in every claim order, and the 24 pixel key alone on another
  task automatic one_point_distances();
    claim_t order[$];
    for (int track = 0; track < MAX_TRACKS; track++) active[track] = (track < 8);
    particles = (MAX_PARTICLES < 8) ? MAX_PARTICLES : 8;
    for (int perm = 0; perm < 6; perm++) begin
      claim_t three                                                 [3];
      int     pick                                                  [3];
      string  where = $sformatf("one-point radii, order %0d", perm);
      three[0] = make_claim(3, 1, 0, 2, KEY_AT_12PX);
      three[1] = make_claim(5, 1, 0, 2, KEY_AT_11PX);
      three[2] = make_claim(1, 1, 0, 2, KEY_AT_24PX);
      case (perm)
        0: pick = '{0, 1, 2};
        1: pick = '{0, 2, 1};
        2: pick = '{1, 0, 2};
        3: pick = '{1, 2, 0};
        4: pick = '{2, 0, 1};
        default: pick = '{2, 1, 0};
      endcase
      clear_table(particles);
      order.delete();
      for (int index = 0; index < 3; index++) order.push_back(three[pick[index]]);
      order.push_back(make_claim(6, 1, 0, 4, KEY_AT_24PX));
      run_round(order, where);
      if (!model_valid[2] || (model_holder[2] != 5)) fail("model did not pick the nearer track");
    end
  endtask

  // A one-point and an established track on one particle, in each order and round
  task automatic one_point_against_established();
    claim_t order[$];
    for (int track = 0; track < MAX_TRACKS; track++) active[track] = (track < 8);
    particles = (MAX_PARTICLES < 8) ? MAX_PARTICLES : 8;
    for (int variant = 0; variant < 4; variant++) begin
      string  where = $sformatf("one-point against established, variant %0d", variant);
      claim_t one_point = make_claim(2, 1, 0, 5, KEY_ONE_POINT);
      claim_t established = make_claim(6, 1, 0, 5, KEY_ESTABLISHED_MAX);
      clear_table(particles);
      order.delete();
      case (variant)
        0: begin
          order.push_back(one_point);
          order.push_back(established);
          run_round(order, where);
        end
        1: begin
          order.push_back(established);
          order.push_back(one_point);
          run_round(order, where);
        end
        default: begin
          // One round apart: the established track takes the particle later, or holds it first
          if (variant == 2) order.push_back(one_point);
          else order.push_back(established);
          run_round(order, {where, " round 1"});
          order.delete();
          if (variant == 2) begin
            established.round = 2'd2;
            order.push_back(established);
          end else begin
            one_point.round = 2'd2;
            order.push_back(one_point);
          end
          run_round(order, {where, " round 2"});
        end
      endcase
      if (!model_valid[5] || (model_holder[5] != 6)) fail("model did not favour the established");
    end
  endtask

  // Reset in the middle of claims, then use every port in the first cycle after it
  task automatic reset_under_traffic(input int unsigned hold);
    claim_t order[$];
    make_scenario(0);
    clear_table(particles);
    for (int track = 0; track < MAX_TRACKS; track++) begin
      claim_t request = '0;
      if (!active[track] || cand_count[track] == 0) continue;
      request.track = TRK_W'(track);
      request.round = 2'd1;
      request.has_cand = 1'b1;
      request.particle = PART_W'(cand_particle[track][0]);
      request.key = KEY_W'(cand_key[track][0]);
      order.push_back(request);
    end
    fork
      begin
        foreach (order[index]) begin
          if (!rst_n) break;
          claim_valid = 1'b1;
          claim = order[index];
          #1;
          while (!claim_ready && rst_n) begin
            @(negedge clk);
            #1;
          end
          @(negedge clk);
        end
        claim_valid = 1'b0;
      end
      begin
        repeat ($urandom_range(12, 1)) @(negedge clk);
        rst_n = 1'b0;
      end
    join
    claim_valid = 1'b0;

    // The readies are flops, so they fall at the first clock edge in reset
    repeat (hold) begin
      @(negedge clk);
      #1;
      if (claim_ready || lookup_ready) fail("port ready during reset");
    end
    rst_n = 1'b1;
    #1;
    if (!clear_done || claim_ready || lookup_ready || lookup_rsp_valid || applied
        || (held_count != '0)) begin
      fail("ports not idle, or ready before the second cycle after reset");
    end
    @(negedge clk);
    #1;
    if (!claim_ready || !lookup_ready) fail("ports not ready in the second cycle after reset");
    applied_count = 0;
    sent_count = 0;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    probes = 0;
    probing = 1'b0;
    cycle = 0;
    applied_count = 0;
    sent_count = 0;
    dropped_count = 0;
    abort_noise = 0;
    for (int track = 0; track < MAX_TRACKS; track++) begin
      drop_track[track]  = 1'b0;
      model_known[track] = 1'b0;
    end
    abort = 1'b0;
    rst_n = 1'b0;
    clear_valid = 1'b0;
    clear_count = '0;
    claim_valid = 1'b0;
    claim = '0;
    lookup_valid = 1'b0;
    lookup = '0;
    $display("apv_assign_tb: %0d tracks, %0d particles, %0d tracks a word, seed %0d", MAX_TRACKS,
             MAX_PARTICLES, TRACKS_PER_WORD, seed);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Clear in the first cycle after reset
    #1;
    if (!clear_done) fail("clear not done in the first cycle after reset");
    clear_table(MAX_PARTICLES);

    $display("same-particle bursts");
    same_particle_bursts();

    $display("eviction followed by a claim on the evicted track's index");
    eviction_then_neighbour();

    $display("one-point tracks at 11, 12 and 24 pixels");
    one_point_distances();

    $display("one-point against established");
    one_point_against_established();

    $display("random stress, %0d scenarios", SCENARIOS);
    for (int scenario = 0; scenario < int'(SCENARIOS); scenario++) begin
      int unsigned style = scenario % 4;
      int unsigned gap = (scenario % 3 == 0) ? 30 : 0;
      make_scenario(style);
      for (int order = 0; order < int'(ORDERS); order++) begin
        run_linking(gap, $sformatf("scenario %0d order %0d", scenario, order));
      end
      if (scenario % 10 == 9) begin
        $display("scenario %0d done, %0d checks, %0d errors", scenario + 1, checks, errors);
      end
    end

    $display("claims dropped by an abort");
    abort_noise = 20;
    for (int scenario = 0; scenario < ((SCENARIOS < 8) ? int'(SCENARIOS) : 8); scenario++) begin
      int unsigned gap = (scenario % 2 == 0) ? 30 : 0;
      make_scenario(scenario % 4);
      run_linking(gap, $sformatf("abort scenario %0d", scenario), 25);
    end
    abort_noise = 0;
    $display("%0d claims dropped, %0d checks, %0d errors", dropped_count, checks, errors);
    if (dropped_count == 0) fail("no claim met an abort");

    $display("reset under traffic");
    for (int attempt = 0; attempt < 3; attempt++) begin
      reset_under_traffic(attempt + 1);
      make_scenario(attempt);
      run_linking(0, $sformatf("after reset %0d", attempt));
    end

    $display("%0d holder look-ups answered between claims", probes);
    if (probes == 0) fail("no look-up was answered between claims");
    $display("apv_assign_tb: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("PASS apv_assign_tb");
    else $display("FAIL apv_assign_tb");
    $finish;
  end

  // Stop a hung run
  initial begin
    #(64'd2_000_000_000);
    $display("FAIL apv_assign_tb: time-out");
    $finish;
  end

endmodule
