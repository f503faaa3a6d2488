+incdir+../../model
../../model/kl_ref_pkg.sv
tb_model_atomic.sv
