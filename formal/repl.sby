# Recency row check, decision and row rewrite of one set (hs_repl_guard, hs_repl_decide, hs_repl_update)

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 2

[engines]
smtbmc yices

[script]
read_slang -DHS_CFG_FORMAL -DHS_NO_ASSERT -I rtl rtl/hs_pkg.sv rtl/hs_tag_pkg.sv rtl/hs_repl_guard.sv rtl/hs_repl_decide.sv rtl/hs_repl_update.sv hs_fv_pkg.sv hs_fv_repl.sv --top hs_fv_repl
prep -top hs_fv_repl

[files]
rtl/hs_assert.svh ../rtl/hs_assert.svh
rtl/hs_pkg.sv ../rtl/hs_pkg.sv
rtl/hs_tag_pkg.sv ../rtl/hs_tag_pkg.sv
rtl/hs_repl_guard.sv ../rtl/hs_repl_guard.sv
rtl/hs_repl_decide.sv ../rtl/hs_repl_decide.sv
rtl/hs_repl_update.sv ../rtl/hs_repl_update.sv
hs_fv_pkg.sv
hs_fv_repl.sv
