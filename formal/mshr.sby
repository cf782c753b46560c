# One MSHR per line, merged targets and bounded lifetimes (hs_mshr_file)

[tasks]
prove
steps
holds
ages
cover

[options]
prove: mode prove
prove: depth 8
steps: mode prove
steps: depth 16
holds: mode bmc
holds: depth 30
ages: mode prove
ages: depth 2
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
steps: smtbmc bitwuzla
holds: abc bmc3
ages: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -DHS_CFG_FORMAL -DHS_NO_ASSERT -DHS_FV_LISTS -DHS_FV_ONCE -DHS_FV_HELPERS -DHS_FV_FREE_HOLD -I rtl rtl/hs_pkg.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_ram_1r1w.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_mshr.sv --top hs_fv_mshr
steps: read_slang -DHS_CFG_FORMAL -DHS_NO_ASSERT -DHS_FV_LISTS -DHS_FV_ONCE -DHS_FV_HELPERS -DHS_FV_AGES -DHS_FV_STEPS -DHS_FV_FREE_HOLD -I rtl rtl/hs_pkg.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_ram_1r1w.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_mshr.sv --top hs_fv_mshr
steps: chformal -assert2assume c:*helper_* c:*mshr_*
holds: read_slang -DHS_CFG_FORMAL -DHS_NO_ASSERT -DHS_FV_LISTS -DHS_FV_ONCE -DHS_FV_HELPERS -DHS_FV_AGES -DHS_FV_STEPS -DHS_FV_EARLY_PASS -I rtl rtl/hs_pkg.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_ram_1r1w.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_mshr.sv --top hs_fv_mshr
holds: chformal -assert2assume c:*helper_* c:*mshr_*
ages: read_slang -DHS_CFG_FORMAL -DHS_NO_ASSERT -DHS_FV_LISTS -DHS_FV_ONCE -DHS_FV_HELPERS -DHS_FV_AGES -DHS_FV_STEPS -DHS_FV_BOUNDS -I rtl rtl/hs_pkg.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_ram_1r1w.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_mshr.sv --top hs_fv_mshr
ages: chformal -assert2assume c:*helper_* c:*mshr_line_unique c:*mshr_replay_appended c:*mshr_fetch_owed c:*mshr_free_empty c:*mshr_target_once c:*age_*_step
cover: read_slang -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_ram_1r1w.sv rtl/hs_mshr_pkg.sv rtl/hs_mshr_targets.sv rtl/hs_mshr_replay.sv rtl/hs_mshr_fill.sv rtl/hs_mshr_file.sv hs_fv_pkg.sv hs_fv_mshr.sv --top hs_fv_mshr
prep -top hs_fv_mshr

[files]
rtl/hs_assert.svh ../rtl/hs_assert.svh
rtl/hs_ram_shapes.svh ../rtl/hs_ram_shapes.svh
rtl/hs_pkg.sv ../rtl/hs_pkg.sv
rtl/hs_fifo.sv ../rtl/hs_fifo.sv
rtl/hs_rr_arb.sv ../rtl/hs_rr_arb.sv
rtl/hs_prefix_or.sv ../rtl/hs_prefix_or.sv
rtl/hs_offer.sv ../rtl/hs_offer.sv
rtl/hs_ram_1r1w.sv ../rtl/hs_ram_1r1w.sv
rtl/hs_mshr_pkg.sv ../rtl/hs_mshr_pkg.sv
rtl/hs_mshr_targets.sv ../rtl/hs_mshr_targets.sv
rtl/hs_mshr_replay.sv ../rtl/hs_mshr_replay.sv
rtl/hs_mshr_fill.sv ../rtl/hs_mshr_fill.sv
rtl/hs_mshr_file.sv ../rtl/hs_mshr_file.sv
hs_fv_pkg.sv
hs_fv_mshr.sv
