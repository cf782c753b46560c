+incdir+rtl
rtl/hs_pkg.sv
rtl/hs_data_pkg.sv
rtl/hs_ram_1p.sv
rtl/hs_secded_enc.sv
rtl/hs_secded_dec.sv
rtl/hs_fifo.sv
rtl/hs_data_queue.sv
rtl/hs_atomic_alu.sv
rtl/hs_data_bank.sv
rtl/hs_data_array.sv
dv/tb/hs_tb_atomic_pkg.sv
dv/unit/data/tb_data.sv
