dv/sva/bgl_div_select_sva.sv
