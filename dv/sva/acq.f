dv/sva/bgl_fft256_sva.sv
dv/sva/bgl_freq_search_sva.sv
dv/sva/bgl_acq_ctrl_sva.sv
dv/sva/bgl_offset_store_sva.sv
dv/sva/bgl_store_cover.sv
dv/sva/bgl_acq_line_check_sva.sv
