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
public_flat_rd -module "bgl_acq_ctrl" -var "phase_gap_q"
public_flat_rd -module "bgl_acq_ctrl" -var "short_gap_q"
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
public_flat_rd -module "bgl_acq_timers" -var "seed_wait_q"
public_flat_rd -module "bgl_acq_timers" -var "gap_ticks_q"
public_flat_rd -module "bgl_acq_timers" -var "retry_ticks_q"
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
public_flat_rd -module "bgl_freq_search" -var "state_q"
public_flat_rd -module "bgl_freq_search" -var "frames_q"
public_flat_rd -module "bgl_freq_search" -var "limit_q"
public_flat_rd -module "bgl_freq_search" -var "range_q"
public_flat_rd -module "bgl_freq_search" -var "span_q"
public_flat_rd -module "bgl_freq_search" -var "base_q"
public_flat_rd -module "bgl_freq_search" -var "bank_m_log2_q"
public_flat_rd -module "bgl_freq_search" -var "guard_count_q"
public_flat_rd -module "bgl_freq_search" -var "marked_in_q"
public_flat_rd -module "bgl_freq_search" -var "marked_out_q"
public_flat_rd -module "bgl_freq_search" -var "in_flight_q"
public_flat_rd -module "bgl_freq_search" -var "power_gain_ready"
public_flat_rd -module "bgl_freq_search" -var "frame_in"
public_flat_rd -module "bgl_freq_search" -var "frame_out"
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
public_flat_rd -module "bgl_ingest" -var "gain_q"
public_flat_rd -module "bgl_freq_power" -var "norm_shift_q"
public_flat_rd -module "bgl_freq_power" -var "level_block_q"
public_flat_rd -module "bgl_demod_path" -var "mf_sample"
public_flat_rd -module "bgl_freq_search" -var "power_valid"
public_flat_rd -module "bgl_freq_search" -var "power"
