// Cover point binds

// Internal names below come from the unit bodies, so a rename there breaks this build on purpose.

bind apv_top apv_cover_top u_cover_top (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_pix_tvalid (i_pix_tvalid),
    .i_pix_tready (o_pix_tready),
    .i_pix_tuser  (i_pix_tuser),
    .i_rec_tvalid (o_rec_tvalid),
    .i_rec_tready (i_rec_tready),
    .i_rec_tdata  (o_rec_tdata),
    .i_rec_tlast  (o_rec_tlast),
    .i_cells_valid(cells_valid),
    .i_cells      (cells),
    .i_stat_fit   (stat_fit),
    .i_stat_tracks(stat_tracks)
);

bind apv_assign apv_cover_assign u_cover_assign (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_evict(c_valid_r && c_evict_r),
    .i_round(c_round_r)
);

bind apv_detect_window apv_cover_window u_cover_window (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_reprime_start(scale_valid_r && (reprime_r == '0) && (reprime_nxt != '0))
);

bind apv_detect_thresh apv_cover_thresh u_cover_thresh (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_edge_lead(mean_valid_r ? (mean_lead_ok_r & mean_lag_ok_r & edge_found & take_lead) : '0),
    .i_edge_lag (mean_valid_r ? (mean_lead_ok_r & mean_lag_ok_r & edge_found & ~take_lead) : '0)
);
