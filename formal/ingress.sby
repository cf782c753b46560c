# B channel of hs_ingress_wr: every write's B within budget

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 19
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_ingress_pkg.sv rtl/hs_ram_1r1w.sv rtl/hs_rr_arb.sv rtl/hs_ingress_skid.sv rtl/hs_ingress_wr.sv hs_fv_ingress.sv --top hs_fv_ingress
prep -top hs_fv_ingress

[files]
rtl/hs_assert.svh ../rtl/hs_assert.svh
rtl/hs_ram_shapes.svh ../rtl/hs_ram_shapes.svh
rtl/hs_pkg.sv ../rtl/hs_pkg.sv
rtl/hs_ingress_pkg.sv ../rtl/hs_ingress_pkg.sv
rtl/hs_ram_1r1w.sv ../rtl/hs_ram_1r1w.sv
rtl/hs_rr_arb.sv ../rtl/hs_rr_arb.sv
rtl/hs_ingress_skid.sv ../rtl/hs_ingress_skid.sv
rtl/hs_ingress_wr.sv ../rtl/hs_ingress_wr.sv
hs_fv_ingress.sv
