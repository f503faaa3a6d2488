-F ../../../rtl/kl_lib.f
../../../rtl/slice/kl_repl_epoch.v
tb_kl_repl_epoch.sv
