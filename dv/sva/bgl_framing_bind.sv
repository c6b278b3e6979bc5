// Checker binds of frame sync.
bind bgl_frame_sync bgl_frame_sync_sva u_sva (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .symbol_valid_i      (symbol_valid_i),
    .symbol_i            (symbol_i),
    .acq_fs_restart_i    (acq_fs_restart_i),
    .acq_fs_hold_i       (acq_fs_hold_i),
    .restart             (restart),
    .fs_crec_desc_valid_o(fs_crec_desc_valid_o),
    .fs_crec_desc_o      (fs_crec_desc_o),
    .newest_seq          (newest_seq),
    .have_symbol_q       (have_symbol_q),
    .accept              (accept),
    .miss                (miss),
    .peak_seq            (peak_seq),
    .payload_start       (payload_start),
    .payload_done        (payload_done),
    .payload_busy        (payload_busy),
    .anchor_q            (anchor_q),
    .window_valid        (window_valid),
    .window_first        (window_first),
    .corr_valid          (u_uw_corr.s7_valid_q),
    .corr_seq            (u_uw_corr.s7_seq_q),
    .in_window           (in_window),
    .queue_count         (queue_count),
    .push_valid          (push_valid),
    .fs_report_valid_o   (fs_report_valid_o),
    .fs_acq_locked_o     (fs_acq_locked_o),
    .fs_acq_uw_found_o   (fs_acq_uw_found_o),
    .fs_stat_events_o    (fs_stat_events_o),
    .fs_tok_valid_o      (fs_tok_valid_o),
    .fs_tok_o            (fs_tok_o)
);

bind bgl_frame_sync bgl_token_sva u_token_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .token_valid_i(fs_tok_valid_o),
    .token_i      (fs_tok_o)
);

bind bgl_frame_desc bgl_frame_desc_sva u_sva (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .newest_seq_i     (newest_seq_i),
    .hunt_i           (hunt_i),
    .outstanding      (outstanding),
    .last_start_q     (last_start_q),
    .request_valid_q  (request_valid_q),
    .new_request_valid(new_request_valid),
    .send             (send)
);
