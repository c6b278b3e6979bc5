`verilator_config

public_flat_rd -module "bgl_carrier_rec" -var "loop_symbol"
public_flat_rd -module "bgl_carrier_rec" -var "loop_error"
public_flat_rd -module "bgl_carrier_rec" -var "integrator_q"
public_flat_rd -module "bgl_carrier_rec" -var "acq_crec_gear_i"
public_flat_rd -module "bgl_carrier_rec" -var "track_gear_q"
public_flat_rd -module "bgl_crec_lock" -var "window_done"
public_flat_rd -module "bgl_crec_lock" -var "sum_next"
public_flat_rd -module "bgl_crec_lock" -var "lock_q"
public_flat_rd -module "bgl_carrier_rec" -var "settle_window_done"
public_flat_rd -module "bgl_carrier_rec" -var "settle_sum_next"
