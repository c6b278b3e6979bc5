[tasks]
matched
events

[options]
mode bmc
matched: depth 24
events: depth 11

[engines]
abc bmc3

[script]
matched: read_slang --top bgl_div_select_formal -G GAP=1 -G BOUND=9 -G UNVERIFIED=1 -G EVENTS=0 bgl_pkg.sv bgl_fifo_capped.sv bgl_div_select_input.sv bgl_div_select_reader.sv bgl_div_select_verdict.sv bgl_div_select.sv bgl_div_select_formal.sv
events: read_slang --top bgl_div_select_formal -G GAP=1 -G BOUND=9 -G UNVERIFIED=1 bgl_pkg.sv bgl_fifo_capped.sv bgl_div_select_input.sv bgl_div_select_reader.sv bgl_div_select_verdict.sv bgl_div_select.sv bgl_div_select_formal.sv
prep -top bgl_div_select_formal
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/common/bgl_pkg.sv
bgl_fifo_capped.sv
../../rtl/decode/bgl_div_select_input.sv
../../rtl/decode/bgl_div_select_reader.sv
../../rtl/decode/bgl_div_select_verdict.sv
../../rtl/decode/bgl_div_select.sv
bgl_div_select_formal.sv
