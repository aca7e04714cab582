// Claim round pass

module apv_tracks_claim
  import apv_pkg::*;
  import apv_tracks_pkg::*;
#(
    parameter int unsigned JOB_DEPTH = 4
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_begin,
    input  logic               i_start,
    input  logic [ROUND_W-1:0] i_round,
    input  logic               i_halt,
    input  logic               i_abort,
    input  logic               i_stopping_nxt,
    output logic               o_busy,
    input  logic [COUNT_W-1:0] i_hwm,
    input  logic               i_has_established,
    input  logic               i_has_one_point,

    // Track table reads
    output logic               o_tab_valid,
    output logic   [TRK_W-1:0] o_tab_slot,
    input  track_t             i_tab_rdata,

    // Round state look-up
    output logic        o_lookup_valid,
    input  logic        i_lookup_ready,
    output lookup_req_t o_lookup,
    input  logic        i_lookup_rsp_valid,
    input  lookup_rsp_t i_lookup_rsp,

    // Search jobs
    output logic o_job_valid,
    input  logic i_job_ready,
    output job_t o_job,
    input  logic i_claim_applied,

    // Round-1 searches issued so far, by kind, as a slot bound
    output logic [COUNT_W-1:0] o_limit_established,
    output logic [COUNT_W-1:0] o_limit_one_point
);

  localparam int unsigned QUEUE_DEPTH = JOB_DEPTH - 1;
  localparam int unsigned STORE_COUNT_W = $clog2(JOB_DEPTH);

  typedef enum logic [1:0] {
    PASS_IDLE        = 2'd0,
    PASS_ESTABLISHED = 2'd1,
    PASS_ONE_POINT   = 2'd2,
    PASS_WAIT        = 2'd3
  } pass_e;

  pass_e                          pass_r;
  pass_e                          pass_nxt;
  logic       [      ROUND_W-1:0] round_r;
  logic                           stop_r;
  logic                           stop_nxt;
  logic                           stopping;
  logic                           stopping_nxt;
  logic       [      COUNT_W-1:0] issued_r;
  logic       [      COUNT_W-1:0] issued_nxt;
  logic       [      COUNT_W-1:0] applied_r;
  logic       [      COUNT_W-1:0] applied_nxt;
  logic       [      COUNT_W-1:0] limit_est_r;
  logic       [      COUNT_W-1:0] limit_est_nxt;
  logic       [      COUNT_W-1:0] limit_op_r;
  logic       [      COUNT_W-1:0] limit_op_nxt;

  logic                           scan_start;
  logic                           scan_busy;
  logic                           scan_valid;
  logic                           scan_pop;
  scan_item_t                     scan_item;
  logic                           pending;
  logic                           kind_match;
  logic                           push;
  job_t                           push_job;
  logic                           fifo_full;
  logic                           fifo_empty;
  logic                           fifo_pop;
  logic                           head_valid_r;
  logic                           head_valid_nxt;
  job_t                           head_r;
  job_t                           head_nxt;
  logic                           job_valid_r;
  logic                           store_push;
  logic                           store_pop;
  logic                           store_full;
  logic                           store_empty;
  job_t                           store_job;
  job_t                           queue_r         [QUEUE_DEPTH];
  job_t                           queue_nxt       [QUEUE_DEPTH];
  logic       [STORE_COUNT_W-1:0] store_count_r;
  logic       [STORE_COUNT_W-1:0] store_count_nxt;
  logic                           job_taken;
  logic                           sub_done;

  assign stopping = stop_r || i_halt || i_abort;

  apv_tracks_scan u_scan (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (scan_start),
      .i_need_state      ((i_start ? i_round : round_r) != 2'd1),
      .i_match_kind      (1'b1),
      .i_one_point       (pass_nxt == PASS_ONE_POINT),
      .i_stop            (stopping),
      .i_limit           (i_hwm),
      .o_busy            (scan_busy),
      .i_port_free       (1'b1),
      .o_tab_valid       (o_tab_valid),
      .o_tab_slot        (o_tab_slot),
      .i_tab_rdata       (i_tab_rdata),
      .o_lookup_valid    (o_lookup_valid),
      .i_lookup_ready    (i_lookup_ready),
      .o_lookup          (o_lookup),
      .i_lookup_rsp_valid(i_lookup_rsp_valid),
      .i_lookup_rsp      (i_lookup_rsp),
      .o_valid           (scan_valid),
      .i_pop             (scan_pop),
      .o_item            (scan_item)
  );

  // Pick the tracks of this kind that claim in this round
  always_comb begin
    case (round_r)
      2'd1: pending = 1'b1;
      2'd2: pending = scan_item.state.pend2;
      default: pending = scan_item.state.pend3;
    endcase
    kind_match = scan_item.entry.one_point == (pass_r == PASS_ONE_POINT);
    scan_pop = scan_valid && (stopping || !fifo_full);
    push = scan_pop && !stopping && scan_item.entry.valid && kind_match && pending;
    push_job = '0;
    push_job.kind = scan_item.entry.one_point ? JOB_ONE_POINT : JOB_ESTABLISHED;
    push_job.track = scan_item.slot;
    push_job.round = round_r;
    push_job.rank = (round_r == 2'd1) ? '0 : scan_item.state.rank + 1'b1;
    push_job.px = scan_item.entry.px;
    push_job.py = {1'b0, scan_item.entry.py};
    push_job.vx = scan_item.entry.vx;
    push_job.vy = scan_item.entry.vy;
  end

  // Keep the oldest job in a head register in front of the queue, so that the job port leaves
  // from flops. Head and queue together hold JOB_DEPTH jobs and show each job in the same cycle
  // as one FIFO of that depth would.
  assign fifo_full  = head_valid_r && store_full;
  assign fifo_empty = !head_valid_r;
  assign fifo_pop   = head_valid_r && (stopping || i_job_ready);
  assign store_pop  = !store_empty && (fifo_pop || !head_valid_r);
  assign store_push = push && !(store_empty && (fifo_pop || !head_valid_r));

  // Shift the queue towards its oldest entry
  always_comb begin
    queue_nxt = queue_r;
    store_count_nxt = store_count_r - STORE_COUNT_W'(store_pop);
    if (store_pop) begin
      for (int i = 0; i < QUEUE_DEPTH - 1; i++) begin
        queue_nxt[i] = queue_r[i+1];
      end
    end
    if (store_push) begin
      queue_nxt[store_count_nxt] = push_job;
      store_count_nxt = store_count_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_count_r <= '0;
    end else begin
      store_count_r <= store_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
  end

  assign store_job   = queue_r[0];
  assign store_empty = store_count_r == '0;
  assign store_full  = store_count_r == STORE_COUNT_W'(QUEUE_DEPTH);

  // Refill the head from the queue, or straight from the scan
  always_comb begin
    head_valid_nxt = head_valid_r;
    head_nxt = head_r;
    if (fifo_pop || !head_valid_r) begin
      head_valid_nxt = !store_empty || push;
      head_nxt = store_empty ? push_job : store_job;
    end
  end

  // Drop queued jobs once the deadline stops the rounds. The valid flop takes the stop of the
  // next cycle, so that a job is never offered in a halt or abort cycle.
  assign stop_nxt = !(i_start || i_begin) && (stop_r || i_halt || i_abort);
  assign stopping_nxt = stop_nxt || i_stopping_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      job_valid_r  <= 1'b0;
    end else begin
      head_valid_r <= head_valid_nxt;
      job_valid_r  <= head_valid_nxt && !stopping_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
  end

  assign o_job_valid = job_valid_r;
  assign o_job = head_r;
  assign job_taken = o_job_valid && i_job_ready;

  // A sub-pass ends when its scan is drained and search has taken every job
  assign sub_done = !scan_busy && fifo_empty;

  always_comb begin
    pass_nxt = pass_r;
    scan_start = 1'b0;
    limit_est_nxt = limit_est_r;
    limit_op_nxt = limit_op_r;
    issued_nxt = issued_r + COUNT_W'(job_taken);
    applied_nxt = applied_r + COUNT_W'(i_claim_applied && (pass_r != PASS_IDLE));

    // Note the last round-1 search handed over of each kind
    if (job_taken && (round_r == 2'd1)) begin
      if (o_job.kind == JOB_ONE_POINT) begin
        limit_op_nxt = COUNT_W'(o_job.track) + 1'b1;
      end else begin
        limit_est_nxt = COUNT_W'(o_job.track) + 1'b1;
      end
    end

    case (pass_r)
      PASS_ESTABLISHED: begin
        if (stopping) begin
          pass_nxt = PASS_WAIT;
        end else if (sub_done) begin
          if (round_r == 2'd1) begin
            limit_est_nxt = '1;
          end
          if (i_has_one_point) begin
            scan_start = 1'b1;
            pass_nxt   = PASS_ONE_POINT;
          end else begin
            if (round_r == 2'd1) begin
              limit_op_nxt = '1;
            end
            pass_nxt = PASS_WAIT;
          end
        end
      end
      PASS_ONE_POINT: begin
        if (stopping) begin
          pass_nxt = PASS_WAIT;
        end else if (sub_done) begin
          if (round_r == 2'd1) begin
            limit_op_nxt = '1;
          end
          pass_nxt = PASS_WAIT;
        end
      end
      PASS_WAIT: begin
        if (!scan_busy && fifo_empty && (i_abort || (applied_r == issued_r))) begin
          pass_nxt = PASS_IDLE;
        end
      end
      default: begin
      end
    endcase

    // Start the established sub-pass, or skip a kind that has no live track
    if (i_start) begin
      issued_nxt  = '0;
      applied_nxt = '0;
      if (i_has_established) begin
        scan_start = 1'b1;
        pass_nxt   = PASS_ESTABLISHED;
      end else if (i_has_one_point) begin
        scan_start = 1'b1;
        pass_nxt   = PASS_ONE_POINT;
      end else begin
        pass_nxt = PASS_WAIT;
      end
      if (i_round == 2'd1) begin
        limit_est_nxt = i_has_established ? '0 : '1;
        limit_op_nxt  = i_has_one_point ? '0 : '1;
      end
    end
    if (i_begin) begin
      limit_est_nxt = '0;
      limit_op_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_r <= PASS_IDLE;
      round_r <= 2'd1;
      stop_r <= 1'b0;
      issued_r <= '0;
      applied_r <= '0;
      limit_est_r <= '0;
      limit_op_r <= '0;
    end else begin
      pass_r <= pass_nxt;
      issued_r <= issued_nxt;
      applied_r <= applied_nxt;
      limit_est_r <= limit_est_nxt;
      limit_op_r <= limit_op_nxt;
      if (i_start) begin
        round_r <= i_round;
      end
      stop_r <= stop_nxt;
    end
  end

  assign o_busy = (pass_r != PASS_IDLE) || i_start;
  assign o_limit_established = limit_est_r;
  assign o_limit_one_point = limit_op_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !fifo_full)
  else $error("apv_tracks_claim job FIFO overflow");

  a_applied_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pass_r != PASS_IDLE) && !stop_r |-> applied_r <= issued_r)
  else $error("apv_tracks_claim more claims applied than jobs issued");

  a_established_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_taken && (o_job.kind == JOB_ESTABLISHED) |-> pass_r == PASS_ESTABLISHED)
  else $error("apv_tracks_claim established search after a one-point search");

  // Only a halt or an abort withdraws a job that search has not taken
  a_job_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready |=> (o_job_valid && $stable(
      o_job
  )) || stopping)
  else $error("apv_tracks_claim job dropped or changed under back-pressure");

  a_job_valid_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid == (head_valid_r && !stopping))
  else $error("apv_tracks_claim job valid flop out of step with the queue");

  a_job_not_stopping :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid |-> !i_halt && !i_abort)
  else $error("apv_tracks_claim job offered in a halt or abort cycle");

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (store_push -> !store_full || store_pop) && (store_pop -> !store_empty))
  else $error("apv_tracks_claim job queue overflow or underflow");

  a_head_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !store_empty |-> head_valid_r)
  else $error("apv_tracks_claim queued job behind an empty head");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> pass_r == PASS_IDLE)
  else $error("apv_tracks_claim round started while busy");
`endif

endmodule
