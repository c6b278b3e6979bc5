rtl/path/bgl_ingest_blockage.sv
rtl/path/bgl_ingest_inverse_rom.sv
rtl/path/bgl_ingest.sv
rtl/path/bgl_derot_table.sv
rtl/path/bgl_derotator.sv
rtl/path/bgl_mf_coeff_table.sv
rtl/path/bgl_fir_rail.sv
rtl/path/bgl_matched_filter.sv
