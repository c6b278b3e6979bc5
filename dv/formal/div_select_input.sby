[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G CTRL_DEPTH=4 --top bgl_div_select_input_formal bgl_pkg.sv bgl_fifo.sv bgl_div_select_input.sv bgl_div_select_input_formal.sv
prep -top bgl_div_select_input_formal

[files]
../../rtl/common/bgl_pkg.sv
../../rtl/common/bgl_fifo.sv
../../rtl/decode/bgl_div_select_input.sv
bgl_div_select_input_formal.sv
