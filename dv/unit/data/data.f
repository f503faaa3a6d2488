-F ../../../rtl/kl_lib.f
../../checkers/kl_chk_lib_fifo.sv
../../checkers/kl_chk_lib_rr_arb.sv
../../checkers/kl_chk_lib_ram_sp.sv
../../checkers/kl_chk_lib_ram_1r1w.sv
../../checkers/kl_chk_lib_bind.sv
../../checkers/kl_chk_data.sv
../../../rtl/slice/kl_data.v
tb_kl_data.sv
