+incdir+rtl
rtl/hs_pkg.sv
rtl/hs_regs.sv
dv/unit/regs/tb.sv
