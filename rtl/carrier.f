rtl/common/bgl_cordic.sv
rtl/path/bgl_crec_lock.sv
rtl/path/bgl_crec_seed.sv
rtl/path/bgl_carrier_rec.sv
rtl/path/bgl_demap_log2_rom.sv
rtl/path/bgl_demap_logsin_rom.sv
rtl/path/bgl_demap_quality.sv
rtl/path/bgl_demap_esn0.sv
rtl/path/bgl_demapper.sv
