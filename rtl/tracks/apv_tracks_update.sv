// Update pass and one-point track start

module apv_tracks_update
  import apv_pkg::*;
  import apv_tracks_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_start,
    input  logic               i_claims,
    output logic               o_busy,
    input  logic [FRAME_W-1:0] i_frame,
    input  logic               i_mark,

    // Particles in walk order
    input  logic      i_part_valid,
    output logic      o_part_pop,
    input  particle_t i_part,

    // Holder look-up
    output logic        o_lookup_valid,
    input  logic        i_lookup_ready,
    output lookup_req_t o_lookup,
    input  logic        i_lookup_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // The holder matters, not its key or round state
    input  lookup_rsp_t i_lookup_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Track table
    output logic                   o_tab_valid,
    output table_req_t             o_tab_req,
    input  track_t                 i_tab_rdata,
    input  logic                   i_alloc_ok,
    input  logic       [TRK_W-1:0] i_alloc_slot,
    input  logic       [GEN_W-1:0] i_alloc_gen,
    input  logic                   i_table_full,

    // Records
    input  logic i_out_room,
    output logic o_rec_push,
    output rec_t o_rec,

    output logic o_trk,
    output logic o_born,
    output logic o_drop_table,
    output logic o_promoted
);

  localparam int unsigned COUNT_FW = $clog2(DEPTH + 1);
  localparam int unsigned STAGES = TABLE_LATENCY + 1;

  typedef enum logic [1:0] {
    KIND_NONE = 2'd0,
    KIND_TRK  = 2'd1,
    KIND_NEW  = 2'd2,
    KIND_DROP = 2'd3
  } kind_e;

  typedef struct packed {
    kind_e            kind;
    particle_t        part;
    logic [TRK_W-1:0] slot;
    logic [GEN_W-1:0] gen;
  } stage_t;

  logic                     claims_r;
  logic      [COUNT_FW-1:0] owed_r;
  stage_t                   stage_r      [STAGES];
  track_t                   old_r;

  logic                     take;
  logic                     part_push;
  particle_t                part_out;
  logic                     part_empty;
  logic                     part_full;
  /* verilator lint_off UNUSEDSIGNAL */  // Credits bound the queues, not their counts
  logic      [COUNT_FW-1:0] part_count;
  logic      [COUNT_FW-1:0] claim_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     claim_push;
  logic                     claim_empty;
  logic                     claim_full;
  logic                     claim_valid;
  logic      [   TRK_W-1:0] claim_holder;
  logic                     ready;
  logic                     pop;
  logic                     held;
  logic                     last_writes;
  kind_e                    kind;
  logic                     go;
  track_t                   born;
  track_t                   updated;
  stage_t                   last;

  // Ask for each particle's holder in walk order, or pass it on when no claims were made
  assign take = i_part_valid && (32'(owed_r) < DEPTH) && (!claims_r || i_lookup_ready);
  assign o_part_pop = take;
  assign o_lookup_valid = i_part_valid && claims_r && (32'(owed_r) < DEPTH);
  assign o_lookup.kind = LOOKUP_HOLDER;
  assign o_lookup.index = i_part.index;
  assign part_push = take;

  apv_fifo #(
      .WIDTH($bits(particle_t)),
      .DEPTH(DEPTH)
  ) u_parts (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (part_push),
      .i_data (i_part),
      .o_full (part_full),
      .i_pop  (pop),
      .o_data (part_out),
      .o_empty(part_empty),
      .o_count(part_count)
  );

  // Holders come back in order after the look-up latency
  assign claim_push = i_lookup_rsp_valid && claims_r;

  apv_fifo #(
      .WIDTH(1 + TRK_W),
      .DEPTH(DEPTH)
  ) u_claims (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (claim_push),
      .i_data ({i_lookup_rsp.claim.valid, i_lookup_rsp.claim.holder}),
      .o_full (claim_full),
      .i_pop  (pop && claims_r),
      .o_data ({claim_valid, claim_holder}),
      .o_empty(claim_empty),
      .o_count(claim_count)
  );

  assign ready = !part_empty && (!claims_r || !claim_empty);
  assign held = claims_r && claim_valid;

  // The write of the oldest stage owns the port, so a new particle waits for it
  assign last = stage_r[STAGES-1];
  assign last_writes = last.kind == KIND_TRK;

  always_comb begin
    kind = KIND_NONE;
    go   = 1'b0;
    if (ready && i_out_room) begin
      if (held) begin
        kind = KIND_TRK;
        go   = !last_writes;
      end else if (i_table_full) begin
        kind = KIND_DROP;
        go   = 1'b1;
      end else begin
        kind = KIND_NEW;
        go   = !last_writes && i_alloc_ok;
      end
    end
  end

  assign pop = go;

  // Start a one-point track at the particle
  always_comb begin
    born = '0;
    born.px = part_out.x;
    born.py = part_out.y[PY_W-1:0];
    born.mark = i_mark;
    born.one_point = 1'b1;
    born.valid = 1'b1;
  end

  // Move a held track onto its particle
  always_comb begin
    updated = old_r;
    updated.px = last.part.x;
    updated.py = last.part.y[PY_W-1:0];
    updated.mark = i_mark;
    updated.one_point = 1'b0;
    updated.vx = velocity(last.part.x, old_r.px);
    updated.vy = velocity(last.part.y, {1'b0, old_r.py});
    updated.age = (old_r.age == AGE_MAX) ? AGE_MAX : old_r.age + 1'b1;
    updated.gap = '0;
  end

  // Drive the table: the oldest stage writes, a new particle reads its holder or allocates
  always_comb begin
    o_tab_valid = 1'b0;
    o_tab_req   = '0;
    if (last_writes) begin
      o_tab_valid = 1'b1;
      o_tab_req.op = TABLE_WRITE;
      o_tab_req.slot = last.slot;
      o_tab_req.entry = updated;
    end else if (go && (kind == KIND_TRK)) begin
      o_tab_valid = 1'b1;
      o_tab_req.op = TABLE_READ;
      o_tab_req.slot = claim_holder;
    end else if (go && (kind == KIND_NEW)) begin
      o_tab_valid = 1'b1;
      o_tab_req.op = TABLE_ALLOC;
      o_tab_req.slot = i_alloc_slot;
      o_tab_req.entry = born;
    end
  end

  // Carry each particle for the table latency, so records leave in walk order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < STAGES; i++) begin
        stage_r[i].kind <= KIND_NONE;
      end
    end else begin
      stage_r[0].kind <= go ? kind : KIND_NONE;
      for (int i = 1; i < STAGES; i++) begin
        stage_r[i].kind <= stage_r[i-1].kind;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    stage_r[0].part <= part_out;
    stage_r[0].slot <= (kind == KIND_TRK) ? claim_holder : i_alloc_slot;
    stage_r[0].gen  <= i_alloc_gen;
    for (int i = 1; i < STAGES; i++) begin
      stage_r[i].part <= stage_r[i-1].part;
      stage_r[i].slot <= stage_r[i-1].slot;
      stage_r[i].gen  <= stage_r[i-1].gen;
    end
    if (stage_r[STAGES-2].kind == KIND_TRK) begin
      old_r <= i_tab_rdata;
    end
  end

  // Send TRK or NEW from the oldest stage
  always_comb begin
    o_rec_push = (last.kind == KIND_TRK) || (last.kind == KIND_NEW);
    if (last.kind == KIND_TRK) begin
      o_rec = track_record(
        REC_TRK,
        {
          2'b00, last.part.sat, last.part.fallback
        },
        i_frame,
        old_r.gen,
        last.slot,
        last.part.x,
        last.part.y,
        last.part.amp,
        updated.age
      );
    end else begin
      o_rec = track_record(
        REC_NEW,
        {
          2'b00, last.part.sat, last.part.fallback
        },
        i_frame,
        last.gen,
        last.slot,
        last.part.x,
        last.part.y,
        last.part.amp,
        '0
      );
    end
    o_trk = last.kind == KIND_TRK;
    o_born = last.kind == KIND_NEW;
    o_drop_table = last.kind == KIND_DROP;
    o_promoted = (last.kind == KIND_TRK) && old_r.one_point;
  end

  // Count particles taken and not yet committed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claims_r <= 1'b0;
      owed_r   <= '0;
    end else begin
      owed_r <= owed_r + COUNT_FW'(take) - COUNT_FW'(pop);
      if (i_start) begin
        claims_r <= i_claims;
      end
    end
  end

  always_comb begin
    o_busy = i_start || (owed_r != '0);
    for (int i = 0; i < STAGES; i++) begin
      if (stage_r[i].kind != KIND_NONE) begin
        o_busy = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (owed_r == '0) && !last_writes)
  else $error("apv_tracks_update started while busy");

  a_holder_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last.kind == KIND_TRK |-> old_r.valid)
  else $error("apv_tracks_update particle held by a dead track");

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!part_push || !part_full || pop) && (!claim_push || !claim_full || pop))
  else $error("apv_tracks_update queue overflow");

  a_claim_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_rsp_valid |-> claims_r)
  else $error("apv_tracks_update holder answer without a look-up");
`endif

endmodule
