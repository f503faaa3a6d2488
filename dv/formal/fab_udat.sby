[tasks]
b1 slices1 bmc
b2 slices2 bmc

[options]
mode bmc
depth 15
timeout 600

[engines]
abc bmc3

[script]
slices1: read_slang -I . -G NUM_SLICES=1 -G NUM_SETS=64 -G NUM_WAYS=8 -G NUM_CORES=4 --top kl_fab_udat kl_fab_udat.v kl_fab_credit.v kl_lib_fifo.v kl_lib_rr_arb.v kl_lib_ffs.v kl_fv_credit.sv kl_fv_fab_up.sv kl_fv_core_env.sv kl_fv_slice_env.sv kl_fv_beat_env.sv kl_fv_start.sv fab_udat_bind.sv
slices2: read_slang -I . -G NUM_SLICES=2 -G NUM_SETS=64 -G NUM_WAYS=8 -G NUM_CORES=4 --top kl_fab_udat kl_fab_udat.v kl_fab_credit.v kl_lib_fifo.v kl_lib_rr_arb.v kl_lib_ffs.v kl_fv_credit.sv kl_fv_fab_up.sv kl_fv_core_env.sv kl_fv_slice_env.sv kl_fv_beat_env.sv kl_fv_start.sv fab_udat_bind.sv
prep -top kl_fab_udat
async2sync
# Make constant x bits free inputs, because the AIGER writer refuses them
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/top/kl_fab_udat.v
../../rtl/top/kl_fab_credit.v
../../rtl/lib/kl_lib_fifo.v
../../rtl/lib/kl_lib_rr_arb.v
../../rtl/lib/kl_lib_ffs.v
../../rtl/include/kl_params.vh
../../rtl/include/kl_msg.vh
kl_fv_credit.sv
kl_fv_fab_up.sv
kl_fv_core_env.sv
kl_fv_slice_env.sv
kl_fv_beat_env.sv
kl_fv_start.sv
fab_udat_bind.sv
