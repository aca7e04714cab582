// Frame walker and store port

module apv_tracks_walk
  import apv_pkg::*;
  import apv_tracks_pkg::*;
#(
    parameter int unsigned CHAINS      = 4,
    parameter int unsigned CHAIN_PARTS = 2,
    parameter int unsigned HEAD_DEPTH  = 4
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_start,
    input  logic              i_stop,
    output logic              o_busy,
    input  logic [SLOT_W-1:0] i_slot,
    input  logic [ DIM_W-1:0] i_width,
    input  logic [ DIM_W-1:0] i_height,

    // Particle store
    output logic    o_ps_req_valid,
    input  logic    i_ps_req_ready,
    output ps_req_t o_ps_req,
    input  logic    i_ps_rsp_valid,
    input  ps_rsp_t i_ps_rsp,

    // Particles in walk order
    output logic      o_part_valid,
    input  logic      i_part_pop,
    output particle_t o_part
);

  localparam int unsigned CHAIN_W = $clog2(CHAINS);
  localparam int unsigned FLIGHTS = HEAD_DEPTH + CHAINS;
  localparam int unsigned HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);
  localparam int unsigned PART_COUNT_W = $clog2(CHAIN_PARTS + 1);
  localparam int unsigned FLIGHT_COUNT_W = $clog2(FLIGHTS + 1);

  typedef struct packed {
    logic [BINX_W-1:0] bx;
    logic [BINY_W-1:0] by;
    logic [PART_W-1:0] index;
  } list_t;

  // A chain walks one bin's list, and chains hand their particles on in bin order
  typedef enum logic [1:0] {
    CHAIN_FREE  = 2'd0,
    CHAIN_ISSUE = 2'd1,
    CHAIN_WAIT  = 2'd2,
    CHAIN_DONE  = 2'd3
  } chain_e;

  typedef struct packed {
    logic               rec;
    logic [CHAIN_W-1:0] chain;
    list_t              list;
  } flight_t;

  logic                           active_r;
  logic                           active_nxt;
  logic                           stopped_r;
  logic      [        BINX_W-1:0] bin_x_r;
  logic      [        BINX_W-1:0] bin_x_nxt;
  logic      [          BINY_W:0] bin_y_r;
  logic      [          BINY_W:0] bin_y_nxt;
  logic      [        BINX_W-1:0] bins_across;
  logic      [          BINY_W:0] bins_down;
  chain_e    [        CHAINS-1:0] chain_r;
  chain_e    [        CHAINS-1:0] chain_nxt;
  list_t     [        CHAINS-1:0] chain_list_r;
  list_t     [        CHAINS-1:0] chain_list_nxt;
  logic      [       CHAIN_W-1:0] oldest_r;
  logic      [       CHAIN_W-1:0] oldest_nxt;
  logic      [       CHAIN_W-1:0] newest_r;
  logic      [       CHAIN_W-1:0] newest_nxt;
  logic      [         CHAIN_W:0] used_r;
  logic      [         CHAIN_W:0] used_nxt;
  logic      [  HEAD_COUNT_W-1:0] heads_out_r;
  logic                           req_valid_r;
  ps_req_t                        req_r;
  ps_req_t                        req_nxt;

  logic                           stopping;
  logic                           bins_left;
  logic                           head_credit;
  logic                           flight_room;
  logic                           rsp_live;
  logic                           rsp_head;
  logic                           rsp_rec;
  logic                           list_continues;
  logic      [        CHAINS-1:0] part_credit;
  logic      [        CHAINS-1:0] want_rec;
  logic                           grant_rec;
  logic      [       CHAIN_W-1:0] grant_chain;
  logic                           grant_head;
  logic                           room;
  logic                           load;
  logic                           open_chain;
  logic                           retire;

  flight_t                        flight_in;
  flight_t                        flight_out;
  logic                           flight_full;
  logic                           flight_empty;
  logic      [FLIGHT_COUNT_W-1:0] flight_count;

  logic                           head_push;
  list_t                          head_in;
  list_t                          head_out;
  logic                           head_full;
  logic                           head_empty;
  logic      [  HEAD_COUNT_W-1:0] head_count;

  particle_t                      part_in;
  logic      [        CHAINS-1:0] part_push;
  logic      [        CHAINS-1:0] part_pop;
  logic      [        CHAINS-1:0] part_full;
  logic      [        CHAINS-1:0] part_empty;
  logic      [  PART_COUNT_W-1:0] part_count     [CHAINS];
  particle_t                      part_out       [CHAINS];

  // Stop for good once the walked slot is reopened, and drop the answers still in flight. A
  // request already in the output register is still offered, because the store answers a read of
  // a reopened slot blank, and that answer is dropped like any other after the stop.
  assign stopping = stopped_r || i_stop;
  assign bins_across = BINX_W'((i_width + 11'd15) >> 4);
  assign bins_down = (BINY_W + 1)'((i_height + 11'd15) >> 4);
  assign bins_left = active_r && (bin_y_r < bins_down);

  assign head_credit = (32'(head_count) + 32'(heads_out_r)) < HEAD_DEPTH;
  assign flight_room = 32'(flight_count) < FLIGHTS;

  // Route each answer by the request it belongs to
  assign rsp_live = i_ps_rsp_valid && !stopping;
  assign rsp_head = rsp_live && !flight_out.rec;
  assign rsp_rec = rsp_live && flight_out.rec;
  assign list_continues = rsp_rec && (i_ps_rsp.rec.next < flight_out.list.index);

  // Load the request register when it is empty or its request leaves
  assign room = !req_valid_r || i_ps_req_ready;

  // Read for the oldest chain that has a record to read and room for it
  always_comb begin
    grant_rec   = 1'b0;
    grant_chain = oldest_r;
    for (int i = 0; i < CHAINS; i++) begin
      part_credit[i] = (32'(part_count[i]) + 32'(chain_r[i] == CHAIN_WAIT)) < CHAIN_PARTS;
      want_rec[i] = (chain_r[i] == CHAIN_ISSUE) && part_credit[i];
    end
    for (int i = CHAINS - 1; i >= 0; i--) begin
      if (want_rec[CHAIN_W'(oldest_r+CHAIN_W'(i))] && flight_room && room && !stopping) begin
        grant_rec   = 1'b1;
        grant_chain = CHAIN_W'(oldest_r + CHAIN_W'(i));
      end
    end
  end

  // Bin heads take the port when no record read wants it
  assign grant_head = bins_left && head_credit && flight_room && room && !grant_rec && !stopping;
  assign load = grant_rec || grant_head;

  always_comb begin
    req_nxt.op   = PS_HEAD;
    req_nxt.slot = i_slot;
    req_nxt.addr = {bin_y_r[BINY_W-1:0], bin_x_r};
    if (grant_rec) begin
      req_nxt.op   = PS_REC;
      req_nxt.addr = chain_list_r[grant_chain].index;
    end
  end

  // Offer the store request from flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else if (load) begin
      req_valid_r <= 1'b1;
    end else if (i_ps_req_ready) begin
      req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      req_r <= req_nxt;
    end
  end

  assign o_ps_req_valid = req_valid_r;
  assign o_ps_req = req_r;

  // Note what each read returns as it is loaded
  always_comb begin
    flight_in.rec   = grant_rec;
    flight_in.chain = grant_chain;
    flight_in.list  = chain_list_r[grant_chain];
    if (!grant_rec) begin
      flight_in.list.bx = bin_x_r;
      flight_in.list.by = bin_y_r[BINY_W-1:0];
      flight_in.list.index = '0;
    end
  end

  apv_fifo #(
      .WIDTH($bits(flight_t)),
      .DEPTH(FLIGHTS)
  ) u_flights (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (load),
      .i_data (flight_in),
      .o_full (flight_full),
      .i_pop  (i_ps_rsp_valid),
      .o_data (flight_out),
      .o_empty(flight_empty),
      .o_count(flight_count)
  );

  // Open a chain for the next non-empty bin, and retire the oldest once it has handed on its list
  assign open_chain = !head_empty && (32'(used_r) < CHAINS) && !stopping;
  assign retire = (used_r != '0) && (chain_r[oldest_r] == CHAIN_DONE) && part_empty[oldest_r];

  always_comb begin
    chain_nxt = chain_r;
    chain_list_nxt = chain_list_r;
    oldest_nxt = oldest_r;
    newest_nxt = newest_r;
    used_nxt = used_r;

    if (grant_rec) begin
      chain_nxt[grant_chain] = CHAIN_WAIT;
    end
    if (rsp_rec) begin
      if (list_continues) begin
        chain_nxt[flight_out.chain] = CHAIN_ISSUE;
        chain_list_nxt[flight_out.chain].index = i_ps_rsp.rec.next;
      end else begin
        chain_nxt[flight_out.chain] = CHAIN_DONE;
      end
    end
    if (open_chain) begin
      chain_nxt[newest_r] = CHAIN_ISSUE;
      chain_list_nxt[newest_r] = head_out;
      newest_nxt = newest_r + 1'b1;
    end
    if (retire) begin
      chain_nxt[oldest_r] = CHAIN_FREE;
      oldest_nxt = oldest_r + 1'b1;
    end
    used_nxt = used_r + (CHAIN_W + 1)'(open_chain) - (CHAIN_W + 1)'(retire);
    if (stopping || i_start) begin
      chain_nxt  = '{default: CHAIN_FREE};
      oldest_nxt = '0;
      newest_nxt = '0;
      used_nxt   = '0;
    end
  end

  // Step over the bins in walk order
  always_comb begin
    active_nxt = active_r;
    bin_x_nxt  = bin_x_r;
    bin_y_nxt  = bin_y_r;
    if (i_start) begin
      active_nxt = 1'b1;
      bin_x_nxt  = '0;
      bin_y_nxt  = '0;
    end else if (grant_head) begin
      if (bin_x_r == bins_across - 1'b1) begin
        bin_x_nxt = '0;
        bin_y_nxt = bin_y_r + 1'b1;
      end else begin
        bin_x_nxt = bin_x_r + 1'b1;
      end
    end
    if (active_r && (stopping || (!bins_left && (used_r == '0) && head_empty && flight_empty))) begin
      active_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      stopped_r <= 1'b0;
      bin_x_r <= '0;
      bin_y_r <= '0;
      chain_r <= '{default: CHAIN_FREE};
      oldest_r <= '0;
      newest_r <= '0;
      used_r <= '0;
      heads_out_r <= '0;
    end else begin
      active_r <= active_nxt;
      bin_x_r  <= bin_x_nxt;
      bin_y_r  <= bin_y_nxt;
      chain_r  <= chain_nxt;
      oldest_r <= oldest_nxt;
      newest_r <= newest_nxt;
      used_r   <= used_nxt;
      if (i_start) begin
        stopped_r <= 1'b0;
      end else if (i_stop) begin
        stopped_r <= 1'b1;
      end
      heads_out_r <= heads_out_r + HEAD_COUNT_W'(grant_head) -
          HEAD_COUNT_W'(i_ps_rsp_valid && !flight_out.rec);
    end
  end

  always_ff @(posedge i_clk) begin
    chain_list_r <= chain_list_nxt;
  end

  // Queue the non-empty bin heads
  assign head_push = rsp_head && i_ps_rsp.head.nonempty;
  assign head_in   = '{bx: flight_out.list.bx, by: flight_out.list.by, index: i_ps_rsp.head.index};

  apv_fifo #(
      .WIDTH($bits(list_t)),
      .DEPTH(HEAD_DEPTH)
  ) u_heads (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (head_push),
      .i_data (head_in),
      .o_full (head_full),
      .i_pop  (open_chain || (stopping && !head_empty)),
      .o_data (head_out),
      .o_empty(head_empty),
      .o_count(head_count)
  );

  // Build the particle from its bin and offsets
  always_comb begin
    part_in.index = flight_out.list.index;
    part_in.x = {flight_out.list.bx, i_ps_rsp.rec.xoff};
    part_in.y = {1'b0, flight_out.list.by, i_ps_rsp.rec.yoff};
    part_in.amp = i_ps_rsp.rec.amp;
    part_in.sat = i_ps_rsp.rec.sat;
    part_in.fallback = i_ps_rsp.rec.fallback;
  end

  // Each chain queues its own particles, and the oldest chain hands them on
  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_chain
    assign part_push[chain] = rsp_rec && (flight_out.chain == CHAIN_W'(chain));
    assign part_pop[chain] = !part_empty[chain] &&
        (stopping || (i_part_pop && (oldest_r == CHAIN_W'(chain))));

    apv_fifo #(
        .WIDTH($bits(particle_t)),
        .DEPTH(CHAIN_PARTS)
    ) u_parts (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (part_push[chain]),
        .i_data (part_in),
        .o_full (part_full[chain]),
        .i_pop  (part_pop[chain]),
        .o_data (part_out[chain]),
        .o_empty(part_empty[chain]),
        .o_count(part_count[chain])
    );
  end

  // Hand on particles until the stop is registered. A particle queued before the reopen came from
  // a read of the closed slot, so taking one more in the cycle of the reopen is safe.
  assign o_part_valid = !part_empty[oldest_r] && !stopped_r;
  assign o_part = part_out[oldest_r];
  assign o_busy = active_r || i_start || !flight_empty || !(&part_empty);

`ifndef SYNTHESIS
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ps_rsp_valid |-> !flight_empty)
  else $error("apv_tracks_walk store answer without a read");

  a_flight_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> !flight_full || i_ps_rsp_valid)
  else $error("apv_tracks_walk too many reads in flight");

  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ps_req_valid && !i_ps_req_ready |=> o_ps_req_valid && $stable(
      o_ps_req
  ))
  else $error("apv_tracks_walk store request withdrawn or changed before it was taken");

  a_req_noted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ps_req_valid |-> !flight_empty)
  else $error("apv_tracks_walk store request without a flight entry");

  a_head_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_push |-> !head_full)
  else $error("apv_tracks_walk head queue overflow");

  a_part_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (part_push & part_full) == '0)
  else $error("apv_tracks_walk particle queue overflow");

  a_answer_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_rec |-> chain_r[flight_out.chain] == CHAIN_WAIT)
  else $error("apv_tracks_walk record answer for a chain that does not wait");

  a_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_part_valid |-> chain_r[oldest_r] != CHAIN_FREE)
  else $error("apv_tracks_walk particle from a free chain");

  a_part_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_part_valid && !i_part_pop |=> stopped_r || (o_part_valid && $stable(
      o_part
  )))
  else $error("apv_tracks_walk particle withdrawn or changed before it was taken");

  a_no_read_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> !stopping)
  else $error("apv_tracks_walk store read loaded after the slot was reopened");

  a_cut_answer_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ps_rsp_valid && stopping |-> !head_push && (part_push == '0))
  else $error("apv_tracks_walk answer used after the slot was reopened");
`endif

endmodule
