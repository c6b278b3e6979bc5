[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang -G DEPTH=3 --top bgl_fifo_formal bgl_fifo.sv bgl_fifo_formal.sv
depth4: read_slang -G DEPTH=4 --top bgl_fifo_formal bgl_fifo.sv bgl_fifo_formal.sv
prep -top bgl_fifo_formal

[files]
../../rtl/common/bgl_fifo.sv
bgl_fifo_formal.sv
