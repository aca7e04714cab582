// Peak FIFO with two write lanes

module apv_fit_fifo
  import apv_pkg::*;
  import apv_ram_pkg::*;
#(
    parameter int unsigned DEPTH = PEAK_FIFO_DEPTH,
    parameter int unsigned PEAKS = PEAK_FIFO_PEAKS
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic        [1:0] i_entry_valid,
    input  fifo_entry_t [1:0] i_entry,
    output logic              o_head_valid,
    output fifo_entry_t       o_head,
    input  logic              i_head_pop,
    output logic        [1:0] o_peaks,
    output logic        [1:0] o_drops,
    output logic              o_frame_room
);

  localparam int unsigned BANK_DEPTH = DEPTH / 2;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam int unsigned ENTRY_W = $bits(fifo_entry_t);
  localparam int unsigned EOF_W = $bits(eof_info_t);
  localparam logic [BANK_ADDR_W-1:0] BANK_LAST = BANK_ADDR_W'(BANK_DEPTH - 1);
  localparam logic [DROP_W-1:0] DROP_MAX = '1;
  localparam int unsigned HEADS = 3;
  // Count the head queue one bit wider than needed to keep its bound check meaningful
  localparam int unsigned HEADS_W = $clog2(HEADS + 1) + 1;
  // A frame accepted at ingest leaves at most 20 markers still to come: start, end and run end
  // of up to six frames in ingest and detection, and two in the detection queue. Ingest takes a
  // new frame only while the fill is at most ROOM_LIMIT, so markers never find the FIFO full.
  localparam int unsigned FLIGHT_MARKERS = 20;
  localparam int unsigned ROOM_LIMIT = PEAKS + 8;

  // Pointers are a bank select and a bank address, so entry 2a+b sits in bank b at address a
  logic                                           wr_bank_r;
  logic        [BANK_ADDR_W-1:0]                  wr_addr_r;
  logic                                           rd_bank_r;
  logic        [BANK_ADDR_W-1:0]                  rd_addr_r;
  logic        [     FILL_W-1:0]                  fill_r;
  logic        [     FILL_W-1:0]                  fill_nxt;
  logic                                           frame_room_r;
  logic        [     FILL_W-1:0]                  stored_r;
  logic        [     DROP_W-1:0]                  frame_drops_r;
  logic        [            1:0]                  flight_r;
  logic        [            1:0]                  flight_bank_r;

  logic        [            1:0]                  is_peak;
  logic        [            1:0]                  push;
  logic        [            1:0]                  drop;
  logic        [     FILL_W-1:0]                  fill_lane1;
  fifo_entry_t [            1:0]                  entry_filled;
  logic        [     DROP_W-1:0]                  frame_drops_nxt;
  logic                                           first_valid;
  logic                                           second_valid;
  fifo_entry_t                                    first_entry;
  fifo_entry_t                                    second_entry;
  logic        [BANK_ADDR_W-1:0]                  wr_addr_inc;
  logic        [BANK_ADDR_W-1:0]                  rd_addr_inc;
  logic        [BANK_ADDR_W-1:0]                  second_addr;
  logic                                           read_en;

  logic        [            1:0]                  bank_we;
  logic        [            1:0][BANK_ADDR_W-1:0] bank_waddr;
  logic        [            1:0][    ENTRY_W-1:0] bank_wdata;
  logic        [            1:0]                  bank_re;
  logic        [            1:0][    ENTRY_W-1:0] bank_rdata;
  logic        [    HEADS_W-1:0]                  heads_count;
  logic                                           heads_full;
  logic                                           heads_empty;
  logic        [    ENTRY_W-1:0]                  heads_data;

  // Admit markers always and peaks below the threshold
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      is_peak[lane] = i_entry_valid[lane] && (i_entry[lane].kind == ENTRY_PEAK);
    end
    push[0] = i_rst_n && i_entry_valid[0] && (!is_peak[0] || (fill_r < FILL_W'(PEAKS)));
    fill_lane1 = fill_r + FILL_W'(push[0]);
    push[1] = i_rst_n && i_entry_valid[1] && (!is_peak[1] || (fill_lane1 < FILL_W'(PEAKS)));
    drop = is_peak & ~push;
  end

  // Count this frame's drops and write them into its EOF marker
  always_comb begin
    eof_info_t eof;
    frame_drops_nxt = frame_drops_r;
    entry_filled = i_entry;
    for (int lane = 0; lane < 2; lane++) begin
      eof = eof_info_t'(i_entry[lane].payload[EOF_W-1:0]);
      if (i_entry_valid[lane]) begin
        unique case (i_entry[lane].kind)
          ENTRY_SOF: frame_drops_nxt = '0;
          ENTRY_PEAK: begin
            if (drop[lane] && (frame_drops_nxt != DROP_MAX)) begin
              frame_drops_nxt = frame_drops_nxt + 1'b1;
            end
          end
          ENTRY_EOF: begin
            eof.fifo_drops = frame_drops_nxt;
            entry_filled[lane].payload[EOF_W-1:0] = eof;
          end
          default:   ;
        endcase
      end
    end
  end

  // Place the older entry at the write pointer and the younger one after it
  always_comb begin
    first_valid  = push[0] || push[1];
    second_valid = push[0] && push[1];
    first_entry  = push[0] ? entry_filled[0] : entry_filled[1];
    second_entry = entry_filled[1];
    wr_addr_inc  = (wr_addr_r == BANK_LAST) ? '0 : wr_addr_r + 1'b1;
    second_addr  = wr_bank_r ? wr_addr_inc : wr_addr_r;
    for (int bank = 0; bank < 2; bank++) begin
      if (wr_bank_r == 1'(bank)) begin
        bank_we[bank]    = first_valid;
        bank_waddr[bank] = wr_addr_r;
        bank_wdata[bank] = first_entry;
      end else begin
        bank_we[bank]    = second_valid;
        bank_waddr[bank] = second_addr;
        bank_wdata[bank] = second_entry;
      end
    end
  end

  // Read ahead while the head queue has room for every read in flight, counting the entry
  // popped now. Both RAM ports are gated by reset because the pointers hold random values
  // until the first reset edge.
  assign read_en = i_rst_n && (stored_r != '0) &&
      ((HEADS_W + 1)'(heads_count) + (HEADS_W + 1)'(flight_r[0]) + (HEADS_W + 1)'(flight_r[1])
      < (HEADS_W + 1)'(HEADS) + (HEADS_W + 1)'(i_head_pop));
  assign rd_addr_inc = (rd_addr_r == BANK_LAST) ? '0 : rd_addr_r + 1'b1;
  assign bank_re = read_en ? (rd_bank_r ? 2'b10 : 2'b01) : 2'b00;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    apv_ram_1r1w #(
        .DEPTH            (BANK_DEPTH),
        .WIDTH            (ENTRY_W),
        .REGISTERED_INPUTS(1'b1),
        .SHAPE            (RAM_SHAPE_REGFILE_128X64)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (bank_re[bank]),
        .i_raddr(rd_addr_r),
        .o_rdata(bank_rdata[bank]),
        .i_we   (bank_we[bank]),
        .i_waddr(bank_waddr[bank]),
        .i_wdata(bank_wdata[bank])
    );
  end

  // Take each read word into the head queue two cycles after its request
  apv_fifo #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (HEADS),
      .COUNT_W(HEADS_W)
  ) u_heads (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (flight_r[1]),
      .i_data (flight_bank_r[1] ? bank_rdata[1] : bank_rdata[0]),
      .o_full (heads_full),
      .i_pop  (i_head_pop),
      .o_data (heads_data),
      .o_empty(heads_empty),
      .o_count(heads_count)
  );

  // Advance pointers, fill levels and reads in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_bank_r     <= 1'b0;
      wr_addr_r     <= '0;
      rd_bank_r     <= 1'b0;
      rd_addr_r     <= '0;
      fill_r        <= '0;
      stored_r      <= '0;
      frame_drops_r <= '0;
      flight_r      <= '0;
    end else begin
      if (second_valid) begin
        wr_addr_r <= wr_addr_inc;
      end else if (first_valid) begin
        wr_bank_r <= !wr_bank_r;
        if (wr_bank_r) begin
          wr_addr_r <= wr_addr_inc;
        end
      end
      if (read_en) begin
        rd_bank_r <= !rd_bank_r;
        if (rd_bank_r) begin
          rd_addr_r <= rd_addr_inc;
        end
      end
      fill_r        <= fill_nxt;
      stored_r      <= stored_r + FILL_W'(push[0]) + FILL_W'(push[1]) - FILL_W'(read_en);
      frame_drops_r <= frame_drops_nxt;
      flight_r      <= {flight_r[0], read_en};
    end
  end

  always_ff @(posedge i_clk) begin
    flight_bank_r <= {flight_bank_r[0], rd_bank_r};
  end

  // Tell ingest whether a new frame's markers still fit
  assign fill_nxt = fill_r + FILL_W'(push[0]) + FILL_W'(push[1]) - FILL_W'(i_head_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_room_r <= 1'b1;
    end else begin
      frame_room_r <= (fill_nxt <= FILL_W'(ROOM_LIMIT));
    end
  end

  assign o_frame_room = frame_room_r;

  assign o_head_valid = !heads_empty;
  assign o_head       = fifo_entry_t'(heads_data);
  assign o_peaks      = 2'(is_peak[0]) + 2'(is_peak[1]);
  assign o_drops      = 2'(drop[0]) + 2'(drop[1]);

  if (ROOM_LIMIT + FLIGHT_MARKERS >= DEPTH) begin : g_bad_depth
    $error("apv_fit_fifo leaves too little room for the markers of frames in flight");
  end

`ifndef SYNTHESIS
  a_fill_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= FILL_W'(DEPTH))
  else $error("apv_fit_fifo fill above depth");

  a_marker_lane0_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_entry_valid[0] && !is_peak[0] |-> fill_r < FILL_W'(DEPTH))
  else $error("apv_fit_fifo marker on lane 0 found the FIFO full");

  a_marker_lane1_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_entry_valid[1] && !is_peak[1] |-> fill_lane1 < FILL_W'(DEPTH))
  else $error("apv_fit_fifo marker on lane 1 found the FIFO full");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_pop |-> o_head_valid)
  else $error("apv_fit_fifo pop without a head entry");

  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_head_valid && !i_head_pop |=> o_head_valid && $stable(
      o_head
  ))
  else $error("apv_fit_fifo head changed before it was popped");

  a_heads_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_r[1] |-> !heads_full)
  else $error("apv_fit_fifo read word found the head queue full");

  a_room_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fill_r <= FILL_W'(ROOM_LIMIT + FLIGHT_MARKERS))
  else $error("apv_fit_fifo markers beyond the room kept for frames in flight");

  a_stored_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stored_r <= fill_r)
  else $error("apv_fit_fifo more entries stored than admitted");
`endif

endmodule
