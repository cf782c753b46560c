# Selections of one bank queue (hs_tag_queue), every input free

[tasks]
prove

[options]
prove: mode prove
prove: depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_tag_queue.sv hs_fv_queue_order.sv --top hs_fv_queue_order
prep -top hs_fv_queue_order

[files]
rtl/hs_assert.svh ../rtl/hs_assert.svh
rtl/hs_pkg.sv ../rtl/hs_pkg.sv
rtl/hs_tag_pkg.sv ../rtl/hs_tag_pkg.sv
rtl/hs_tag_queue.sv ../rtl/hs_tag_queue.sv
hs_fv_queue_order.sv
