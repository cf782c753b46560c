# Tag pipeline with the MSHR file, or with its outputs free (rows, queue0,
# queue1, lines): one property group per induction task, the MSHR lines and
# timing also in the bounded run. The queue tasks follow one bank each and cut
# the other bank's outputs and their own bank's decision to free values, and
# queue_case runs queue0's properties on a fixed stimulus. The lines task cuts
# the queues' selections to free values and assumes what order.sby proves of
# them on one queue alone.

[tasks]
bmc
prove
rows
queue0
queue1
queue_case
lines
cover

[options]
bmc: mode bmc
bmc: depth 15
prove: mode prove
rows: mode prove
rows: depth 2
lines: mode prove
lines: depth 2
queue0: mode prove
queue0: depth 8
queue1: mode prove
queue1: depth 8
queue_case: mode bmc
queue_case: depth 27
cover: mode cover
cover: depth 12

[engines]
bmc: abc bmc3
prove: abc pdr
rows: smtbmc yices
queue0: smtbmc yices
queue1: smtbmc yices
queue_case: smtbmc yices
lines: smtbmc bitwuzla
cover: smtbmc yices

[script]
bmc: read_slang -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
cover: read_slang -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
prove: read_slang -DHS_FV_TIMING -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
rows: read_slang -DHS_FV_BANKS -DHS_FV_ROWS -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
queue0: read_slang -DHS_FV_BANKS -DHS_FV_QUEUE -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
queue1: read_slang -DHS_FV_BANKS -DHS_FV_QUEUE -DHS_FV_TRACK1 -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
queue_case: read_slang -DHS_FV_BANKS -DHS_FV_QUEUE -DHS_FV_QUEUE_CASE -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
queue0: cutpoint w:u_pipe.g_bank?0?.u_bank.commit_d w:u_pipe.g_bank?0?.u_bank.may_write w:u_pipe.g_bank?1?.u_bank.*_o
queue1: cutpoint w:u_pipe.g_bank?1?.u_bank.commit_d w:u_pipe.g_bank?1?.u_bank.may_write w:u_pipe.g_bank?0?.u_bank.*_o
queue_case: cutpoint w:u_pipe.g_bank?0?.u_bank.commit_d w:u_pipe.g_bank?0?.u_bank.may_write w:u_pipe.g_bank?1?.u_bank.*_o
lines: read_slang -DHS_FV_BANKS -DHS_FV_LINES -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
lines: cutpoint w:u_pipe.g_bank?*?.u_bank.u_select.u_queue.lookup_sel w:u_pipe.g_bank?*?.u_bank.u_select.u_queue.lookup_np_sel w:u_pipe.g_bank?*?.u_bank.u_select.u_queue.append_sel w:u_pipe.g_bank?*?.u_bank.u_select.u_queue.first_np_sel
prep -top hs_fv_tag

[files]
rtl/hs_assert.svh ../rtl/hs_assert.svh
rtl/hs_ram_shapes.svh ../rtl/hs_ram_shapes.svh
rtl/hs_pkg.sv ../rtl/hs_pkg.sv
rtl/hs_tag_pkg.sv ../rtl/hs_tag_pkg.sv
rtl/hs_ram_1p.sv ../rtl/hs_ram_1p.sv
rtl/hs_ram_1r1w.sv ../rtl/hs_ram_1r1w.sv
rtl/hs_secded_enc.sv ../rtl/hs_secded_enc.sv
rtl/hs_secded_dec.sv ../rtl/hs_secded_dec.sv
rtl/hs_tag_queue.sv ../rtl/hs_tag_queue.sv
rtl/hs_tag_array.sv ../rtl/hs_tag_array.sv
rtl/hs_pred_adder_tree.sv ../rtl/hs_pred_adder_tree.sv
rtl/hs_pred_finish.sv ../rtl/hs_pred_finish.sv
rtl/hs_repl_decide.sv ../rtl/hs_repl_decide.sv
rtl/hs_repl_guard.sv ../rtl/hs_repl_guard.sv
rtl/hs_repl_update.sv ../rtl/hs_repl_update.sv
rtl/hs_tag_decide.sv ../rtl/hs_tag_decide.sv
rtl/hs_tag_select.sv ../rtl/hs_tag_select.sv
rtl/hs_tag_issue.sv ../rtl/hs_tag_issue.sv
rtl/hs_tag_bank.sv ../rtl/hs_tag_bank.sv
rtl/hs_tag_pipe.sv ../rtl/hs_tag_pipe.sv
rtl/hs_fifo.sv ../rtl/hs_fifo.sv
rtl/hs_rr_arb.sv ../rtl/hs_rr_arb.sv
rtl/hs_prefix_or.sv ../rtl/hs_prefix_or.sv
rtl/hs_offer.sv ../rtl/hs_offer.sv
rtl/hs_mshr_pkg.sv ../rtl/hs_mshr_pkg.sv
rtl/hs_mshr_targets.sv ../rtl/hs_mshr_targets.sv
rtl/hs_mshr_replay.sv ../rtl/hs_mshr_replay.sv
rtl/hs_mshr_fill.sv ../rtl/hs_mshr_fill.sv
rtl/hs_mshr_file.sv ../rtl/hs_mshr_file.sv
hs_fv_pkg.sv
hs_fv_tag.sv
