rtl/top/bgl_counter.sv
rtl/top/bgl_stats.sv
rtl/top/bgl_irq.sv
rtl/top/bgl_report.sv
rtl/top/bgl_regs_axil.sv
rtl/top/bgl_regs_status.sv
rtl/top/bgl_regs_store.sv
rtl/top/bgl_regs.sv
