dv/sva/bgl_div_select_input_sva.sv
dv/sva/bgl_div_select_sva.sv
dv/sva/bgl_div_cover.sv
