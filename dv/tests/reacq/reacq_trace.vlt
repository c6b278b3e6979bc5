`verilator_config

public_flat_rd -module "bgl_demod_path" -var "ingest_acq_blocked"
public_flat_rd -module "bgl_demod_path" -var "mf_valid"
public_flat_rd -module "bgl_demod_path" -var "interp_crec_valid"
public_flat_rd -module "bgl_demod_path" -var "crec_acq_integrator"
public_flat_rd -module "bgl_demod_path" -var "acq_search_start"
public_flat_rd -module "bgl_demod_path" -var "acq_timing_restart"
public_flat_rd -module "bgl_demod_path" -var "acq_timing_gear"
public_flat_rd -module "bgl_demod_path" -var "acq_timing_hold"
public_flat_rd -module "bgl_demod_path" -var "acq_timing_prior"
public_flat_rd -module "bgl_demod_path" -var "acq_timing_rate_load"
public_flat_rd -module "bgl_demod_path" -var "acq_timing_rate"
public_flat_rd -module "bgl_demod_path" -var "timing_acq_rate"
public_flat_rd -module "bgl_demod_path" -var "timing_interp_phase"
public_flat_rd -module "bgl_demod_path" -var "acq_crec_reseed"
public_flat_rd -module "bgl_demod_path" -var "acq_crec_gear"
public_flat_rd -module "bgl_demod_path" -var "acq_crec_hold"
public_flat_rd -module "bgl_demod_path" -var "acq_crec_lock_clear"
public_flat_rd -module "bgl_demod_path" -var "acq_crec_step_valid"
public_flat_rd -module "bgl_demod_path" -var "acq_crec_step"
public_flat_rd -module "bgl_demod_path" -var "acq_fs_restart"
public_flat_rd -module "bgl_demod_path" -var "fs_acq_locked"
public_flat_rd -module "bgl_demod_path" -var "fs_acq_confirm"
public_flat_rd -module "bgl_acq_ctrl" -var "state_q"
public_flat_rd -module "bgl_acq_ctrl" -var "action"
public_flat_rd -module "bgl_acq_timers" -var "seed_wait_q"
public_flat_rd -module "bgl_acq_ctrl" -var "phase_gap_q"
public_flat_rd -module "bgl_acq_ctrl" -var "short_gap_q"
public_flat_rd -module "bgl_acq_timers" -var "gap_ticks_q"
public_flat_rd -module "bgl_acq_timers" -var "retry_ticks_q"
public_flat_rd -module "bgl_acq_ctrl" -var "timing_locked"
public_flat_rd -module "bgl_acq_ctrl" -var "carrier_locked"
public_flat_rd -module "bgl_timing_tracker" -var "estimate_valid_i"
public_flat_rd -module "bgl_timing_tracker" -var "estimate_i"
public_flat_rd -module "bgl_timing_tracker" -var "window_class_i"
public_flat_rd -module "bgl_timing_tracker" -var "phase_q"
public_flat_rd -module "bgl_timing_tracker" -var "rate_q"
public_flat_rd -module "bgl_timing_tracker" -var "lock_q"
public_flat_rd -module "bgl_timing_tracker" -var "agree_count_q"
public_flat_rd -module "bgl_timing_tracker" -var "disagree_count_q"
public_flat_rd -module "bgl_timing_tracker" -var "prior_active_q"
public_flat_rd -module "bgl_timing_tracker" -var "phase_valid_q"
public_flat_rd -module "bgl_timing_tracker" -var "reference_valid_q"
public_flat_rd -module "bgl_crec_seed" -var "seed_state_q"
public_flat_rd -module "bgl_crec_seed" -var "seed_apply_o"
public_flat_rd -module "bgl_crec_seed" -var "rate_o"
public_flat_rd -module "bgl_crec_seed" -var "correction_o"
public_flat_rd -module "bgl_crec_lock" -var "sum_q"
public_flat_rd -module "bgl_crec_lock" -var "term_count_q"
public_flat_rd -module "bgl_crec_lock" -var "run_q"
public_flat_rd -module "bgl_crec_lock" -var "lock_q"
public_flat_rd -module "bgl_carrier_rec" -var "integrator_q"
public_flat_rd -module "bgl_frame_lock" -var "state_q"
public_flat_rd -module "bgl_crec_seed" -var "seed_phase0_q"
public_flat_rd -module "bgl_crec_seed" -var "seed_angle_q"
public_flat_rd -module "bgl_crec_seed" -var "seed_angle_valid_q"
public_flat_rd -module "bgl_crec_seed" -var "seed_block_change_q"
public_flat_rd -module "bgl_crec_seed" -var "seed_count_q"
public_flat_rd -module "bgl_crec_seed" -var "seed_take"
public_flat_rd -module "bgl_carrier_rec" -var "cordic_phase"
public_flat_rd -module "bgl_carrier_rec" -var "cordic_out_tag"
public_flat_rd -module "bgl_carrier_rec" -var "cordic_magnitude"
public_flat_rd -module "bgl_interpolator" -var "applied_q"
public_flat_rd -module "bgl_ingest" -var "gain_q"
public_flat_rd -module "bgl_demod_path" -var "acq_search_warm"
public_flat_rd -module "bgl_demod_path" -var "acq_search_m_log2"
public_flat_rd -module "bgl_demod_path" -var "acq_search_alternate"
public_flat_rd -module "bgl_acq_ctrl" -var "blocked"
public_flat_rd -module "bgl_acq_ctrl" -var "signal_seen_q"
public_flat_rd -module "bgl_acq_ctrl" -var "predict_pending_q"
public_flat_rd -module "bgl_acq_ctrl" -var "store_acq_predict_done_i"
public_flat_rd -module "bgl_acq_ctrl" -var "store_acq_hit_i"
public_flat_rd -module "bgl_acq_ctrl" -var "store_acq_fcw_i"
public_flat_rd -module "bgl_acq_ctrl" -var "store_acq_orders_i"
public_flat_rd -module "bgl_acq_ctrl" -var "found_fcw_q"
public_flat_rd -module "bgl_acq_ctrl" -var "search_done_q"
public_flat_rd -module "bgl_acq_ctrl" -var "search_found_q"
public_flat_rd -module "bgl_search_ctrl" -var "state_q"
public_flat_rd -module "bgl_search_ctrl" -var "frames_q"
public_flat_rd -module "bgl_search_ctrl" -var "limit_q"
public_flat_rd -module "bgl_search_ctrl" -var "range_q"
public_flat_rd -module "bgl_search_ctrl" -var "span_q"
public_flat_rd -module "bgl_search_ctrl" -var "base_q"
public_flat_rd -module "bgl_search_ctrl" -var "bank_m_log2_q"
public_flat_rd -module "bgl_search_ctrl" -var "guard_count_q"
public_flat_rd -module "bgl_search_ctrl" -var "marked_in_q"
public_flat_rd -module "bgl_search_ctrl" -var "marked_out_q"
public_flat_rd -module "bgl_search_ctrl" -var "in_flight_q"
public_flat_rd -module "bgl_search_ctrl" -var "frame_in"
public_flat_rd -module "bgl_search_ctrl" -var "frame_out"
public_flat_rd -module "bgl_freq_search" -var "power_gain_ready"
public_flat_rd -module "bgl_freq_search" -var "power_valid"
public_flat_rd -module "bgl_freq_search" -var "power"
public_flat_rd -module "bgl_freq_accumulator" -var "peak_q"
public_flat_rd -module "bgl_freq_accumulator" -var "peak_bin_q"
public_flat_rd -module "bgl_freq_accumulator" -var "sum_q"
public_flat_rd -module "bgl_freq_accumulator" -var "count_q"
public_flat_rd -module "bgl_freq_accumulator" -var "peak_seen_q"
public_flat_rd -module "bgl_freq_interp" -var "state_q"
public_flat_rd -module "bgl_freq_interp" -var "bank_mean_q"
public_flat_rd -module "bgl_freq_interp" -var "ratio_q"
public_flat_rd -module "bgl_freq_interp" -var "threshold_q"
public_flat_rd -module "bgl_freq_interp" -var "winner_q"
public_flat_rd -module "bgl_freq_interp" -var "bank_q"
public_flat_rd -module "bgl_freq_power" -var "norm_shift_q"
public_flat_rd -module "bgl_freq_power" -var "level_block_q"
public_flat_rd -module "bgl_demod_path" -var "mf_sample"
public_flat_rd -module "bgl_timing_est" -var "segment_valid_s6"
public_flat_rd -module "bgl_timing_est" -var "segment_re_s6"
public_flat_rd -module "bgl_timing_est" -var "segment_im_s6"
public_flat_rd -module "bgl_timing_est" -var "filled_q"
public_flat_rd -module "bgl_timing_est" -var "window_re_q"
public_flat_rd -module "bgl_timing_est" -var "window_im_q"
public_flat_rd -module "bgl_offset_store" -var "tick_count_i"
public_flat_rd -module "bgl_offset_store" -var "acq_store_confirm_i"
public_flat_rd -module "bgl_offset_store" -var "acq_store_restart_i"
public_flat_rd -module "bgl_offset_store" -var "acq_store_track_i"
public_flat_rd -module "bgl_offset_store" -var "acq_store_total_fcw_i"
public_flat_rd -module "bgl_offset_store" -var "timing_held"
public_flat_rd -module "bgl_offset_store" -var "crec_held"
public_flat_rd -module "bgl_offset_store" -var "same_carrier"
public_flat_rd -module "bgl_offset_store" -var "trust_now"
public_flat_rd -module "bgl_offset_store" -var "trust_q"
public_flat_rd -module "bgl_offset_store" -var "confirmed_q"
public_flat_rd -module "bgl_offset_store" -var "anchored_q"
public_flat_rd -module "bgl_offset_store" -var "update_write"
public_flat_rd -module "bgl_offset_store" -var "update_anchor_q"
public_flat_rd -module "bgl_offset_store" -var "update_killed_q"
public_flat_rd -module "bgl_offset_store" -var "update_skipped_q"
public_flat_rd -module "bgl_offset_store" -var "update_stamp_q"
public_flat_rd -module "bgl_offset_store" -var "update_measured_q"
public_flat_rd -module "bgl_offset_store" -var "update_fcw_q"
public_flat_rd -module "bgl_offset_store" -var "update_drift_q"
public_flat_rd -module "bgl_offset_store" -var "update_predicted_q"
public_flat_rd -module "bgl_offset_store" -var "update_residual_q"
public_flat_rd -module "bgl_offset_store" -var "update_new_fcw_q"
public_flat_rd -module "bgl_offset_store" -var "update_new_drift_q"
