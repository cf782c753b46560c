# One writeback per WBB allocation, within a bound (hs_evict)

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 15
cover: mode cover
cover: depth 40

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_ram_1r1w.sv rtl/hs_fifo.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_offer.sv rtl/hs_evict_wbb.sv rtl/hs_evict_owt.sv rtl/hs_evict_data.sv rtl/hs_evict.sv hs_fv_evict.sv --top hs_fv_evict
prep -top hs_fv_evict

[files]
rtl/hs_assert.svh ../rtl/hs_assert.svh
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
