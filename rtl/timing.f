rtl/path/bgl_timing_cordic.sv
rtl/path/bgl_timing_tracker.sv
rtl/path/bgl_timing_est.sv
rtl/path/bgl_farrow_rail.sv
rtl/path/bgl_interpolator.sv
