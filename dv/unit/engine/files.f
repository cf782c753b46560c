+incdir+rtl
rtl/hs_pkg.sv
rtl/hs_ram_1p.sv
rtl/hs_pred_adder_tree.sv
rtl/hs_pred_finish.sv
rtl/hs_pred_hist.sv
rtl/hs_pred_index.sv
rtl/hs_pred_table.sv
rtl/hs_pred_policy.sv
rtl/hs_sampler.sv
rtl/hs_pred_engine.sv
dv/unit/engine/tb.sv
