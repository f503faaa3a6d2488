-F ../../../rtl/kl_lib.f
../../../rtl/slice/kl_ingress.v
../../../rtl/slice/kl_pipe.v
../../../rtl/slice/kl_pipe_hit.v
../../../rtl/slice/kl_pipe_line.v
../../../rtl/slice/kl_pipe_mnt.v
../../../rtl/slice/kl_pipe_res.v
../../../rtl/slice/kl_pipe_way.v
../../../rtl/slice/kl_qos.v
../../checkers/kl_chk_ingress.sv
../../checkers/kl_chk_pipe.sv
../../checkers/kl_chk_qos.sv
+incdir+.
tb_kl_pipe.sv
