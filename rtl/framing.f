rtl/path/bgl_golay_dec.sv
rtl/path/bgl_uw_corr.sv
rtl/path/bgl_frame_header.sv
rtl/path/bgl_frame_payload.sv
rtl/path/bgl_frame_tokens.sv
rtl/path/bgl_frame_desc.sv
rtl/path/bgl_frame_lock.sv
rtl/path/bgl_frame_sync.sv
