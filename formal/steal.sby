# Leader walk, set stealing and the ownership map (hs_steal_ctrl)

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 36
cover: mode cover
cover: depth 36

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_ram_1r1w.sv rtl/hs_steal_ctrl.sv hs_fv_steal.sv --top hs_fv_steal
prep -top hs_fv_steal

[files]
rtl/hs_assert.svh ../rtl/hs_assert.svh
rtl/hs_pkg.sv ../rtl/hs_pkg.sv
rtl/hs_ram_1r1w.sv ../rtl/hs_ram_1r1w.sv
rtl/hs_steal_ctrl.sv ../rtl/hs_steal_ctrl.sv
hs_fv_steal.sv
