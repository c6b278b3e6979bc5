dv/sva/bgl_token_sva.sv
dv/sva/bgl_frame_desc_sva.sv
dv/sva/bgl_frame_lock_sva.sv
dv/sva/bgl_frame_sync_sva.sv
dv/sva/bgl_framing_bind.sv
dv/sva/bgl_frame_reset_sva.sv
dv/sva/bgl_frame_cover.sv
dv/sva/bgl_path_cover.sv
