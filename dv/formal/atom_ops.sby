[options]
mode prove
depth 8
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top kl_atom kl_atom.v kl_chk_atom_ref.sv kl_fv_atom.sv kl_fv_start.sv atom_bind.sv
prep -top kl_atom
async2sync

[files]
../../rtl/slice/kl_atom.v
../../rtl/include/kl_msg.vh
../../rtl/include/kl_atom_fn.vh
../checkers/kl_chk_atom_ref.sv
kl_fv_atom.sv
kl_fv_start.sv
atom_bind.sv
