# One writeback per WBB allocation (hs_evict)
# (the prove task leaves out writeback_issued_before_release)

[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 15
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
bmc: abc bmc3
prove: abc pdr
cover: smtbmc yices

[script]
bmc: read_slang -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_ram_1r1w.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_evict_wbb.sv rtl/hs_evict_owt.sv rtl/hs_evict_data.sv rtl/hs_evict.sv hs_fv_evict.sv --top hs_fv_evict
cover: read_slang -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_ram_1r1w.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_evict_wbb.sv rtl/hs_evict_owt.sv rtl/hs_evict_data.sv rtl/hs_evict.sv hs_fv_evict.sv --top hs_fv_evict
prove: read_slang -DHS_FV_INDUCT -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_ram_1r1w.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_evict_wbb.sv rtl/hs_evict_owt.sv rtl/hs_evict_data.sv rtl/hs_evict.sv hs_fv_evict.sv --top hs_fv_evict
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
