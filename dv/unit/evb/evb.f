-F ../../../rtl/kl_lib.f
../../../rtl/slice/kl_evb.v
../../../rtl/slice/kl_axim.v
../../checkers/kl_chk_lib_fifo.sv
../../checkers/kl_chk_lib_rr_arb.sv
../../checkers/kl_chk_lib_ram_sp.sv
../../checkers/kl_chk_lib_ram_1r1w.sv
../../checkers/kl_chk_lib_bind.sv
../../checkers/kl_chk_axim.sv
tb_kl_evb.sv
