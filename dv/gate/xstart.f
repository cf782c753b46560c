+incdir+rtl
rtl/hs_pkg.sv
-f rtl/macros/macros.f
dv/gate/tb_xstart.sv
