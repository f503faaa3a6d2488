[tasks]
s0 skid0
s1 skid1

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
skid0: read_slang -I . -G WIDTH=1 -G SKID=0 --top kl_trk_port kl_trk_port.v kl_lib_ffs.v kl_fv_trk_port.sv kl_fv_start.sv trk_port_bind.sv
skid1: read_slang -I . -G WIDTH=1 -G SKID=1 --top kl_trk_port kl_trk_port.v kl_lib_ffs.v kl_fv_trk_port.sv kl_fv_start.sv trk_port_bind.sv
prep -top kl_trk_port
async2sync
# Make constant x bits free inputs, because the AIGER writer refuses them
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/slice/kl_trk_port.v
../../rtl/lib/kl_lib_ffs.v
../../rtl/include/kl_params.vh
kl_fv_trk_port.sv
kl_fv_start.sv
trk_port_bind.sv
