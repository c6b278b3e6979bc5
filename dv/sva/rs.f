dv/sva/bgl_rs_decoder_sva.sv
dv/sva/bgl_rs_decoder_bind.sv
dv/sva/bgl_rs_cover.sv
