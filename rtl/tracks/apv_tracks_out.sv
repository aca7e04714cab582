// Track record output FIFO

module apv_tracks_out
  import apv_pkg::*;
  import apv_tracks_pkg::*;
#(
    parameter int unsigned RECORDS = OUT_RECORDS,
    parameter int unsigned MARGIN  = OUT_MARGIN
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

  localparam int unsigned FIFO_COUNT_W = $clog2(RECORDS + 1);

  logic                    fifo_full;
  logic                    fifo_empty;
  logic                    fifo_pop;
  rec_t                    fifo_head;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic                    beat_r;
  logic                    beat_nxt;
  logic                    take;

  // Hold whole records, two beats per entry
  apv_fifo #(
      .WIDTH(REC_W),
      .DEPTH(RECORDS)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (i_record),
      .o_full (fifo_full),
      .i_pop  (fifo_pop),
      .o_data (fifo_head),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  // Gate valid with reset so that no beat is offered in reset
  assign o_rec_tvalid = i_rst_n && !fifo_empty;
  assign o_rec_tdata = beat_r ? fifo_head[63:0] : fifo_head[127:64];
  assign o_rec_tlast = beat_r;
  assign take = o_rec_tvalid && i_rec_tready;
  assign fifo_pop = take && beat_r;
  assign beat_nxt = take ? !beat_r : beat_r;

  // Track the beat inside the head record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= 1'b0;
    end else begin
      beat_r <= beat_nxt;
    end
  end

  assign o_room = fifo_count <= FIFO_COUNT_W'(RECORDS - MARGIN);

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !fifo_full)
  else $error("apv_tracks_out push while full");

  a_stream_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_tvalid && !i_rec_tready |=> o_rec_tvalid && $stable(
      o_rec_tdata
  ) && $stable(
      o_rec_tlast
  ))
  else $error("apv_tracks_out record beat changed under back-pressure");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_count <= FIFO_COUNT_W'(RECORDS))
  else $error("apv_tracks_out count above depth");
`endif

endmodule
