dv/sva/bgl_fifo_sva.sv
dv/sva/bgl_regs_sva.sv
dv/sva/bgl_bdm_sva.sv
dv/sva/bgl_bdm_cover.sv
dv/sva/bgl_regs_cover.sv
dv/sva/bgl_irq_cover.sv
dv/sva/bgl_report_cover.sv
