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
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_evict(victim_r[STAGE_APPLY].valid),
    .i_round(victim_r[STAGE_APPLY].round),
    .i_decide(stage_r[STAGE_DECIDE] && read2_r.has_cand),
    .i_one_point(read2_r.key.one_point),
    .i_win(decide_win),
    .i_holder_one_point(decide_entry.valid && decide_entry.key.one_point),
    .i_victim_merge(stage_r[STAGE_VICTIM_MERGE] && merge_victim.valid && word_last_valid_r),
    .i_victim_word(word_last_index_r == word_of(TRK_W'(merge_victim.track)))
);

bind apv_tracks_seq apv_cover_seq u_cover_seq (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_first_start(state_r == SEQ_IDLE && state_nxt == SEQ_FIRST),
    .i_first_done (state_r == SEQ_FIRST && state_nxt == SEQ_ACCOUNT),
    .i_stop_batch (o_eob_push && stop_r),
    .i_cut_start  (state_r != SEQ_CUT && state_nxt == SEQ_CUT)
);

bind apv_tracks_sweep apv_cover_sweep u_cover_sweep (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_force_end(force_end),
    .i_table_full(free_r == '0),
    .i_pass_pop(scan_pop && (step_r == STEP_PASS)),
    .i_one_point_lost(action == ACT_END && reason == END_LOST && scan_item.entry.one_point)
);

bind apv_pstore_fill apv_cover_fill u_cover_fill (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_side_partial(side_close),
    .i_head_row_end(head_write && row_last_col),
    .i_row_partial(slot_across_r[fill_slot_r] % ACROSS_W'(HEADS_PER_WORD) != '0)
);

bind apv_detect_window apv_cover_window u_cover_window (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_reprime_start(scale_valid_r && (reprime_r == '0) && (reprime_nxt != '0))
);

bind apv_detect_thresh apv_cover_thresh #(
    .CANDS(CANDS)
) u_cover_thresh (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_edge_lead(mean_valid_r ? (mean_lead_ok_r & mean_lag_ok_r & edge_found & take_lead) : '0),
    .i_edge_lag (mean_valid_r ? (mean_lead_ok_r & mean_lag_ok_r & edge_found & ~take_lead) : '0)
);
