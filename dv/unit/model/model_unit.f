+incdir+../../model
+incdir+.
../../model/kl_ref_pkg.sv
tb_model_unit.sv
