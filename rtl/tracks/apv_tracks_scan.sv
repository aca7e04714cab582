// Track table scan in slot order

module apv_tracks_scan
  import apv_pkg::*;
  import apv_tracks_pkg::*;
#(
    parameter int unsigned DEPTH = SCAN_DEPTH
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_start,
    input  logic               i_need_state,
    input  logic               i_match_kind,
    input  logic               i_one_point,
    input  logic               i_stop,
    input  logic [COUNT_W-1:0] i_limit,
    output logic               o_busy,

    // Track table read, granted whenever the owner leaves the port free
    input  logic               i_port_free,
    output logic               o_tab_valid,
    output logic   [TRK_W-1:0] o_tab_slot,
    input  track_t             i_tab_rdata,

    // Round state look-up, only for live tracks of the wanted kind
    output logic        o_lookup_valid,
    input  logic        i_lookup_ready,
    output lookup_req_t o_lookup,
    input  logic        i_lookup_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // The claim entry half serves the walk
    input  lookup_rsp_t i_lookup_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Tracks in slot order
    output logic       o_valid,
    input  logic       i_pop,
    output scan_item_t o_item
);

  localparam int unsigned COUNT_FW = $clog2(DEPTH + 1);

  typedef struct packed {
    logic             need;
    logic [TRK_W-1:0] slot;
    track_t           entry;
  } read_t;

  logic                             active_r;
  logic                             active_nxt;
  logic                             state_r;
  logic                             match_r;
  logic                             kind_r;
  logic         [      COUNT_W-1:0] index_r;
  logic         [      COUNT_W-1:0] index_nxt;
  logic         [      COUNT_W-1:0] limit_r;
  logic         [     COUNT_FW-1:0] owed_r;
  logic         [     COUNT_FW-1:0] owed_nxt;
  logic         [TABLE_LATENCY-1:0] flight_r;
  logic         [        TRK_W-1:0] flight_slot_r[TABLE_LATENCY];

  logic                             left;
  logic                             issue;
  logic                             need;
  logic                             entry_push;
  read_t                            entry_in;
  read_t                            entry_out;
  logic                             entry_empty;
  logic                             entry_full;
  logic                             ask_empty;
  logic                             ask_full;
  logic         [        TRK_W-1:0] ask_slot;
  logic                             ask_fire;
  /* verilator lint_off UNUSEDSIGNAL */  // Credits bound the queues, not their counts
  logic         [     COUNT_FW-1:0] entry_count;
  logic         [     COUNT_FW-1:0] ask_count;
  logic         [     COUNT_FW-1:0] state_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             state_push;
  logic                             state_empty;
  logic                             state_full;
  round_state_t                     state_out;
  logic                             pop;

  // Read while slots are left and every answer has room to land
  assign left = active_r && (index_r < limit_r) && !i_stop;
  assign issue = left && (32'(owed_r) < DEPTH) && i_port_free;
  assign o_tab_valid = issue;
  assign o_tab_slot = TRK_W'(index_r);

  // Carry the slot until its table word returns
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r <= {flight_r[TABLE_LATENCY-2:0], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    flight_slot_r[0] <= TRK_W'(index_r);
    for (int i = 1; i < TABLE_LATENCY; i++) begin
      flight_slot_r[i] <= flight_slot_r[i-1];
    end
  end

  // Decide from the word whether the track needs its round state
  assign need = state_r && i_tab_rdata.valid && (!match_r || (i_tab_rdata.one_point == kind_r));
  assign entry_push = flight_r[TABLE_LATENCY-1];
  assign entry_in = '{need: need, slot: flight_slot_r[TABLE_LATENCY-1], entry: i_tab_rdata};

  apv_fifo #(
      .WIDTH($bits(read_t)),
      .DEPTH(DEPTH)
  ) u_entries (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (entry_push),
      .i_data (entry_in),
      .o_full (entry_full),
      .i_pop  (pop),
      .o_data (entry_out),
      .o_empty(entry_empty),
      .o_count(entry_count)
  );

  // Ask for round states in slot order
  apv_fifo #(
      .WIDTH(TRK_W),
      .DEPTH(DEPTH)
  ) u_asks (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (entry_push && need),
      .i_data (entry_in.slot),
      .o_full (ask_full),
      .i_pop  (ask_fire),
      .o_data (ask_slot),
      .o_empty(ask_empty),
      .o_count(ask_count)
  );

  assign o_lookup_valid = !ask_empty;
  assign o_lookup.kind = LOOKUP_STATE;
  assign o_lookup.index = PART_W'(ask_slot);
  assign ask_fire = !ask_empty && i_lookup_ready;

  // Round states return in order, with their own latency
  assign state_push = i_lookup_rsp_valid && active_r;

  apv_fifo #(
      .WIDTH($bits(round_state_t)),
      .DEPTH(DEPTH)
  ) u_states (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (state_push),
      .i_data (i_lookup_rsp.state),
      .o_full (state_full),
      .i_pop  (pop && entry_out.need),
      .o_data (state_out),
      .o_empty(state_empty),
      .o_count(state_count)
  );

  assign o_valid = !entry_empty && (!entry_out.need || !state_empty);
  assign pop = o_valid && i_pop;
  assign o_item = '{
          slot: entry_out.slot,
          entry: entry_out.entry,
          state: entry_out.need ? state_out : '0
      };

  // Count reads not yet popped, and step the slot
  always_comb begin
    active_nxt = active_r;
    index_nxt  = index_r;
    owed_nxt   = owed_r + COUNT_FW'(issue) - COUNT_FW'(pop);
    if (i_start) begin
      active_nxt = 1'b1;
      index_nxt  = '0;
    end else begin
      if (issue) begin
        index_nxt = index_r + 1'b1;
      end
      if (active_r && !left && (owed_nxt == '0)) begin
        active_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      state_r  <= 1'b0;
      match_r  <= 1'b0;
      kind_r   <= 1'b0;
      index_r  <= '0;
      limit_r  <= '0;
      owed_r   <= '0;
    end else begin
      active_r <= active_nxt;
      index_r  <= index_nxt;
      owed_r   <= owed_nxt;
      if (i_start) begin
        state_r <= i_need_state;
        match_r <= i_match_kind;
        kind_r  <= i_one_point;
        limit_r <= i_limit;
      end
    end
  end

  assign o_busy = active_r;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> owed_r == '0)
  else $error("apv_tracks_scan started with reads outstanding");

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!entry_push || !entry_full) && (!(entry_push && need) || !ask_full) &&
      (!state_push || !state_full))
  else $error("apv_tracks_scan queue overflow");

  a_state_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_rsp_valid |-> state_r)
  else $error("apv_tracks_scan round state without a look-up");

  a_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(owed_r) <= DEPTH)
  else $error("apv_tracks_scan more reads outstanding than room");
`endif

endmodule
