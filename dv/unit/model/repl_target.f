+incdir+../../model
../../model/kl_ref_pkg.sv
tb_repl_target.sv
