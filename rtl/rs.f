rtl/common/bgl_gf256_mul.sv
rtl/decode/bgl_rs_syndrome.sv
rtl/decode/bgl_rs_forney_syn.sv
rtl/decode/bgl_rs_bm.sv
rtl/decode/bgl_rs_errata.sv
rtl/decode/bgl_rs_chien.sv
rtl/decode/bgl_rs_output.sv
rtl/decode/bgl_rs_decoder.sv
