-f dv/sva/top.f
