# Leader walk, set stealing, re-seeds and the ownership map (hs_steal_ctrl)

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_ram_1r1w.sv rtl/hs_steal_ctrl.sv hs_fv_steal.sv --top hs_fv_steal
prep -top hs_fv_steal

[files]
rtl/hs_assert.svh ../rtl/hs_assert.svh
rtl/hs_ram_shapes.svh ../rtl/hs_ram_shapes.svh
rtl/hs_pkg.sv ../rtl/hs_pkg.sv
rtl/hs_ram_1r1w.sv ../rtl/hs_ram_1r1w.sv
rtl/hs_steal_ctrl.sv ../rtl/hs_steal_ctrl.sv
hs_fv_steal.sv
