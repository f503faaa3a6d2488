-F ../../../rtl/kl_lib.f
../../../rtl/slice/kl_repl.v
../../../rtl/slice/kl_repl_duel.v
../../../rtl/slice/kl_repl_epoch.v
../../../rtl/slice/kl_repl_qual.v
../../../rtl/slice/kl_repl_update.v
../../../rtl/slice/kl_repl_victim.v
../../checkers/kl_chk_repl.sv
tb_kl_repl.sv
