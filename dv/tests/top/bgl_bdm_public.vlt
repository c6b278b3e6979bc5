`verilator_config

// ports
public_flat_rw -module "bgl_bdm" -var "*"

// path signals the reacquisition and acquisition benches read
public_flat_rd -module "bgl_demod_path" -var "path_stat_status_o"
public_flat_rd -module "bgl_demod_path" -var "search_acq_done"
public_flat_rd -module "bgl_demod_path" -var "search_acq_found"
public_flat_rd -module "bgl_demod_path" -var "search_acq_offset"
public_flat_rd -module "bgl_demod_path" -var "search_acq_m_log2"
public_flat_rd -module "bgl_demod_path" -var "acq_derot_fcw"
public_flat_rd -module "bgl_demod_path" -var "acq_stat_state"
public_flat_rd -module "bgl_demod_path" -var "timing_acq_lock"
public_flat_rd -module "bgl_demod_path" -var "crec_acq_lock"
