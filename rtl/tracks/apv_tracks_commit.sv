// Update and birth commit

module apv_tracks_commit
  import apv_pkg::*;
  import apv_tracks_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_start,
    input  logic               i_abort,
    output logic               o_busy,
    input  logic [FRAME_W-1:0] i_frame_k,
    input  logic [FRAME_W-1:0] i_frame_k1,
    input  logic [ SLOT_W-1:0] i_slot_k,
    input  logic [ SLOT_W-1:0] i_slot_k1,
    input  logic               i_mark,

    // Oldest walk entry
    input  logic       i_head_valid,
    input  rob_entry_t i_head,
    output logic       o_retire,
    output logic       o_rejob,

    // Track table
    output logic                   o_tab_valid,
    output table_req_t             o_tab_req,
    input  track_t                 i_tab_rdata,
    input  logic                   i_alloc_ok,
    input  logic       [TRK_W-1:0] i_alloc_slot,
    input  logic       [GEN_W-1:0] i_alloc_gen,
    input  logic                   i_table_full,

    // Records and linked bits
    input  logic     i_out_room,
    output logic     o_rec_push,
    output rec_t     o_rec,
    input  logic     i_set_room,
    output logic     o_set_valid,
    output set_req_t o_set,

    output logic o_trk,
    output logic o_born,
    output logic o_drop_table
);

  typedef enum logic [1:0] {
    FINAL_NONE  = 2'd0,
    FINAL_HELD  = 2'd1,
    FINAL_BIRTH = 2'd2
  } final_e;

  final_e                 final_r;
  final_e                 final_nxt;
  particle_t              final_part_r;
  logic      [ TRK_W-1:0] final_slot_r;
  logic      [ GEN_W-1:0] final_gen_r;
  logic      [ SEQ_W-1:0] birth_seq_r;
  logic      [ SEQ_W-1:0] birth_seq_nxt;
  logic      [PART_W-1:0] ring_r        [RING_DEPTH];

  logic                   ready;
  logic                   is_held;
  logic                   is_birth;
  logic      [ SEQ_W-1:0] window;
  logic                   taken;
  logic                   taken_r;
  logic                   checked_r;
  logic                   check;
  logic                   start_held;
  logic                   start_birth;
  logic                   no_orphan;
  logic                   refused;
  track_t                 held_old;
  track_t                 held_new;
  track_t                 born;
  logic      [ GEN_W-1:0] trk_gen;
  logic      [ TRK_W-1:0] trk_slot;
  logic      [ AGE_W-1:0] trk_age;

  assign ready = i_head_valid && !i_abort && (final_r == FINAL_NONE) && i_out_room && i_set_room;
  assign is_held = i_head.state == ROB_HELD;
  assign is_birth = i_head.state == ROB_DONE;

  // Repeat a query whose orphan went to a birth that it could not have seen
  assign window = birth_seq_r - i_head.mark_seq;

  always_comb begin
    taken = 1'b0;
    for (int i = 0; i < RING_DEPTH; i++) begin
      if ((SEQ_W'(RING_W'(RING_W'(i) - i_head.mark_seq[RING_W-1:0])) < window) &&
          (ring_r[i] == i_head.birth.orphan)) begin
        taken = 1'b1;
      end
    end
  end

  // Classify the head entry
  always_comb begin
    start_held = ready && is_held;
    start_birth = 1'b0;
    no_orphan = 1'b0;
    refused = 1'b0;
    o_rejob = 1'b0;
    if (ready && is_birth) begin
      if (!i_head.birth.found) begin
        no_orphan = 1'b1;
      end else if (checked_r) begin
        if (taken_r) begin
          o_rejob = 1'b1;
        end else if (i_table_full) begin
          refused = 1'b1;
        end else if (i_alloc_ok) begin
          start_birth = 1'b1;
        end
      end
    end
    o_retire = start_held || start_birth || no_orphan || refused;
    o_born = start_birth;
    o_drop_table = refused;
  end

  // Update a held track from its frame-(k+1) particle
  assign held_old = i_tab_rdata;

  always_comb begin
    held_new = held_old;
    held_new.px = final_part_r.x;
    held_new.py = final_part_r.y[PY_W-1:0];
    held_new.vx = velocity(final_part_r.x, held_old.px);
    held_new.vy = velocity(final_part_r.y, {1'b0, held_old.py});
    held_new.age = (held_old.age == AGE_MAX) ? AGE_MAX : held_old.age + 1'b1;
    held_new.gap = '0;
    held_new.mark = i_mark;
  end

  // Start a track at the particle, moving away from its orphan
  always_comb begin
    born = '0;
    born.px = i_head.part.x;
    born.py = i_head.part.y[PY_W-1:0];
    born.mark = i_mark;
    born.vx = velocity(i_head.part.x, i_head.birth.ox);
    born.vy = velocity(i_head.part.y, i_head.birth.oy);
    born.gen = i_alloc_gen;
    born.age = AGE_W'(1);
    born.gap = '0;
    born.valid = 1'b1;
  end

  // Drive the table, records and linked bits of both steps
  always_comb begin
    o_tab_valid = 1'b0;
    o_tab_req = '0;
    o_rec_push = 1'b0;
    o_rec = '0;
    o_set_valid = 1'b0;
    o_set = '0;
    trk_gen = final_gen_r;
    trk_slot = final_slot_r;
    trk_age = AGE_W'(1);
    if (final_r == FINAL_HELD) begin
      trk_gen = held_old.gen;
      trk_age = held_new.age;
    end

    if (final_r != FINAL_NONE) begin
      o_rec_push = 1'b1;
      o_rec = track_record(
        REC_TRK,
        {
          2'b00, final_part_r.sat, final_part_r.fallback
        },
        i_frame_k1,
        trk_gen,
        trk_slot,
        final_part_r.x,
        final_part_r.y,
        final_part_r.amp,
        trk_age
      );
      o_set_valid = 1'b1;
      o_set.slot = i_slot_k1;
      o_set.addr = final_part_r.index;
      if (final_r == FINAL_HELD) begin
        o_tab_valid = 1'b1;
        o_tab_req.op = TABLE_WRITE;
        o_tab_req.slot = final_slot_r;
        o_tab_req.entry = held_new;
      end
    end else if (start_held) begin
      o_tab_valid = 1'b1;
      o_tab_req.op = TABLE_READ;
      o_tab_req.slot = i_head.holder;
    end else if (start_birth) begin
      o_tab_valid = 1'b1;
      o_tab_req.op = TABLE_ALLOC;
      o_tab_req.slot = i_alloc_slot;
      o_tab_req.entry = born;
      o_rec_push = 1'b1;
      o_rec = track_record(
        REC_NEW,
        {
          2'b00, i_head.birth.sat, i_head.birth.fallback
        },
        i_frame_k,
        i_alloc_gen,
        i_alloc_slot,
        i_head.birth.ox,
        i_head.birth.oy,
        i_head.birth.amp,
        '0
      );
      o_set_valid = 1'b1;
      o_set.slot = i_slot_k;
      o_set.addr = i_head.birth.orphan;
    end
    o_trk = final_r != FINAL_NONE;
  end

  // Finish a commit in the following cycle
  always_comb begin
    final_nxt = FINAL_NONE;
    birth_seq_nxt = birth_seq_r;
    if (start_held) begin
      final_nxt = FINAL_HELD;
    end else if (start_birth) begin
      final_nxt = FINAL_BIRTH;
      birth_seq_nxt = birth_seq_r + 1'b1;
    end
    if (i_start) begin
      birth_seq_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      final_r <= FINAL_NONE;
      birth_seq_r <= '0;
    end else begin
      final_r <= final_nxt;
      birth_seq_r <= birth_seq_nxt;
    end
  end

  // Check the ring one cycle ahead to keep it off the table write path, which is safe because
  // only a commit of this same head could change the ring in between
  assign check = i_head_valid && !i_abort && is_birth && i_head.birth.found && !checked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checked_r <= 1'b0;
      taken_r   <= 1'b0;
    end else if (i_abort || o_retire || o_rejob) begin
      checked_r <= 1'b0;
    end else if (check) begin
      checked_r <= 1'b1;
      taken_r   <= taken;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_held || start_birth) begin
      final_part_r <= i_head.part;
      final_slot_r <= start_held ? i_head.holder : i_alloc_slot;
      final_gen_r  <= i_alloc_gen;
    end
    if (start_birth) begin
      ring_r[RING_W'(birth_seq_r)] <= i_head.birth.orphan;
    end
  end

  assign o_busy = final_r != FINAL_NONE;

`ifndef SYNTHESIS
  a_held_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) final_r == FINAL_HELD |-> held_old.valid)
  else $error("apv_tracks_commit particle held by a dead track");

  a_window_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready && is_birth |-> window <= SEQ_W'(RING_DEPTH))
  else $error("apv_tracks_commit birth window beyond the ring");

  a_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      final_r != FINAL_NONE |-> !(start_held || start_birth))
  else $error("apv_tracks_commit overlapping commits");
`endif

endmodule
