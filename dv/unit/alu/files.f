+incdir+rtl
rtl/hs_pkg.sv
rtl/hs_atomic_alu.sv
dv/tb/hs_tb_atomic_pkg.sv
dv/unit/alu/tb.sv
