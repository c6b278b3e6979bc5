dv/sva/bgl_ingest_blockage_sva.sv
dv/sva/bgl_ingest_sva.sv
dv/sva/bgl_derotator_sva.sv
dv/sva/bgl_matched_filter_sva.sv
dv/sva/bgl_saturate_cover.sv
