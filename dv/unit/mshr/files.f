+incdir+rtl
rtl/hs_pkg.sv
rtl/hs_ram_1r1w.sv
rtl/hs_fifo.sv
rtl/hs_rr_arb.sv
rtl/hs_prefix_or.sv
rtl/hs_offer.sv
rtl/hs_mshr_pkg.sv
rtl/hs_mshr_targets.sv
rtl/hs_mshr_replay.sv
rtl/hs_mshr_fill.sv
rtl/hs_mshr_file.sv
rtl/hs_evict_wbb.sv
rtl/hs_evict_owt.sv
rtl/hs_evict_data.sv
rtl/hs_evict.sv
dv/unit/mshr/tb.sv
