[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top kl_atom kl_atom.v atom_less_tie.sv
prep -top kl_atom
async2sync

[files]
atom_less_tie.sv
../../../rtl/slice/kl_atom.v
../../../rtl/include/kl_msg.vh
