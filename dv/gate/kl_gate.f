+incdir+../tb
+incdir+../tests
+incdir+../model
../checkers/kl_chk_limits_pkg.sv
../model/kl_ref_pkg.sv
../tb/kl_sys_if.sv
../tb/kl_core_if.sv
../tb/kl_mem_if.sv
../tb/kl_apb_if.sv
../tb/kl_stash_if.sv
../tb/kl_probe_if.sv
../tb/kl_fault_if.sv
../tb/kl_tb_pkg.sv
../tb/kl_tag_fault.sv
../tb/kl_cov.sv
../tests/kl_test_pkg.sv
../checkers/kl_mon_slice.sv
kl_gate_mon.sv
kl_chk_xprop.sv
kl_gate_force.sv
../tb/kl_tb.sv
