-F ../../../rtl/kl_lib.f
../../../rtl/top/kl_hash.v
../../../rtl/top/kl_fab_credit.v
../../../rtl/top/kl_stash.v
../../../rtl/top/kl_stash_issue.v
../../../rtl/top/kl_stash_rd.v
../../../rtl/top/kl_stash_wr.v
../../checkers/kl_chk_lib_fifo.sv
../../checkers/kl_chk_lib_rr_arb.sv
../../checkers/kl_chk_lib_ram_sp.sv
../../checkers/kl_chk_lib_ram_1r1w.sv
../../checkers/kl_chk_lib_bind.sv
../../checkers/kl_chk_stash.sv
tb_kl_stash.sv
