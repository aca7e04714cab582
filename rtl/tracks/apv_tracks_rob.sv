// Walk reorder buffer

module apv_tracks_rob
  import apv_pkg::*;
  import apv_tracks_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_abort,
    output logic o_busy,

    // Particles in walk order
    input  logic      i_part_valid,
    output logic      o_part_pop,
    input  particle_t i_part,

    // Holder look-up
    output logic        o_lookup_valid,
    input  logic        i_lookup_ready,
    output lookup_req_t o_lookup,
    input  logic        i_lookup_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // Holder look-ups return no round state
    input  lookup_rsp_t i_lookup_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Birth queries
    output logic   o_job_valid,
    input  logic   i_job_ready,
    output job_t   o_job,
    input  logic   i_birth_valid,
    output logic   o_birth_ready,
    input  birth_t i_birth,

    input logic [SEQ_W-1:0] i_set_k_seq,

    // Oldest entry towards commit
    output logic       o_head_valid,
    output rob_entry_t o_head,
    input  logic       i_retire,
    input  logic       i_rejob
);

  rob_state_e             state_r         [ROB_DEPTH];
  rob_state_e             state_nxt       [ROB_DEPTH];
  particle_t              part_r          [ROB_DEPTH];
  logic       [TRK_W-1:0] holder_r        [ROB_DEPTH];
  birth_t                 birth_r         [ROB_DEPTH];
  logic       [SEQ_W-1:0] mark_seq_r      [ROB_DEPTH];

  logic       [ROB_W-1:0] head_r;
  logic       [ROB_W-1:0] head_nxt;
  logic       [ROB_W-1:0] tail_r;
  logic       [ROB_W-1:0] tail_nxt;
  logic       [ROB_W-1:0] job_ptr_r;
  logic       [ROB_W-1:0] job_ptr_nxt;
  logic       [  ROB_W:0] count_r;
  logic       [  ROB_W:0] count_nxt;
  logic       [  ROB_W:0] job_left_r;
  logic       [  ROB_W:0] job_left_nxt;
  logic                   job_valid_r;
  logic                   job_valid_nxt;
  logic       [ROB_W-1:0] job_tag_r;
  logic       [ROB_W-1:0] job_tag_nxt;
  logic                   lookup1_valid_r;
  logic       [ROB_W-1:0] lookup1_tag_r;
  logic                   lookup2_valid_r;
  logic       [ROB_W-1:0] lookup2_tag_r;

  logic                   allocate;
  logic                   job_taken;
  logic                   job_load;
  logic                   rejob_head;
  logic                   ptr_need;
  logic                   ptr_held;
  logic                   load_from_ptr;
  logic                   skip_ptr;
  logic                   result_ok;

  // Take one particle per cycle and ask for its holder
  assign o_lookup_valid = i_part_valid && !i_abort && (count_r < (ROB_W + 1)'(ROB_DEPTH));
  assign o_lookup.kind = LOOKUP_HOLDER;
  assign o_lookup.index = i_part.index;
  assign allocate = o_lookup_valid && i_lookup_ready;
  assign o_part_pop = allocate;

  // Hold the birth query until it is taken
  assign o_job_valid = job_valid_r && !i_abort;
  assign job_taken = o_job_valid && i_job_ready;

  always_comb begin
    o_job = '0;
    o_job.kind = JOB_BIRTH;
    o_job.tag = job_tag_r;
    o_job.particle = part_r[job_tag_r].index;
    o_job.px = part_r[job_tag_r].x;
    o_job.py = part_r[job_tag_r].y;
  end

  // Repeat a rejected query first, then issue queries in walk order
  assign rejob_head = (count_r != '0) && (state_r[head_r] == ROB_REJOB);
  assign ptr_need = (job_left_r != '0) && (state_r[job_ptr_r] == ROB_NEED);
  assign ptr_held = (job_left_r != '0) && (state_r[job_ptr_r] == ROB_HELD);
  assign job_load = (!job_valid_r || job_taken) && (rejob_head || ptr_need) && !i_abort;
  assign load_from_ptr = job_load && !rejob_head;
  assign skip_ptr = ptr_held || load_from_ptr;

  assign o_birth_ready = 1'b1;
  assign result_ok = i_birth_valid && (state_r[i_birth.tag] == ROB_WAIT);

  // Present the oldest entry once its outcome is known
  assign o_head_valid = (count_r != '0) && !i_abort &&
      ((state_r[head_r] == ROB_HELD) || (state_r[head_r] == ROB_DONE));
  always_comb begin
    o_head.state = state_r[head_r];
    o_head.part = part_r[head_r];
    o_head.holder = holder_r[head_r];
    o_head.birth = birth_r[head_r];
    o_head.mark_seq = mark_seq_r[head_r];
  end

  // Move every entry through its states
  always_comb begin
    for (int i = 0; i < ROB_DEPTH; i++) begin
      state_nxt[i] = state_r[i];
      if (allocate && (tail_r == ROB_W'(i))) begin
        state_nxt[i] = ROB_LOOKUP;
      end
      if (lookup2_valid_r && (lookup2_tag_r == ROB_W'(i))) begin
        state_nxt[i] = i_lookup_rsp.claim.valid ? ROB_HELD : ROB_NEED;
      end
      if (job_load && (job_tag_nxt == ROB_W'(i))) begin
        state_nxt[i] = ROB_WAIT;
      end
      if (result_ok && (i_birth.tag == ROB_W'(i))) begin
        state_nxt[i] = ROB_DONE;
      end
      if (i_retire && (head_r == ROB_W'(i))) begin
        state_nxt[i] = ROB_FREE;
      end
      if (i_rejob && (head_r == ROB_W'(i))) begin
        state_nxt[i] = ROB_REJOB;
      end
      if (i_abort) begin
        state_nxt[i] = ROB_FREE;
      end
    end
  end

  // Advance the pointers
  always_comb begin
    head_nxt = head_r;
    tail_nxt = tail_r;
    job_ptr_nxt = job_ptr_r;
    count_nxt = count_r;
    job_left_nxt = job_left_r;
    job_valid_nxt = job_valid_r;
    job_tag_nxt = job_tag_r;
    if (allocate) begin
      tail_nxt = tail_r + 1'b1;
    end
    if (i_retire) begin
      head_nxt = head_r + 1'b1;
    end
    count_nxt = count_r + (ROB_W + 1)'(allocate) - (ROB_W + 1)'(i_retire);
    if (skip_ptr) begin
      job_ptr_nxt = job_ptr_r + 1'b1;
    end
    job_left_nxt = job_left_r + (ROB_W + 1)'(allocate) - (ROB_W + 1)'(skip_ptr);
    if (job_taken) begin
      job_valid_nxt = 1'b0;
    end
    if (job_load) begin
      job_valid_nxt = 1'b1;
      job_tag_nxt   = rejob_head ? head_r : job_ptr_r;
    end
    if (i_abort) begin
      head_nxt = '0;
      tail_nxt = '0;
      job_ptr_nxt = '0;
      count_nxt = '0;
      job_left_nxt = '0;
      job_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < ROB_DEPTH; i++) begin
        state_r[i] <= ROB_FREE;
      end
      head_r <= '0;
      tail_r <= '0;
      job_ptr_r <= '0;
      count_r <= '0;
      job_left_r <= '0;
      job_valid_r <= 1'b0;
      job_tag_r <= '0;
      lookup1_valid_r <= 1'b0;
      lookup2_valid_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      head_r <= head_nxt;
      tail_r <= tail_nxt;
      job_ptr_r <= job_ptr_nxt;
      count_r <= count_nxt;
      job_left_r <= job_left_nxt;
      job_valid_r <= job_valid_nxt;
      job_tag_r <= job_tag_nxt;
      lookup1_valid_r <= allocate;
      lookup2_valid_r <= lookup1_valid_r && !i_abort;
    end
  end

  // Store entry data as it arrives
  always_ff @(posedge i_clk) begin
    lookup1_tag_r <= tail_r;
    lookup2_tag_r <= lookup1_tag_r;
    if (allocate) begin
      part_r[tail_r] <= i_part;
    end
    if (lookup2_valid_r) begin
      holder_r[lookup2_tag_r] <= i_lookup_rsp.claim.holder;
    end
    if (result_ok) begin
      birth_r[i_birth.tag] <= i_birth;
    end
    if (job_taken) begin
      mark_seq_r[job_tag_r] <= i_set_k_seq;
    end
  end

  assign o_busy = (count_r != '0) || lookup1_valid_r || lookup2_valid_r;

`ifndef SYNTHESIS
  a_holder_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup2_valid_r |-> i_lookup_rsp_valid)
  else $error("apv_tracks_rob holder response missing");

  a_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_birth_valid && !i_abort |-> result_ok)
  else $error("apv_tracks_rob birth result for an entry that does not wait");

  a_commit_at_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire || i_rejob |-> o_head_valid)
  else $error("apv_tracks_rob retire without a ready head");

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid && !i_job_ready |=> $stable(
      o_job
  ) || i_abort)
  else $error("apv_tracks_rob birth query changed under back-pressure");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (ROB_W + 1)'(ROB_DEPTH))
  else $error("apv_tracks_rob count above depth");

  a_job_left_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_left_r <= count_r)
  else $error("apv_tracks_rob query pointer outside the buffer");
`endif

endmodule
