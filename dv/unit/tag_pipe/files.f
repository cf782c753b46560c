+incdir+rtl
rtl/hs_pkg.sv
rtl/hs_tag_pkg.sv
rtl/hs_ram_1p.sv
rtl/hs_ram_1r1w.sv
rtl/hs_secded_enc.sv
rtl/hs_secded_dec.sv
rtl/hs_pred_adder_tree.sv
rtl/hs_pred_finish.sv
rtl/hs_repl_decide.sv
rtl/hs_repl_guard.sv
rtl/hs_repl_update.sv
rtl/hs_tag_queue.sv
rtl/hs_tag_array.sv
rtl/hs_tag_decide.sv
rtl/hs_tag_select.sv
rtl/hs_tag_issue.sv
rtl/hs_tag_bank.sv
rtl/hs_tag_pipe.sv
dv/unit/tag_pipe/tb_tag_pipe.sv
