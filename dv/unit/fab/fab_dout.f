-F ../../../rtl/kl_lib.f
../../../rtl/top/kl_hash.v
../../../rtl/top/kl_fab.v
../../../rtl/top/kl_fab_credit.v
../../../rtl/top/kl_fab_ddat.v
../../../rtl/top/kl_fab_down.v
../../../rtl/top/kl_fab_req.v
../../../rtl/top/kl_fab_udat.v
../../../rtl/top/kl_fab_ursp.v
../../../rtl/slice/kl_dout.v
../../checkers/kl_chk_lib_fifo.sv
../../checkers/kl_chk_lib_rr_arb.sv
../../checkers/kl_chk_lib_ram_sp.sv
../../checkers/kl_chk_lib_ram_1r1w.sv
../../checkers/kl_chk_lib_bind.sv
../../checkers/kl_chk_fab.sv
../../checkers/kl_chk_dout.sv
tb_kl_fab_dout.sv
