[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top bgl_demap_quality_leak_formal bgl_pkg.sv bgl_round_sat.sv bgl_cos_rom.sv bgl_demap_log2_rom.sv bgl_demap_quality.sv bgl_demap_quality_leak_formal.sv
prep -top bgl_demap_quality_leak_formal

[files]
../../rtl/common/bgl_pkg.sv
../../rtl/common/bgl_round_sat.sv
../../rtl/path/bgl_cos_rom.sv
../../rtl/path/bgl_demap_log2_rom.sv
../../rtl/path/bgl_demap_quality.sv
bgl_demap_quality_leak_formal.sv
