-F ../../../rtl/kl_lib.f
../../../rtl/slice/kl_trk_port.v
../../../rtl/slice/kl_trk_entry.v
../../../rtl/slice/kl_trk_fin.v
../../../rtl/slice/kl_trk_flow.v
../../../rtl/slice/kl_trk_at.v
../../../rtl/slice/kl_trk_step.v
../../../rtl/slice/kl_trk_start.v
../../../rtl/slice/kl_trk_err.v
../../../rtl/slice/kl_trk_req.v
../../../rtl/slice/kl_trk_mgnt.v
../../../rtl/slice/kl_trk_table.v
../../../rtl/slice/kl_trk_chain.v
../../../rtl/slice/kl_trk_buf.v
../../../rtl/slice/kl_trk_stash.v
../../../rtl/slice/kl_trk_opnd.v
../../../rtl/slice/kl_trk_ans.v
../../../rtl/slice/kl_trk.v
../../../rtl/slice/kl_snp.v
../../checkers/kl_chk_lib_fifo.sv
../../checkers/kl_chk_lib_rr_arb.sv
../../checkers/kl_chk_lib_ram_sp.sv
../../checkers/kl_chk_lib_ram_1r1w.sv
../../checkers/kl_chk_lib_bind.sv
../../checkers/kl_chk_limits_pkg.sv
../../checkers/kl_chk_trk.sv
../../checkers/kl_chk_trk_stash.sv
../../checkers/kl_chk_snp.sv
kl_trk_tb_if.sv
kl_trk_tb_pkg.sv
kl_trk_tb_dut.sv
tb_kl_trk.sv
