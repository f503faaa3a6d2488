[tasks]
n2 size2
n5 size5
n16 size16

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
size2: read_slang -G N=2 --top kl_lib_rr_arb kl_lib_rr_arb.v kl_lib_ffs.v kl_fv_rr_arb.sv kl_fv_start.sv arb_bind.sv
size5: read_slang -G N=5 --top kl_lib_rr_arb kl_lib_rr_arb.v kl_lib_ffs.v kl_fv_rr_arb.sv kl_fv_start.sv arb_bind.sv
size16: read_slang -G N=16 --top kl_lib_rr_arb kl_lib_rr_arb.v kl_lib_ffs.v kl_fv_rr_arb.sv kl_fv_start.sv arb_bind.sv
prep -top kl_lib_rr_arb
async2sync

[files]
../../rtl/lib/kl_lib_rr_arb.v
../../rtl/lib/kl_lib_ffs.v
kl_fv_rr_arb.sv
kl_fv_start.sv
arb_bind.sv
