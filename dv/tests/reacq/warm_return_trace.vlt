`verilator_config

public_flat_rd -module "bgl_freq_accumulator" -var "total_q"
public_flat_rd -module "bgl_freq_accumulator" -var "bin_s4_q"
public_flat_rd -module "bgl_freq_accumulator" -var "bin_valid_q"
public_flat_rd -module "bgl_freq_accumulator" -var "last_s4_q"
public_flat_rd -module "bgl_freq_accumulator" -var "searched_s4_q"
public_flat_rd -module "bgl_freq_accumulator" -var "averaged_s4_q"
public_flat_rd -module "bgl_freq_interp" -var "ratio_q"
public_flat_rd -module "bgl_freq_interp" -var "mean_q"
public_flat_rd -module "bgl_freq_interp" -var "peak_q"
public_flat_rd -module "bgl_freq_interp" -var "bin_q"
public_flat_rd -module "bgl_freq_interp" -var "state_q"
public_flat_rd -module "bgl_carrier_rec" -var "loop_symbol"
public_flat_rd -module "bgl_carrier_rec" -var "loop_error"
public_flat_rd -module "bgl_carrier_rec" -var "integrator_q"
public_flat_rd -module "bgl_carrier_rec" -var "cordic_phase"
public_flat_rd -module "bgl_carrier_rec" -var "nco_rounded_q"
public_flat_rd -module "bgl_carrier_rec" -var "cordic_out_tag"
public_flat_rd -module "bgl_carrier_rec" -var "cordic_magnitude"
public_flat_rd -module "bgl_crec_seed" -var "seed_apply_o"
public_flat_rd -module "bgl_crec_seed" -var "rate_o"
public_flat_rd -module "bgl_crec_seed" -var "correction_o"
public_flat_rd -module "bgl_timing_tracker" -var "phase_o"
public_flat_rd -module "bgl_timing_tracker" -var "estimate_valid_i"
public_flat_rd -module "bgl_timing_tracker" -var "estimate_i"
public_flat_rd -module "bgl_timing_tracker" -var "lock_o"
