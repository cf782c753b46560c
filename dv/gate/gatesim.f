-f dv/tb.f
-f rtl/macros/macros.f
dv/gate/hs_gate_shadow.sv
