-F ../../../rtl/kl_lib.f
../../checkers/kl_chk_lib_fifo.sv
../../checkers/kl_chk_lib_rr_arb.sv
../../checkers/kl_chk_lib_ram_sp.sv
../../checkers/kl_chk_lib_ram_1r1w.sv
../../checkers/kl_chk_lib_ram_masked.sv
../../checkers/kl_chk_lib_bind.sv
tb_kl_lib_fifo.sv
tb_kl_lib_arb.sv
tb_kl_lib_secded.sv
tb_kl_lib_ram.sv
tb_kl_lib_reset_sync.sv
