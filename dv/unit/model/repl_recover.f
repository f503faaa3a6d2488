+incdir+../../model
../../checkers/kl_chk_limits_pkg.sv
../../model/kl_ref_pkg.sv
tb_repl_recover.sv
