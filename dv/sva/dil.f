dv/sva/bgl_deinterleaver_sva.sv
dv/sva/bgl_deinterleaver_read_sva.sv
dv/sva/bgl_deinterleaver_write_sva.sv
dv/sva/bgl_deinterleaver_bind.sv
dv/sva/bgl_dil_cover.sv
