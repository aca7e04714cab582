// Top-level cover points

module apv_cover_top
  import apv_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Sensor and record ports
    input logic        i_pix_tvalid,
    input logic        i_pix_tready,
    input logic        i_pix_tuser,
    input logic        i_rec_tvalid,
    input logic        i_rec_tready,
    input logic [63:0] i_rec_tdata,
    input logic        i_rec_tlast,

    // Ingest output and counter events
    input logic      i_cells_valid,
    input cells_t    i_cells,
    input stat_evt_t i_stat_fit,
    input stat_evt_t i_stat_tracks
);

  logic            rec_fire;
  logic            rec_second_r;
  rec_type_e       rec_type;
  logic      [3:0] rec_flags;
  logic            sof_pending_r;
  logic      [1:0] frame_beats_r;
  logic            pix_sof;
  logic            pix_beat;

  assign rec_fire  = i_rec_tvalid && i_rec_tready;
  assign rec_type  = rec_type_e'(i_rec_tdata[63:60]);
  assign rec_flags = i_rec_tdata[59:56];
  assign pix_beat  = i_pix_tvalid && i_pix_tready;
  assign pix_sof   = pix_beat && i_pix_tuser;

  // Follow record beats
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_second_r <= 1'b0;
    end else if (rec_fire) begin
      rec_second_r <= !i_rec_tlast;
    end
  end

  // Follow a start of frame until the rows before it are evaluated
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sof_pending_r <= 1'b0;
      frame_beats_r <= '0;
    end else if (pix_sof) begin
      sof_pending_r <= 1'b1;
      frame_beats_r <= 2'd1;
    end else begin
      if (i_cells_valid && (i_cells.frame_last_row ? i_cells.row_last : i_cells.row_first)) begin
        sof_pending_r <= 1'b0;
      end
      if (pix_beat && (frame_beats_r != 2'd3)) begin
        frame_beats_r <= frame_beats_r + 2'd1;
      end
    end
  end

  c_counts_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stat_tracks.acct_lost);

  c_fifo_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stat_fit.drop_fifo != '0);

  c_late_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_fire && !rec_second_r && (rec_type == REC_END) && (rec_flags == END_LATE));

  c_late_batch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_fire && !rec_second_r && (rec_type == REC_EOB) && rec_flags[0]);

  c_skipped_batch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_fire && !rec_second_r && (rec_type == REC_EOB) && rec_flags[1]);

  c_record_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_tvalid && !i_rec_tready);

  // Ask for two beats of the new frame, so that pipeline latency alone cannot hit it
  c_zero_row_overlap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cells_valid && i_cells.frame_last_row && !i_cells.row_last && sof_pending_r
      && (frame_beats_r >= 2'd2));

  c_stop_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_fire && !rec_second_r && (rec_type == REC_END) && (rec_flags == END_STOP));

  c_stop_batch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_fire && !rec_second_r && (rec_type == REC_EOB) && rec_flags[2]);

endmodule
