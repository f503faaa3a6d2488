+incdir+../atom
-F ../../../rtl/kl_lib.f
../../checkers/kl_chk_lib_fifo.sv
../../checkers/kl_chk_lib_rr_arb.sv
../../checkers/kl_chk_lib_ram_sp.sv
../../checkers/kl_chk_lib_ram_1r1w.sv
../../checkers/kl_chk_lib_bind.sv
../../checkers/kl_chk_data.sv
../../checkers/kl_chk_atom_ref.sv
../../checkers/kl_chk_atom.sv
../../../rtl/slice/kl_atom.v
../../../rtl/slice/kl_data.v
../../../rtl/slice/kl_data_mrg.v
tb_kl_data.sv
