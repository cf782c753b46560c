-f rtl/hs_llc.f
formal/hs_fv_pkg.sv
formal/hs_props_bind.sv
+incdir+dv/tests
dv/tb/hs_tb_regs_pkg.sv
dv/tb/hs_tb_atomic_pkg.sv
dv/tb/hs_tb_pkg.sv
dv/model/hs_model_pkg.sv
dv/tb/hs_tb_requester.sv
dv/tb/hs_tb_memory.sv
dv/tb/hs_tb_apb.sv
dv/tb/hs_tb_protocol.sv
dv/tb/hs_tb_bound.sv
dv/tb/tb.sv
