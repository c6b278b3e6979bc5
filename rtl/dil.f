rtl/decode/bgl_deinterleaver_write.sv
rtl/decode/bgl_deinterleaver_pack.sv
rtl/decode/bgl_deinterleaver_bank.sv
rtl/decode/bgl_deinterleaver_read.sv
rtl/decode/bgl_deinterleaver.sv
