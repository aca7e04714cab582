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
  logic                    half_r;
  logic                    load;
  logic                    beat_valid_r;
  logic [            63:0] beat_data_r;
  logic                    beat_last_r;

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

  // Refill the beat register whenever it is empty or its beat leaves
  assign load = !fifo_empty && (!beat_valid_r || i_rec_tready);
  assign fifo_pop = load && half_r;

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
      beat_data_r <= half_r ? fifo_head[63:0] : fifo_head[127:64];
      beat_last_r <= half_r;
    end
  end

  assign o_rec_tvalid = beat_valid_r;
  assign o_rec_tdata = beat_data_r;
  assign o_rec_tlast = beat_last_r;

  // The beat register holds part of a record that has left the count, so the margin still holds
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

  a_full_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_tvalid && i_rec_tready && !fifo_empty |=> o_rec_tvalid)
  else $error("apv_tracks_out bubble between beats with records waiting");

  a_no_beat_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_rec_tvalid)
  else $error("apv_tracks_out record beat offered after a reset edge");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_count <= FIFO_COUNT_W'(RECORDS))
  else $error("apv_tracks_out count above depth");
`endif

endmodule
