# Tag pipeline with the MSHR file, or with its outputs free (rows, queue):
# one property group per induction task, the MSHR lines and timing in the bounded run

[tasks]
bmc
prove
rows
queue
cover

[options]
bmc: mode bmc
bmc: depth 15
prove: mode prove
rows: mode prove
rows: depth 2
queue: mode prove
cover: mode cover
cover: depth 12

[engines]
bmc: abc bmc3
prove: abc pdr
rows: smtbmc yices
queue: abc pdr
cover: smtbmc yices

[script]
bmc: read_slang -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
cover: read_slang -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
prove: read_slang -DHS_FV_TIMING -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
rows: read_slang -DHS_FV_BANKS -DHS_FV_ROWS -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
queue: read_slang -DHS_FV_BANKS -DHS_FV_QUEUE -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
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
