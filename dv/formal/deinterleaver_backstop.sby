[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang --top bgl_deinterleaver_formal -G GAPS=0 -G BACKSTOP=1 bgl_pkg.sv bgl_ram_sp_tracked.sv bgl_fifo.sv bgl_deinterleaver_write.sv bgl_deinterleaver_pack.sv bgl_deinterleaver_bank.sv bgl_deinterleaver_read.sv bgl_deinterleaver.sv bgl_deinterleaver_formal.sv
prep -top bgl_deinterleaver_formal
flatten
connect -set u_dut.u_write.backstop_expired_q backstop_expired
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/common/bgl_pkg.sv
bgl_ram_sp_tracked.sv
../../rtl/common/bgl_fifo.sv
../../rtl/decode/bgl_deinterleaver_write.sv
../../rtl/decode/bgl_deinterleaver_pack.sv
../../rtl/decode/bgl_deinterleaver_bank.sv
../../rtl/decode/bgl_deinterleaver_read.sv
../../rtl/decode/bgl_deinterleaver.sv
bgl_deinterleaver_formal.sv
