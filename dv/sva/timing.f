dv/sva/bgl_timing_tracker_sva.sv
dv/sva/bgl_timing_est_sva.sv
dv/sva/bgl_interpolator_sva.sv
