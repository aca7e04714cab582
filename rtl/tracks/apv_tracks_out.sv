// Track record output FIFO

module apv_tracks_out
  import apv_pkg::*;
  import apv_tracks_pkg::*;
#(
    parameter int unsigned RECORDS = OUT_RECORDS,
    parameter int unsigned MARGIN  = OUT_MARGIN,
    parameter int unsigned HEAD    = OUT_HEAD,
    parameter int unsigned DEPTH   = OUT_RAM_DEPTH
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_push,
    input  rec_t        i_record,
    output logic        o_room,
    output logic        o_rec_tvalid,
    input  logic        i_rec_tready,
    output logic [63:0] o_rec_tdata,
    output logic        o_rec_tlast
);

  localparam int unsigned COUNT_FW = $clog2(RECORDS + 1);
  localparam int unsigned HEAD_COUNT_W = $clog2(HEAD + 1);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned READ_LATENCY = 2;

  if (RECORDS > DEPTH) begin : g_bad_depth
    $error("apv_tracks_out RAM shallower than the FIFO");
  end

  logic [    COUNT_FW-1:0] count_r;
  logic [    COUNT_FW-1:0] stored_r;
  logic [       PTR_W-1:0] write_ptr_r;
  logic [       PTR_W-1:0] read_ptr_r;
  logic [READ_LATENCY-1:0] flight_r;
  logic [             1:0] flight_count;

  logic                    direct;
  logic                    ram_write;
  logic                    ram_read;
  rec_t                    ram_rdata;

  logic                    head_push;
  rec_t                    head_in;
  logic                    head_full;
  logic                    head_empty;
  logic                    head_pop;
  rec_t                    head_out;
  logic [HEAD_COUNT_W-1:0] head_count;

  logic                    half_r;
  logic                    load;
  logic                    beat_valid_r;
  logic [            63:0] beat_data_r;
  logic                    beat_last_r;

  // Records go straight to the head while the RAM holds none and has no read in flight, so that
  // the head shows every record in the same cycle as a flop FIFO would
  assign direct = i_push && (stored_r == '0) && (flight_r == '0) && !head_full;

  // Read ahead while the head has room for every answer in flight. Both RAM ports are gated by
  // reset because the pointers hold random values until the first reset edge.
  assign flight_count = 2'(flight_r[0]) + 2'(flight_r[1]);
  assign ram_read = i_rst_n && (stored_r != '0) && ((32'(head_count) + 32'(flight_count)) < HEAD);
  assign ram_write = i_rst_n && i_push && !direct;

  // Keep the records in two 64x64 register files. The wrapper keeps an array of 4,096 bits or
  // fewer in flops, so the RAM is twice as deep as the FIFO needs.
  apv_ram_1r1w #(
      .DEPTH            (DEPTH),
      .WIDTH            (REC_W),
      .REGISTERED_INPUTS(1'b1)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (ram_read),
      .i_raddr(read_ptr_r),
      .o_rdata(ram_rdata),
      .i_we   (ram_write),
      .i_waddr(write_ptr_r),
      .i_wdata(i_record)
  );

  // Advance the pointers and counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      stored_r <= '0;
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      flight_r <= '0;
    end else begin
      count_r  <= count_r + COUNT_FW'(i_push) - COUNT_FW'(head_pop);
      stored_r <= stored_r + COUNT_FW'(ram_write) - COUNT_FW'(ram_read);
      flight_r <= {flight_r[READ_LATENCY-2:0], ram_read};
      if (ram_write) begin
        write_ptr_r <= write_ptr_r + 1'b1;
      end
      if (ram_read) begin
        read_ptr_r <= read_ptr_r + 1'b1;
      end
    end
  end

  // Hold the next records in flops
  assign head_push = direct || flight_r[READ_LATENCY-1];
  assign head_in   = direct ? i_record : ram_rdata;

  apv_fifo #(
      .WIDTH(REC_W),
      .DEPTH(HEAD)
  ) u_head (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (head_push),
      .i_data (head_in),
      .o_full (head_full),
      .i_pop  (head_pop),
      .o_data (head_out),
      .o_empty(head_empty),
      .o_count(head_count)
  );

  // Refill the beat register whenever it is empty or its beat leaves
  assign load = !head_empty && (!beat_valid_r || i_rec_tready);
  assign head_pop = load && half_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      half_r <= 1'b0;
    end else begin
      if (load) begin
        beat_valid_r <= 1'b1;
        half_r <= !half_r;
      end else if (i_rec_tready) begin
        beat_valid_r <= 1'b0;
      end
    end
  end

  // Take the upper half of the head record first
  always_ff @(posedge i_clk) begin
    if (load) begin
      beat_data_r <= half_r ? head_out[63:0] : head_out[127:64];
      beat_last_r <= half_r;
    end
  end

  assign o_rec_tvalid = beat_valid_r;
  assign o_rec_tdata = beat_data_r;
  assign o_rec_tlast = beat_last_r;

  // The beat register holds part of a record that has left the count, so the margin still holds
  assign o_room = count_r <= COUNT_FW'(RECORDS - MARGIN);

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> count_r < COUNT_FW'(RECORDS))
  else $error("apv_tracks_out push while full");

  a_head_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_push |-> !head_full)
  else $error("apv_tracks_out head overflow");

  // A record still in the RAM when the beat register could take it would delay the stream
  a_head_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!beat_valid_r || i_rec_tready) && (count_r != '0) |-> !head_empty)
  else $error("apv_tracks_out record not in the head when the stream could take it");

  a_stream_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_tvalid && !i_rec_tready |=> o_rec_tvalid && $stable(
      o_rec_tdata
  ) && $stable(
      o_rec_tlast
  ))
  else $error("apv_tracks_out record beat changed under back-pressure");

  a_full_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_tvalid && i_rec_tready && (count_r != '0) |=> o_rec_tvalid)
  else $error("apv_tracks_out bubble between beats with records waiting");

  a_no_beat_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_rec_tvalid)
  else $error("apv_tracks_out record beat offered after a reset edge");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_FW'(RECORDS))
  else $error("apv_tracks_out count above depth");

  a_count_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(stored_r) + 32'(flight_count) + 32'(head_count) == 32'(count_r))
  else $error("apv_tracks_out records lost between the RAM and the head");
`endif

endmodule
