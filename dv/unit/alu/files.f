+incdir+rtl
rtl/hs_pkg.sv
rtl/hs_atomic_alu.sv
dv/unit/alu/tb.sv
