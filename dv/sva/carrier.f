dv/sva/bgl_cordic_sva.sv
dv/sva/bgl_carrier_rec_sva.sv
dv/sva/bgl_crec_decision_sva.sv
dv/sva/bgl_crec_lock_sva.sv
dv/sva/bgl_crec_seed_sva.sv
dv/sva/bgl_demapper_sva.sv
