+incdir+../../model
+incdir+.
../../checkers/kl_chk_limits_pkg.sv
../../model/kl_ref_pkg.sv
tb_model_unit.sv
