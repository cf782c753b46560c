+incdir+rtl
rtl/hs_pkg.sv
rtl/hs_ram_1r1w.sv
rtl/hs_repl_decide.sv
rtl/hs_repl_update.sv
rtl/hs_steal_ctrl.sv
dv/unit/repl/tb_repl.sv
