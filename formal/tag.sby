# Tag pipeline with the MSHR file, or with its outputs free (rows, the queue
# tasks, lines): one property group per induction task, the MSHR lines and
# timing also in the bounded run. The queue tasks follow one bank each and cut
# the other bank's outputs and their own bank's decision to free values, and
# queue_case runs queue0's properties on a fixed stimulus. Each bank's queue
# proof has three parts: the queue's own rules (queue0_rules), the gap with
# the rules taken as proved (queue0), and the age with the rules, the gap and
# its helpers taken as proved (queue0_age). The last two also cut the
# pipeline's operation registers, whose sets the rules tie to the queue's
# hold flags. Every queue task drops the cells outside the cone of its
# properties and assumptions, since the cut bank's registers still feed one
# another. The lines task cuts the queues' selections to free values and
# assumes what order.sby proves of them on one queue alone.

[tasks]
bmc
prove
rows
queue0_rules
queue0
queue0_age
queue1_rules
queue1
queue1_age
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
queue0_rules: mode prove
queue0_rules: depth 2
queue0: mode prove
queue0: depth 2
queue0_age: mode prove
queue0_age: depth 2
queue1_rules: mode prove
queue1_rules: depth 2
queue1: mode prove
queue1: depth 2
queue1_age: mode prove
queue1_age: depth 2
queue_case: mode bmc
queue_case: depth 27
cover: mode cover
cover: depth 12

[engines]
bmc: abc bmc3
prove: abc pdr
rows: smtbmc yices
queue0_rules: smtbmc bitwuzla
queue0: smtbmc bitwuzla
queue0_age: smtbmc bitwuzla
queue1_rules: smtbmc bitwuzla
queue1: smtbmc bitwuzla
queue1_age: smtbmc bitwuzla
queue_case: smtbmc yices
lines: smtbmc bitwuzla
cover: smtbmc yices

[script]
bmc: read_slang -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
cover: read_slang -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
prove: read_slang -DHS_FV_TIMING -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
rows: read_slang -DHS_FV_BANKS -DHS_FV_ROWS -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
queue0_rules: read_slang -DHS_FV_BANKS -DHS_FV_QUEUE -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
queue0: read_slang -DHS_FV_BANKS -DHS_FV_QUEUE -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
queue0_age: read_slang -DHS_FV_BANKS -DHS_FV_QUEUE -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
queue1_rules: read_slang -DHS_FV_BANKS -DHS_FV_QUEUE -DHS_FV_TRACK1 -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
queue1: read_slang -DHS_FV_BANKS -DHS_FV_QUEUE -DHS_FV_TRACK1 -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
queue1_age: read_slang -DHS_FV_BANKS -DHS_FV_QUEUE -DHS_FV_TRACK1 -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
queue_case: read_slang -DHS_FV_BANKS -DHS_FV_QUEUE -DHS_FV_QUEUE_CASE -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
queue0_rules: cutpoint w:u_pipe.g_bank?0?.u_bank.commit_d w:u_pipe.g_bank?0?.u_bank.may_write w:u_pipe.g_bank?1?.u_bank.*_o w:u_pipe.g_bank?0?.u_bank.commit_m_q w:cfg_q w:maint_q
queue0: cutpoint w:u_pipe.g_bank?0?.u_bank.commit_d w:u_pipe.g_bank?0?.u_bank.may_write w:u_pipe.g_bank?1?.u_bank.*_o w:u_pipe.g_bank?0?.u_bank.op_l_q w:u_pipe.g_bank?0?.u_bank.op_c_q w:u_pipe.g_bank?0?.u_bank.op_d_q w:u_pipe.g_bank?0?.u_bank.commit_m_q w:cfg_q w:maint_q
queue0_age: cutpoint w:u_pipe.g_bank?0?.u_bank.commit_d w:u_pipe.g_bank?0?.u_bank.may_write w:u_pipe.g_bank?1?.u_bank.*_o w:u_pipe.g_bank?0?.u_bank.op_l_q w:u_pipe.g_bank?0?.u_bank.op_c_q w:u_pipe.g_bank?0?.u_bank.op_d_q w:u_pipe.g_bank?0?.u_bank.commit_m_q w:cfg_q w:maint_q
queue1_rules: cutpoint w:u_pipe.g_bank?1?.u_bank.commit_d w:u_pipe.g_bank?1?.u_bank.may_write w:u_pipe.g_bank?0?.u_bank.*_o w:u_pipe.g_bank?1?.u_bank.commit_m_q w:cfg_q w:maint_q
queue1: cutpoint w:u_pipe.g_bank?1?.u_bank.commit_d w:u_pipe.g_bank?1?.u_bank.may_write w:u_pipe.g_bank?0?.u_bank.*_o w:u_pipe.g_bank?1?.u_bank.op_l_q w:u_pipe.g_bank?1?.u_bank.op_c_q w:u_pipe.g_bank?1?.u_bank.op_d_q w:u_pipe.g_bank?1?.u_bank.commit_m_q w:cfg_q w:maint_q
queue1_age: cutpoint w:u_pipe.g_bank?1?.u_bank.commit_d w:u_pipe.g_bank?1?.u_bank.may_write w:u_pipe.g_bank?0?.u_bank.*_o w:u_pipe.g_bank?1?.u_bank.op_l_q w:u_pipe.g_bank?1?.u_bank.op_c_q w:u_pipe.g_bank?1?.u_bank.op_d_q w:u_pipe.g_bank?1?.u_bank.commit_m_q w:cfg_q w:maint_q
queue_case: cutpoint w:u_pipe.g_bank?0?.u_bank.commit_d w:u_pipe.g_bank?0?.u_bank.may_write w:u_pipe.g_bank?1?.u_bank.*_o
lines: read_slang -DHS_FV_BANKS -DHS_FV_LINES -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_ram_1p.sv rtl/hs_ram_1r1w.sv rtl/hs_secded_enc.sv rtl/hs_secded_dec.sv rtl/hs_tag_queue.sv rtl/hs_tag_array.sv rtl/hs_pred_adder_tree.sv rtl/hs_pred_finish.sv rtl/hs_repl_decide.sv rtl/hs_repl_guard.sv rtl/hs_repl_update.sv rtl/hs_tag_decide.sv rtl/hs_tag_select.sv rtl/hs_tag_issue.sv rtl/hs_tag_bank.sv rtl/hs_tag_pipe.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_tag.sv --top hs_fv_tag
lines: cutpoint w:u_pipe.g_bank?*?.u_bank.u_select.u_queue.lookup_sel w:u_pipe.g_bank?*?.u_bank.u_select.u_queue.lookup_np_sel w:u_pipe.g_bank?*?.u_bank.u_select.u_queue.append_sel w:u_pipe.g_bank?*?.u_bank.u_select.u_queue.first_np_sel
queue0_rules: chformal -remove -assert c:*queue_wait_* c:*helper_set_held c:*helper_hold_before_gap c:*helper_stage_in_gap c:*helper_gap_turn c:*helper_maint_idle c:*helper_track_*
queue0: chformal -assert2assume c:*helper_queue_*
queue0: chformal -remove -assert c:*queue_wait_progress c:*queue_wait_bound
queue0_age: chformal -assert2assume c:*helper_* c:*queue_wait_gap
queue1_rules: chformal -remove -assert c:*queue_wait_* c:*helper_set_held c:*helper_hold_before_gap c:*helper_stage_in_gap c:*helper_gap_turn c:*helper_maint_idle c:*helper_track_*
queue1: chformal -assert2assume c:*helper_queue_*
queue1: chformal -remove -assert c:*queue_wait_progress c:*queue_wait_bound
queue1_age: chformal -assert2assume c:*helper_* c:*queue_wait_gap
prep -top hs_fv_tag
queue0_rules: select -set coi t:$assert t:$assume %u t:$check %u %ci*
queue0_rules: delete @coi %n t:* %i
queue0: select -set coi t:$assert t:$assume %u t:$check %u %ci*
queue0: delete @coi %n t:* %i
queue0_age: select -set coi t:$assert t:$assume %u t:$check %u %ci*
queue0_age: delete @coi %n t:* %i
queue1_rules: select -set coi t:$assert t:$assume %u t:$check %u %ci*
queue1_rules: delete @coi %n t:* %i
queue1: select -set coi t:$assert t:$assume %u t:$check %u %ci*
queue1: delete @coi %n t:* %i
queue1_age: select -set coi t:$assert t:$assume %u t:$check %u %ci*
queue1_age: delete @coi %n t:* %i
queue_case: select -set coi t:$assert t:$assume %u t:$check %u %ci*
queue_case: delete @coi %n t:* %i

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
