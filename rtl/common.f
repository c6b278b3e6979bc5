rtl/common/bgl_pkg.sv
rtl/common/bgl_round_sat.sv
rtl/common/bgl_sat_counter.sv
rtl/common/bgl_reset_sync.sv
rtl/common/bgl_fifo.sv
rtl/common/bgl_ram_sp.sv
rtl/common/bgl_ram_1r1w.sv
rtl/common/bgl_cos_rom.sv
