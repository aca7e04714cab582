// Frame walker and store port

module apv_tracks_walk
  import apv_pkg::*;
  import apv_tracks_pkg::*;
#(
    parameter int unsigned HEAD_DEPTH = 4,
    parameter int unsigned PART_DEPTH = 4,
    parameter int unsigned SET_DEPTH  = 8
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_start,
    input  logic              i_abort,
    input  logic              i_k1_reopened,
    output logic              o_busy,
    output logic              o_idle,
    input  logic [SLOT_W-1:0] i_slot_k,
    input  logic [SLOT_W-1:0] i_slot_k1,
    input  logic [ DIM_W-1:0] i_width,
    input  logic [ DIM_W-1:0] i_height,

    // Particle store
    output logic    o_ps_req_valid,
    input  logic    i_ps_req_ready,
    output ps_req_t o_ps_req,
    input  logic    i_ps_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // The walk never reads linked bits
    input  ps_rsp_t i_ps_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Particles in walk order
    output logic      o_part_valid,
    input  logic      i_part_pop,
    output particle_t o_part,

    // Linked-bit writes
    input  logic                 i_set_valid,
    input  set_req_t             i_set,
    output logic                 o_set_room,
    output logic     [SEQ_W-1:0] o_set_k_seq
);

  localparam int unsigned HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);
  localparam int unsigned PART_COUNT_W = $clog2(PART_DEPTH + 1);
  localparam int unsigned SET_COUNT_W = $clog2(SET_DEPTH + 1);

  typedef struct packed {
    logic [BINX_W-1:0] bx;
    logic [BINY_W-1:0] by;
    logic [PART_W-1:0] index;
  } list_t;

  typedef enum logic [1:0] {
    CHAIN_IDLE  = 2'd0,
    CHAIN_ISSUE = 2'd1,
    CHAIN_WAIT  = 2'd2
  } chain_e;

  typedef enum logic [1:0] {
    REQ_NONE = 2'd0,
    REQ_HEAD = 2'd1,
    REQ_REC  = 2'd2
  } req_kind_e;

  typedef struct packed {
    req_kind_e kind;
    list_t     list;
  } flight_t;

  logic                         active_r;
  logic                         active_nxt;
  logic      [      BINX_W-1:0] bin_x_r;
  logic      [      BINX_W-1:0] bin_x_nxt;
  logic      [        BINY_W:0] bin_y_r;
  logic      [        BINY_W:0] bin_y_nxt;
  logic      [      BINX_W-1:0] bins_across;
  logic      [        BINY_W:0] bins_down;
  chain_e                       chain_r;
  chain_e                       chain_nxt;
  list_t                        chain_list_r;
  list_t                        chain_list_nxt;
  flight_t                      flight1_r;
  flight_t                      flight2_r;
  flight_t                      flight_in;
  logic      [       SEQ_W-1:0] set_k_seq_r;

  logic                         bins_left;
  logic      [             1:0] heads_in_flight;
  logic      [             1:0] recs_in_flight;
  logic                         head_credit;
  logic                         part_credit;
  logic                         rsp_head;
  logic                         rsp_rec;
  logic                         list_continues;
  logic                         list_from_queue;
  logic                         chain_free;
  logic                         rec_accepted;
  list_t                        rec_list;
  logic                         want_rec;
  logic                         want_set;
  logic                         want_head;
  logic                         grant_rec;
  logic                         grant_set;
  logic                         grant_head;
  logic                         drop_set;
  logic                         store_stop;

  logic                         head_push;
  list_t                        head_in;
  logic                         head_pop;
  list_t                        head_out;
  logic                         head_full;
  logic                         head_empty;
  logic      [HEAD_COUNT_W-1:0] head_count;

  logic                         part_push;
  particle_t                    part_in;
  logic                         part_pop;
  logic                         part_full;
  logic                         part_empty;
  logic      [PART_COUNT_W-1:0] part_count;

  set_req_t                     set_out;
  logic                         set_pop;
  logic                         set_full;
  logic                         set_empty;
  logic      [ SET_COUNT_W-1:0] set_count;

  assign store_stop  = i_abort;
  assign bins_across = BINX_W'((i_width + 11'd15) >> 4);
  assign bins_down   = (BINY_W + 1)'((i_height + 11'd15) >> 4);
  assign bins_left   = active_r && (bin_y_r < bins_down);

  // Count requests in flight by kind
  always_comb begin
    heads_in_flight = 2'((flight1_r.kind == REQ_HEAD)) + 2'((flight2_r.kind == REQ_HEAD));
    recs_in_flight  = 2'((flight1_r.kind == REQ_REC)) + 2'((flight2_r.kind == REQ_REC));
  end

  assign head_credit = (32'(head_count) + 32'(heads_in_flight)) < HEAD_DEPTH;
  assign part_credit = (32'(part_count) + 32'(recs_in_flight)) < PART_DEPTH;

  // Route the response of the request issued two cycles ago
  assign rsp_head = flight2_r.kind == REQ_HEAD;
  assign rsp_rec = flight2_r.kind == REQ_REC;
  assign list_continues = rsp_rec && (i_ps_rsp.rec.next < flight2_r.list.index);

  // A list goes on from the response, from a stalled chain or from the head queue. The next
  // index goes to the port in the cycle it returns, which keeps a list at two cycles a record.
  assign chain_free = (chain_r == CHAIN_IDLE) || (rsp_rec && !list_continues);

  always_comb begin
    list_from_queue = 1'b0;
    rec_list = chain_list_r;
    want_rec = 1'b0;
    if (list_continues) begin
      rec_list = flight2_r.list;
      rec_list.index = i_ps_rsp.rec.next;
      want_rec = 1'b1;
    end else if (chain_r == CHAIN_ISSUE) begin
      want_rec = 1'b1;
    end else if (chain_free && !head_empty) begin
      rec_list = head_out;
      list_from_queue = 1'b1;
      want_rec = 1'b1;
    end
  end

  // Drop linked bits that nobody will read. After the deadline frame k is gone, and once frame
  // k+1's slot is reopened a late set would land on a record of the new frame.
  assign drop_set   = !set_empty && ((store_stop && (set_out.slot == i_slot_k)) ||
      (i_k1_reopened && (set_out.slot == i_slot_k1)));

  // Arbitrate the port: record chain, then linked bits, then heads
  assign want_set = !set_empty && !drop_set;
  assign want_head = bins_left && head_credit && !store_stop;
  assign grant_rec = want_rec && part_credit && !store_stop;
  assign grant_set = want_set && !grant_rec;
  assign grant_head = want_head && !grant_rec && !want_set;

  always_comb begin
    o_ps_req_valid = grant_rec || grant_set || grant_head;
    o_ps_req.op = PS_HEAD;
    o_ps_req.slot = i_slot_k1;
    o_ps_req.addr = {bin_y_r[BINY_W-1:0], bin_x_r};
    if (grant_rec) begin
      o_ps_req.op   = PS_REC;
      o_ps_req.addr = rec_list.index;
    end else if (grant_set) begin
      o_ps_req.op   = PS_SET;
      o_ps_req.slot = set_out.slot;
      o_ps_req.addr = set_out.addr;
    end
  end

  // Note what each accepted read returns
  always_comb begin
    flight_in.kind = REQ_NONE;
    flight_in.list = rec_list;
    if (o_ps_req_valid && i_ps_req_ready) begin
      if (grant_rec) begin
        flight_in.kind = REQ_REC;
      end else if (grant_head) begin
        flight_in.kind = REQ_HEAD;
        flight_in.list.bx = bin_x_r;
        flight_in.list.by = bin_y_r[BINY_W-1:0];
      end
    end
  end

  // Step the record chain
  assign rec_accepted = grant_rec && i_ps_req_ready;

  always_comb begin
    chain_nxt = chain_r;
    chain_list_nxt = chain_list_r;
    if (rec_accepted) begin
      chain_nxt = CHAIN_WAIT;
      chain_list_nxt = rec_list;
    end else if (list_continues) begin
      chain_nxt = CHAIN_ISSUE;
      chain_list_nxt = rec_list;
    end else if (chain_free) begin
      chain_nxt = CHAIN_IDLE;
    end
    if (store_stop || i_start) begin
      chain_nxt = CHAIN_IDLE;
    end
  end

  assign head_pop = list_from_queue && rec_accepted;

  // Step over the bins of frame k+1 in walk order
  always_comb begin
    active_nxt = active_r;
    bin_x_nxt  = bin_x_r;
    bin_y_nxt  = bin_y_r;
    if (i_start) begin
      active_nxt = 1'b1;
      bin_x_nxt  = '0;
      bin_y_nxt  = '0;
    end else if (grant_head && i_ps_req_ready) begin
      if (bin_x_r == bins_across - 1'b1) begin
        bin_x_nxt = '0;
        bin_y_nxt = bin_y_r + 1'b1;
      end else begin
        bin_x_nxt = bin_x_r + 1'b1;
      end
    end
    if (active_r && (store_stop || (!bins_left && o_idle && head_empty))) begin
      active_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      bin_x_r <= '0;
      bin_y_r <= '0;
      chain_r <= CHAIN_IDLE;
      flight1_r.kind <= REQ_NONE;
      flight2_r.kind <= REQ_NONE;
      set_k_seq_r <= '0;
    end else begin
      active_r <= active_nxt;
      bin_x_r <= bin_x_nxt;
      bin_y_r <= bin_y_nxt;
      chain_r <= chain_nxt;
      flight1_r.kind <= store_stop ? REQ_NONE : flight_in.kind;
      flight2_r.kind <= store_stop ? REQ_NONE : flight1_r.kind;
      if (i_start) begin
        set_k_seq_r <= '0;
      end else if (grant_set && i_ps_req_ready && (set_out.slot == i_slot_k)) begin
        set_k_seq_r <= set_k_seq_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    chain_list_r   <= chain_list_nxt;
    flight1_r.list <= flight_in.list;
    flight2_r.list <= flight1_r.list;
  end

  // Queue the non-empty bin heads
  assign head_push = rsp_head && i_ps_rsp.head.nonempty;
  assign head_in   = '{bx: flight2_r.list.bx, by: flight2_r.list.by, index: i_ps_rsp.head.index};

  apv_fifo #(
      .WIDTH($bits(list_t)),
      .DEPTH(HEAD_DEPTH)
  ) u_heads (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (head_push),
      .i_data (head_in),
      .o_full (head_full),
      .i_pop  (head_pop || (store_stop && !head_empty)),
      .o_data (head_out),
      .o_empty(head_empty),
      .o_count(head_count)
  );

  // Build the particle from its bin and offsets
  assign part_push = rsp_rec;
  always_comb begin
    part_in.index = flight2_r.list.index;
    part_in.x = {flight2_r.list.bx, i_ps_rsp.rec.xoff};
    part_in.y = {1'b0, flight2_r.list.by, i_ps_rsp.rec.yoff};
    part_in.amp = i_ps_rsp.rec.amp;
    part_in.sat = i_ps_rsp.rec.sat;
    part_in.fallback = i_ps_rsp.rec.fallback;
  end

  assign part_pop = !part_empty && (i_part_pop || store_stop);
  assign o_part_valid = !part_empty && !store_stop;

  apv_fifo #(
      .WIDTH($bits(particle_t)),
      .DEPTH(PART_DEPTH)
  ) u_parts (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (part_push),
      .i_data (part_in),
      .o_full (part_full),
      .i_pop  (part_pop),
      .o_data (o_part),
      .o_empty(part_empty),
      .o_count(part_count)
  );

  // Queue linked-bit writes, dropping those of frame k after the deadline
  assign set_pop = grant_set ? i_ps_req_ready : drop_set;

  apv_fifo #(
      .WIDTH($bits(set_req_t)),
      .DEPTH(SET_DEPTH)
  ) u_sets (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_set_valid),
      .i_data (i_set),
      .o_full (set_full),
      .i_pop  (set_pop),
      .o_data (set_out),
      .o_empty(set_empty),
      .o_count(set_count)
  );

  assign o_set_room = set_count <= SET_COUNT_W'(SET_DEPTH - 2);
  assign o_set_k_seq = set_k_seq_r;

  // Idle when nothing is in flight and every set has been written
  assign o_idle = (flight1_r.kind == REQ_NONE) && (flight2_r.kind == REQ_NONE) &&
      (chain_r == CHAIN_IDLE) && set_empty;
  assign o_busy = active_r || i_start || !part_empty;

`ifndef SYNTHESIS
  a_rsp_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flight2_r.kind != REQ_NONE |-> i_ps_rsp_valid)
  else $error("apv_tracks_walk store response missing");

  a_no_read_after_deadline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      store_stop |-> !(o_ps_req_valid && (o_ps_req.op != PS_SET || o_ps_req.slot == i_slot_k)))
  else $error("apv_tracks_walk store access after the deadline");

  a_no_set_after_reopen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_k1_reopened |-> !(o_ps_req_valid && (o_ps_req.slot == i_slot_k1)))
  else $error("apv_tracks_walk linked bit set in a reopened slot");

  a_head_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_push |-> !head_full)
  else $error("apv_tracks_walk head queue overflow");

  a_part_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) part_push && !store_stop |-> !part_full)
  else $error("apv_tracks_walk particle queue overflow");

  a_set_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_set_valid |-> !set_full)
  else $error("apv_tracks_walk set queue overflow");
`endif

endmodule
