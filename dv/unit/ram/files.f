+define+HS_MACROS
+incdir+rtl
rtl/hs_ram_1p.sv
rtl/hs_ram_1r1w.sv
-f rtl/macros/macros.f
dv/unit/ram/tb.sv
