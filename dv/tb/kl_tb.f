+incdir+.
+incdir+../tests
+incdir+../model
-F ../../rtl/kl_llc.f
-F ../checkers/kl_chk.f
-F ../formal/kl_fv.f
../model/kl_ref_pkg.sv
kl_sys_if.sv
kl_core_if.sv
kl_mem_if.sv
kl_apb_if.sv
kl_stash_if.sv
kl_probe_if.sv
kl_fault_if.sv
kl_tb_pkg.sv
kl_tag_fault.sv
kl_cov.sv
../tests/kl_test_pkg.sv
kl_tb.sv
