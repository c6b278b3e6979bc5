rtl/decode/bgl_div_select_input.sv
rtl/decode/bgl_div_select_reader.sv
rtl/decode/bgl_div_select_verdict.sv
rtl/decode/bgl_div_select.sv
