-f dv/sva/top.f
-f dv/sva/frontend.f
-f dv/sva/timing.f
-f dv/sva/framing.f
-f dv/sva/rs.f
-f dv/sva/dil.f
-f dv/sva/acq.f
-f dv/sva/carrier.f
-f dv/sva/div.f
