-f dv/tb.f
dv/coverage/hs_cover.sv
