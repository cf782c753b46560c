+incdir+rtl
rtl/hs_pkg.sv
rtl/hs_tag_pkg.sv
rtl/hs_data_pkg.sv
rtl/hs_ingress_pkg.sv
rtl/hs_ram_1p.sv
rtl/hs_ram_1r1w.sv
rtl/hs_secded_enc.sv
rtl/hs_secded_dec.sv
rtl/hs_fifo.sv
rtl/hs_rr_arb.sv
rtl/hs_prefix_or.sv
rtl/hs_offer.sv
rtl/hs_ingress_skid.sv
rtl/hs_ingress_rd.sv
rtl/hs_ingress_wr.sv
rtl/hs_ingress.sv
rtl/hs_tag_queue.sv
rtl/hs_tag_array.sv
rtl/hs_tag_decide.sv
rtl/hs_tag_select.sv
rtl/hs_tag_issue.sv
rtl/hs_tag_bank.sv
rtl/hs_tag_pipe.sv
rtl/hs_repl_decide.sv
rtl/hs_repl_guard.sv
rtl/hs_repl_update.sv
rtl/hs_mshr_pkg.sv
rtl/hs_mshr_targets.sv
rtl/hs_mshr_replay.sv
rtl/hs_mshr_fill.sv
rtl/hs_mshr_file.sv
rtl/hs_data_queue.sv
rtl/hs_atomic_alu.sv
rtl/hs_data_bank.sv
rtl/hs_data_array.sv
rtl/hs_evict_wbb.sv
rtl/hs_evict_owt.sv
rtl/hs_evict_data.sv
rtl/hs_evict.sv
rtl/hs_pred_hist.sv
rtl/hs_pred_index.sv
rtl/hs_pred_table.sv
rtl/hs_pred_adder_tree.sv
rtl/hs_pred_policy.sv
rtl/hs_sampler.sv
rtl/hs_pred_engine.sv
rtl/hs_pred_finish.sv
rtl/hs_steal_ctrl.sv
rtl/hs_regs.sv
rtl/hs_maint.sv
rtl/hs_llc.sv
