[tasks]
order
latency

[options]
mode bmc
order: depth 34
latency: depth 34

[engines]
abc bmc3

[script]
order: read_slang --top bgl_rs_decoder_formal -G MAX_N=3 bgl_pkg.sv bgl_gf256_mul_free.sv bgl_fifo.sv bgl_ram_1r1w_free.sv bgl_rs_syndrome.sv bgl_rs_forney_syn.sv bgl_rs_bm.sv bgl_rs_errata.sv bgl_rs_chien.sv bgl_rs_output.sv bgl_rs_decoder.sv bgl_rs_decoder_formal.sv
latency: read_slang --top bgl_rs_decoder_formal -G MAX_N=3 -G READY_HIGH=1 bgl_pkg.sv bgl_gf256_mul_free.sv bgl_fifo.sv bgl_ram_1r1w_free.sv bgl_rs_syndrome.sv bgl_rs_forney_syn.sv bgl_rs_bm.sv bgl_rs_errata.sv bgl_rs_chien.sv bgl_rs_output.sv bgl_rs_decoder.sv bgl_rs_decoder_formal.sv
setundef -anyseq bgl_gf256_mul bgl_ram_1r1w*
prep -top bgl_rs_decoder_formal
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/common/bgl_pkg.sv
bgl_gf256_mul_free.sv
../../rtl/common/bgl_fifo.sv
bgl_ram_1r1w_free.sv
../../rtl/decode/bgl_rs_syndrome.sv
../../rtl/decode/bgl_rs_forney_syn.sv
../../rtl/decode/bgl_rs_bm.sv
../../rtl/decode/bgl_rs_errata.sv
../../rtl/decode/bgl_rs_chien.sv
../../rtl/decode/bgl_rs_output.sv
../../rtl/decode/bgl_rs_decoder.sv
bgl_rs_decoder_formal.sv
