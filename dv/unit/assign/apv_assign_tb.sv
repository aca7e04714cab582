// Claim table testbench

`timescale 1ns / 1ps

module apv_assign_tb;
  import apv_pkg::*;

  parameter int unsigned MAX_TRACKS = 64;
  parameter int unsigned MAX_PARTICLES = 64;
  parameter int unsigned SCENARIOS = 40;
  parameter int unsigned ORDERS = 4;

  localparam int unsigned MAX_CAND = 4;
  localparam int unsigned KEY_NO_MATCH = 65536;
  localparam int unsigned R1_SQ_MAX = 57600;
  localparam int unsigned KEY_MAX = KEY_NO_MATCH + R1_SQ_MAX;

  logic                      clk;
  logic                      rst_n;
  logic                      clear_valid;
  logic        [COUNT_W-1:0] clear_count;
  logic                      clear_done;
  logic                      claim_valid;
  logic                      claim_ready;
  claim_t                    claim;
  logic                      applied;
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

  apv_assign #(
      .MAX_TRACKS   (MAX_TRACKS),
      .MAX_PARTICLES(MAX_PARTICLES)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_clear_valid     (clear_valid),
      .i_clear_count     (clear_count),
      .o_clear_done      (clear_done),
      .i_claim_valid     (claim_valid),
      .o_claim_ready     (claim_ready),
      .i_claim           (claim),
      .o_applied         (applied),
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
    model_rank[track] = int'(request.rank);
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

  // Draw a key of the requested style
  function automatic int unsigned draw_key(input int unsigned style);
    case (style)
      0: return $urandom_range(7);
      1: return KEY_MAX;
      2: return KEY_NO_MATCH + $urandom_range(R1_SQ_MAX);
      default: return $urandom_range(KEY_MAX);
    endcase
  endfunction

  // Build ranked candidate lists for a scenario
  task automatic make_scenario(input int unsigned style);
    int unsigned density;
    particles = (style == 1) ? $urandom_range(3, 1) : $urandom_range(MAX_PARTICLES, 1);
    density   = $urandom_range(100, 30);
    for (int track = 0; track < MAX_TRACKS; track++) begin
      int unsigned count;
      active[track] = ($urandom_range(99) < density);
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
        case (style)
          2: cand_key[track][rank] = draw_key($urandom_range(1) == 0 ? 1 : 2);
          3: cand_key[track][rank] = draw_key(0);
          default: cand_key[track][rank] = draw_key($urandom_range(3));
        endcase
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
    #1;
    if (clear_done) fail("clear done high in the pulse cycle");
    start = cycle;
    @(negedge clk);
    clear_valid = 1'b0;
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

  // Send claims in the given order, a random gap before some
  task automatic send_claims(ref claim_t order[$], input int unsigned gap_percent);
    foreach (order[index]) begin
      while ($urandom_range(99) < gap_percent) @(negedge clk);
      claim_valid = 1'b1;
      claim = order[index];
      #1;
      while (!claim_ready) begin
        @(negedge clk);
        #1;
      end
      // Apply the claim after any look-up of the same cycle has taken its expectation, because
      // a look-up accepted together with a claim is answered before that claim
      #1;
      live_claim(order[index]);
      @(negedge clk);
      claim_valid = 1'b0;
      sent_count++;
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

  // One look-up, its response checked two cycles after acceptance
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
    if (lookup_rsp_valid) fail("look-up response one cycle after acceptance");
    @(negedge clk);
    if (!lookup_rsp_valid || (cycle != accepted + LOOKUP_LATENCY)) begin
      fail($sformatf("look-up response missing %0d cycles after acceptance", LOOKUP_LATENCY));
    end
    rsp = lookup_rsp;
  endtask

  task automatic check_states(input string where);
    lookup_rsp_t rsp;
    for (int track = 0; track < MAX_TRACKS; track++) begin
      if (!active[track]) continue;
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
    end
  endtask

  task automatic check_holders(input string where);
    lookup_rsp_t rsp;
    for (int part = 0; part < int'(particles); part++) begin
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
      @(negedge clk);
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

  // Run the three rounds in a random order and compare every round with the model
  task automatic run_linking(input int unsigned gap_percent, input string name);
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
      foreach (order[index]) model_claim(order[index]);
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
            request.key   = KEY_W'(KEY_MAX - step);
          end
          1: begin
            request.track = TRK_W'(step);
            request.key   = KEY_W'(100 + step);
          end
          default: begin
            request.track = TRK_W'(tracks - 1 - step);
            request.key   = KEY_W'(KEY_MAX);
          end
        endcase
        order.push_back(request);
      end
      foreach (order[index]) model_claim(order[index]);
      start = cycle;
      send_claims(order, 0);
      $display("burst %0d: %0d claims on one particle accepted in %0d cycles", pattern, tracks,
               cycle - start);
      wait_applied();
      check_states($sformatf("burst %0d", pattern));
      check_holders($sformatf("burst %0d", pattern));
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
        repeat ($urandom_range(6, 1)) @(negedge clk);
        rst_n = 1'b0;
      end
    join
    claim_valid = 1'b0;
    repeat (hold) begin
      #1;
      if (claim_ready || lookup_ready) fail("port ready during reset");
      @(negedge clk);
    end
    rst_n = 1'b1;
    #1;
    if (!clear_done || !claim_ready || !lookup_ready || lookup_rsp_valid || applied) begin
      fail("ports not idle and ready in the first cycle after reset");
    end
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
    rst_n = 1'b0;
    clear_valid = 1'b0;
    clear_count = '0;
    claim_valid = 1'b0;
    claim = '0;
    lookup_valid = 1'b0;
    lookup = '0;
    $display("apv_assign_tb: %0d tracks, %0d particles, seed %0d", MAX_TRACKS, MAX_PARTICLES, seed);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Clear in the first cycle after reset
    #1;
    if (!clear_done || !claim_ready || !lookup_ready)
      fail("not ready in the first cycle after reset");
    clear_table(MAX_PARTICLES);

    $display("same-particle bursts");
    same_particle_bursts();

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
