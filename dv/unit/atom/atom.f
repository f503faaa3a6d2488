+incdir+.
../../../rtl/slice/kl_atom.v
../../checkers/kl_chk_atom_ref.sv
../../checkers/kl_chk_atom.sv
tb_kl_atom.sv
