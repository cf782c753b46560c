# Response channels of the ingress: every write's B and every read's last R
# beat within budget

[tasks]
prove write
cover write
read_prove read
read_cover read

[options]
prove: mode prove
prove: depth 19
cover: mode cover
cover: depth 24
read_prove: mode prove
read_prove: depth 4
read_cover: mode cover
read_cover: depth 20

[engines]
smtbmc yices

[script]
write: read_slang -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_ingress_pkg.sv rtl/hs_ram_1r1w.sv rtl/hs_prefix_or.sv rtl/hs_rr_arb.sv rtl/hs_ingress_skid.sv rtl/hs_ingress_wr.sv hs_fv_ingress.sv --top hs_fv_ingress
write: prep -top hs_fv_ingress
read: read_slang -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_ingress_pkg.sv rtl/hs_ram_1r1w.sv rtl/hs_rr_arb.sv rtl/hs_prefix_or.sv rtl/hs_ingress_skid.sv rtl/hs_ingress_rd.sv hs_fv_ingress_rd.sv --top hs_fv_ingress_rd
read: prep -top hs_fv_ingress_rd

[files]
rtl/hs_assert.svh ../rtl/hs_assert.svh
rtl/hs_ram_shapes.svh ../rtl/hs_ram_shapes.svh
rtl/hs_pkg.sv ../rtl/hs_pkg.sv
rtl/hs_ingress_pkg.sv ../rtl/hs_ingress_pkg.sv
rtl/hs_ram_1r1w.sv ../rtl/hs_ram_1r1w.sv
rtl/hs_rr_arb.sv ../rtl/hs_rr_arb.sv
rtl/hs_prefix_or.sv ../rtl/hs_prefix_or.sv
rtl/hs_ingress_skid.sv ../rtl/hs_ingress_skid.sv
rtl/hs_ingress_wr.sv ../rtl/hs_ingress_wr.sv
rtl/hs_ingress_rd.sv ../rtl/hs_ingress_rd.sv
hs_fv_ingress.sv
hs_fv_ingress_rd.sv
