rtl/path/bgl_fft256_twiddle_pkg.sv
rtl/path/bgl_fft256_bf.sv
rtl/path/bgl_fft256_twiddle_mul.sv
rtl/path/bgl_fft256.sv
rtl/path/bgl_freq_square.sv
rtl/path/bgl_freq_power.sv
rtl/path/bgl_seq_divider.sv
rtl/path/bgl_seq_sqrt.sv
rtl/path/bgl_freq_interp.sv
rtl/path/bgl_freq_accumulator.sv
rtl/path/bgl_search_ctrl.sv
rtl/path/bgl_freq_search.sv
rtl/path/bgl_acq_step.sv
rtl/path/bgl_acq_timers.sv
rtl/path/bgl_acq_line_timer.sv
rtl/path/bgl_acq_line_check.sv
rtl/path/bgl_acq_stale_flag.sv
rtl/path/bgl_acq_ctrl.sv
rtl/path/bgl_store_limit.sv
rtl/path/bgl_offset_store.sv
