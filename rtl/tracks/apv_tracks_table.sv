// Track table and free list

module apv_tracks_table
  import apv_pkg::*;
  import apv_tracks_pkg::*;
#(
    parameter int unsigned MAX_TRACKS = 8192
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_req_valid,
    input  table_req_t               i_req,
    output track_t                   o_rdata,
    output logic                     o_alloc_ok,
    output logic       [  TRK_W-1:0] o_alloc_slot,
    output logic       [  GEN_W-1:0] o_alloc_gen,
    output logic                     o_full,
    output logic       [COUNT_W-1:0] o_hwm,
    output logic       [COUNT_W-1:0] o_live
);

  localparam int unsigned ADDR_W = $clog2(MAX_TRACKS);

  logic                       ram_en;
  logic                       ram_we;
  logic   [       ADDR_W-1:0] ram_addr;
  track_t                     ram_wdata;
  logic   [   TRACK_BITS-1:0] ram_rdata;

  logic   [      COUNT_W-1:0] hwm_r;
  logic   [      COUNT_W-1:0] hwm_nxt;
  logic   [      COUNT_W-1:0] free_count_r;
  logic   [      COUNT_W-1:0] free_count_nxt;
  logic   [        TRK_W-1:0] head_r;
  logic   [        TRK_W-1:0] head_nxt;
  logic   [        TRK_W-1:0] head_next_r;
  logic   [        TRK_W-1:0] head_next_nxt;
  logic   [        GEN_W-1:0] head_gen_r;
  logic   [        GEN_W-1:0] head_gen_nxt;
  logic                       head_known_r;
  logic                       head_known_nxt;
  logic   [TABLE_LATENCY-1:0] refresh_r;
  logic                       refresh_issue;
  logic                       refresh_back;
  logic                       from_list;
  logic                       do_alloc;
  logic                       do_free;
  track_t                     free_entry;
  track_t                     alloc_entry;
  /* verilator lint_off UNUSEDSIGNAL */  // A free entry holds only its next slot and generation
  track_t                     refreshed;
  /* verilator lint_on UNUSEDSIGNAL */

  // Allocate from the free list first, then above the high-water mark
  assign from_list = free_count_r != '0;
  assign o_alloc_ok = from_list ? head_known_r : (hwm_r < COUNT_W'(MAX_TRACKS));
  assign o_alloc_slot = from_list ? head_r : TRK_W'(hwm_r);
  assign o_alloc_gen = from_list ? head_gen_r + 1'b1 : '0;
  assign o_full = !from_list && (hwm_r == COUNT_W'(MAX_TRACKS));
  assign o_hwm = hwm_r;
  assign o_live = hwm_r - free_count_r;
  assign o_rdata = track_t'(ram_rdata);

  assign do_alloc = i_req_valid && (i_req.op == TABLE_ALLOC);
  assign do_free = i_req_valid && (i_req.op == TABLE_FREE);

  // Thread a freed slot onto the list through its own entry
  always_comb begin
    free_entry = '0;
    free_entry.px = POS_W'(head_r);
    free_entry.gen = i_req.entry.gen;
    free_entry.valid = 1'b0;
    alloc_entry = i_req.entry;
    alloc_entry.gen = o_alloc_gen;
  end

  // Read the new list head when nobody else needs the port
  assign refresh_issue = !i_req_valid && from_list && !head_known_r && (refresh_r == '0);

  // Select the RAM access
  always_comb begin
    ram_en = i_req_valid || refresh_issue;
    ram_we = i_req_valid && (i_req.op != TABLE_READ);
    ram_addr = ADDR_W'(i_req.slot);
    ram_wdata = i_req.entry;
    if (do_alloc) begin
      ram_addr  = ADDR_W'(o_alloc_slot);
      ram_wdata = alloc_entry;
    end else if (do_free) begin
      ram_wdata = free_entry;
    end else if (!i_req_valid) begin
      ram_addr = ADDR_W'(head_r);
    end
  end

  apv_ram_sp #(
      .DEPTH            (MAX_TRACKS),
      .WIDTH            (TRACK_BITS),
      .REGISTERED_INPUTS(1'b1)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // A free or an allocation moves the head, so a refresh still in flight is dropped
  assign refresh_back = refresh_r[TABLE_LATENCY-1];
  assign refreshed = track_t'(ram_rdata);

  always_comb begin
    hwm_nxt = hwm_r;
    free_count_nxt = free_count_r;
    head_nxt = head_r;
    head_next_nxt = head_next_r;
    head_gen_nxt = head_gen_r;
    head_known_nxt = head_known_r;

    if (refresh_back) begin
      head_next_nxt  = refreshed.px[TRK_W-1:0];
      head_gen_nxt   = refreshed.gen;
      head_known_nxt = 1'b1;
    end

    if (do_free) begin
      head_nxt = i_req.slot;
      head_next_nxt = head_r;
      head_gen_nxt = i_req.entry.gen;
      head_known_nxt = 1'b1;
      free_count_nxt = free_count_r + 1'b1;
    end else if (do_alloc && from_list) begin
      head_nxt = head_next_r;
      head_known_nxt = 1'b0;
      free_count_nxt = free_count_r - 1'b1;
    end else if (do_alloc) begin
      hwm_nxt = hwm_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hwm_r <= '0;
      free_count_r <= '0;
      head_r <= '0;
      head_next_r <= '0;
      head_gen_r <= '0;
      head_known_r <= 1'b0;
      refresh_r <= '0;
    end else begin
      hwm_r <= hwm_nxt;
      free_count_r <= free_count_nxt;
      head_r <= head_nxt;
      head_next_r <= head_next_nxt;
      head_gen_r <= head_gen_nxt;
      head_known_r <= head_known_nxt;
      if (do_free || do_alloc) begin
        refresh_r <= '0;
      end else begin
        refresh_r <= {refresh_r[TABLE_LATENCY-2:0], refresh_issue};
      end
    end
  end

`ifndef SYNTHESIS
  logic [MAX_TRACKS-1:0] live_shadow_r;

  // Mirror which slots hold a live track
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_shadow_r <= '0;
    end else begin
      if (do_alloc) begin
        live_shadow_r[ADDR_W'(o_alloc_slot)] <= 1'b1;
      end
      if (do_free) begin
        live_shadow_r[ADDR_W'(i_req.slot)] <= 1'b0;
      end
    end
  end

  a_alloc_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) do_alloc |-> o_alloc_ok)
  else $error("apv_tracks_table allocation without a slot");

  a_alloc_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      do_alloc |-> !live_shadow_r[ADDR_W'(o_alloc_slot)])
  else $error("apv_tracks_table slot allocated twice");

  a_free_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      do_free |-> live_shadow_r[ADDR_W'(i_req.slot)])
  else $error("apv_tracks_table freeing a slot that is not live");

  a_write_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid && (i_req.op == TABLE_WRITE) |-> live_shadow_r[ADDR_W'(i_req.slot)])
  else $error("apv_tracks_table writing a slot that is not live");

  a_below_hwm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid && (i_req.op != TABLE_ALLOC) |-> COUNT_W'(i_req.slot) < hwm_r)
  else $error("apv_tracks_table access above the high-water mark");

  a_hwm_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hwm_r <= COUNT_W'(MAX_TRACKS))
  else $error("apv_tracks_table high-water mark past MAX_TRACKS");

  a_free_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_count_r <= hwm_r)
  else $error("apv_tracks_table free count above the high-water mark");

  a_refresh_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      refresh_back |-> !refreshed.valid && (32'(refreshed.px) < MAX_TRACKS))
  else $error("apv_tracks_table free list entry is not free");
`endif

endmodule
