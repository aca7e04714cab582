// Arua-PTV shipped RTL
rtl/common/apv_pkg.sv
rtl/common/apv_ram_pkg.sv
rtl/detect/apv_detect_pkg.sv
rtl/ingest/apv_ingest_pkg.sv
rtl/search/apv_search_pkg.sv
rtl/tracks/apv_tracks_pkg.sv
rtl/pstore/apv_pstore_pkg.sv
rtl/fit/apv_fit_pkg.sv
rtl/common/apv_fifo.sv
rtl/common/apv_skid.sv
rtl/common/apv_ram_1r1w.sv
rtl/common/apv_ram_sp.sv
rtl/ingest/apv_ingest.sv
rtl/detect/apv_detect.sv
rtl/detect/apv_detect_line.sv
rtl/detect/apv_detect_prime.sv
rtl/detect/apv_detect_queue.sv
rtl/detect/apv_detect_thresh.sv
rtl/detect/apv_detect_window.sv
rtl/fit/apv_fit.sv
rtl/fit/apv_fit_div.sv
rtl/fit/apv_fit_fifo.sv
rtl/fit/apv_fit_log2.sv
rtl/fit/apv_fit_log2_table.sv
rtl/pstore/apv_pstore.sv
rtl/pstore/apv_pstore_arb.sv
rtl/pstore/apv_pstore_fill.sv
rtl/search/apv_search.sv
rtl/search/apv_search_arb.sv
rtl/search/apv_search_dist.sv
rtl/search/apv_search_isqrt.sv
rtl/search/apv_search_lane.sv
rtl/search/apv_search_queue.sv
rtl/search/apv_search_rank.sv
rtl/search/apv_search_step.sv
rtl/assign/apv_assign.sv
rtl/tracks/apv_tracks.sv
rtl/tracks/apv_tracks_batch.sv
rtl/tracks/apv_tracks_claim.sv
rtl/tracks/apv_tracks_out.sv
rtl/tracks/apv_tracks_scan.sv
rtl/tracks/apv_tracks_seq.sv
rtl/tracks/apv_tracks_sweep.sv
rtl/tracks/apv_tracks_table.sv
rtl/tracks/apv_tracks_update.sv
rtl/tracks/apv_tracks_walk.sv
rtl/regs/apv_regs.sv
rtl/top/apv_top.sv
