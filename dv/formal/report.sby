[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top bgl_report_formal bgl_pkg.sv bgl_fifo.sv bgl_report.sv bgl_report_formal.sv
prep -top bgl_report_formal
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/common/bgl_pkg.sv
../../rtl/common/bgl_fifo.sv
../../rtl/top/bgl_report.sv
bgl_report_formal.sv
