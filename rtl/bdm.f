-f common.f
-f frontend.f
-f acq.f
-f timing.f
-f carrier.f
-f framing.f
rtl/path/bgl_demod_path.sv
-f dil.f
-f rs.f
-f div.f
-f top.f
rtl/top/bgl_bdm.sv
