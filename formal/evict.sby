# Writebacks of hs_evict: one AW per WBB allocation, and its B within budget
# (the bound task assumes the invariants that the prove task proves)

[tasks]
prove
bound
cover

[options]
prove: mode prove
prove: depth 3
bound: mode prove
bound: depth 18
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
bound: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_ram_1r1w.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_evict_wbb.sv rtl/hs_evict_owt.sv rtl/hs_evict_data.sv rtl/hs_evict.sv hs_fv_evict.sv --top hs_fv_evict
bound: read_slang -DHS_FV_BOUND -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_ram_1r1w.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_evict_wbb.sv rtl/hs_evict_owt.sv rtl/hs_evict_data.sv rtl/hs_evict.sv hs_fv_evict.sv --top hs_fv_evict
cover: read_slang -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_ram_1r1w.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_evict_wbb.sv rtl/hs_evict_owt.sv rtl/hs_evict_data.sv rtl/hs_evict.sv hs_fv_evict.sv --top hs_fv_evict
prep -top hs_fv_evict

[files]
rtl/hs_assert.svh ../rtl/hs_assert.svh
rtl/hs_ram_shapes.svh ../rtl/hs_ram_shapes.svh
rtl/hs_pkg.sv ../rtl/hs_pkg.sv
rtl/hs_ram_1r1w.sv ../rtl/hs_ram_1r1w.sv
rtl/hs_fifo.sv ../rtl/hs_fifo.sv
rtl/hs_rr_arb.sv ../rtl/hs_rr_arb.sv
rtl/hs_prefix_or.sv ../rtl/hs_prefix_or.sv
rtl/hs_offer.sv ../rtl/hs_offer.sv
rtl/hs_evict_wbb.sv ../rtl/hs_evict_wbb.sv
rtl/hs_evict_owt.sv ../rtl/hs_evict_owt.sv
rtl/hs_evict_data.sv ../rtl/hs_evict_data.sv
rtl/hs_evict.sv ../rtl/hs_evict.sv
hs_fv_evict.sv
